// Intra syntax cover points for 4:2:2 and 4:4:4

module nel_ctu_intra_cov (
    input logic        clk,
    input logic        rst_n,
    input logic [ 1:0] chroma_format,
    input logic        cu_push,
    input logic [ 2:0] cu_push_n,
    input logic [ 1:0] pcm_cidx_reg,
    input logic [10:0] pcm_count,
    input logic        pcm_last,
    input logic [ 3:0] phase_reg,
    input logic        fire,
    input logic        chroma_split,
    input logic [ 1:0] pu_reg
);

  localparam logic [3:0] IP_PCM_RAW = 4'd1;
  localparam logic [3:0] IP_CHR0 = 4'd6;

  // Three-word CU record of a 4:4:4 NxN CU
  c_cu_record_three_words :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) cu_push && cu_push_n == 3'd3);

  // intra_chroma_pred_mode of the last partition of a 4:4:4 NxN CU
  c_chroma_mode_fourth_partition :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      fire && phase_reg == IP_CHR0 && chroma_split && pu_reg == 2'd3);

  // Last sample of a 4:2:2 chroma PCM component, and of a 4:4:4 one of 32x32 samples
  c_pcm_chroma_422 :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      fire && phase_reg == IP_PCM_RAW && pcm_last && pcm_cidx_reg == 2'd2 && chroma_format == 2'd2);

  c_pcm_chroma_444_1024 :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      fire && phase_reg == IP_PCM_RAW && pcm_last && pcm_cidx_reg != 2'd0 && pcm_count == 11'd1024);

endmodule

bind nel_ctu_intra nel_ctu_intra_cov u_nel_ctu_intra_cov (.*);
