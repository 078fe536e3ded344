// Engine record stream cover points of the transform-skip tools

module nel_eng_rec_cov (
    input logic        clk,
    input logic        rst_n,
    input logic        rs_valid,
    input logic        rs_ready,
    input logic [ 1:0] rs_kind,
    input logic [63:0] rs_data,
    input logic        rs_last
);

  localparam logic [1:0] RK_WORD = 2'd0;
  localparam logic [7:0] REC_CU = 8'h11;
  localparam logic [7:0] REC_TU = 8'h13;
  localparam logic [7:0] REC_COEF = 8'h14;

  logic       first_reg;
  logic       bypass_reg;
  logic [1:0] tu_log2_reg;

  wire        take = rs_valid && rs_ready;
  wire        head = take && rs_kind == RK_WORD && first_reg;

  // Track the first word of each record, the CU bypass flag and the TU size
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_reg   <= 1'b1;
      bypass_reg  <= 1'b0;
      tu_log2_reg <= 2'd0;
    end else if (take) begin
      first_reg <= rs_kind != RK_WORD || rs_last;
      if (head && rs_data[7:0] == REC_CU) bypass_reg <= rs_data[33];
      if (head && rs_data[7:0] == REC_TU) tu_log2_reg <= rs_data[29:28];
    end
  end

  wire coef = head && rs_data[7:0] == REC_COEF;
  wire chroma = rs_data[21:20] != 2'd0;
  wire ts = rs_data[49];
  wire explicit_flag = rs_data[51];
  wire explicit_dir = rs_data[52];

  // Transform-skipped blocks in 8x8, 16x16 and 32x32 transform units
  c_ts_tu8_luma :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) coef && ts && !chroma && tu_log2_reg == 2'd1);

  c_ts_tu16_luma :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) coef && ts && !chroma && tu_log2_reg == 2'd2);

  c_ts_tu32_luma :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) coef && ts && !chroma && tu_log2_reg == 2'd3);

  c_ts_tu16_chroma :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) coef && ts && chroma && tu_log2_reg == 2'd2);

  c_ts_tu32_chroma :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) coef && ts && chroma && tu_log2_reg == 2'd3);

  // Explicit RDPCM in both directions, in transform-skipped and bypassed blocks
  c_explicit_dir0_luma :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      coef && explicit_flag && !explicit_dir && !chroma);

  c_explicit_dir1_luma :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      coef && explicit_flag && explicit_dir && !chroma);

  c_explicit_dir0_chroma :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      coef && explicit_flag && !explicit_dir && chroma);

  c_explicit_dir1_chroma :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      coef && explicit_flag && explicit_dir && chroma);

  c_explicit_ts :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) coef && explicit_flag && ts);

  c_explicit_bypass :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) coef && explicit_flag && bypass_reg);

endmodule

bind nel_eng nel_eng_rec_cov u_nel_eng_rec_cov (
    .clk     (clk),
    .rst_n   (rst_n),
    .rs_valid(rs_valid),
    .rs_ready(rs_ready),
    .rs_kind (rs_kind),
    .rs_data (rs_data),
    .rs_last (rs_last)
);
