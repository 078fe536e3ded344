// Residual handoff cover points for the range-extension tools

module nel_ctu_tt_cov (
    input logic        clk,
    input logic        rst_n,
    input logic        abort,
    input logic [ 1:0] chroma_format,
    input logic        cu_nxn,
    input logic [23:0] mode_y,
    input logic [ 1:0] part,
    input logic [ 5:0] luma_mode,
    input logic        implicit_base,
    input logic        ts_base,
    input logic        ts_luma,
    input logic        tb_valid,
    input logic        hand_first,
    input logic [ 2:0] tb_log2,
    input logic [ 1:0] tb_cidx,
    input logic        tb_ts_allowed,
    input logic        tb_bypass,
    input logic        tb_explicit,
    input logic        tb_implicit
);

  // Partitions of the CU whose luma mode is 10 or 26
  logic [3:0] rdpcm_part;
  always_comb begin
    for (int i = 0; i < 4; i++) begin
      rdpcm_part[i] = (mode_y[6*i+:6] == 6'd10) || (mode_y[6*i+:6] == 6'd26);
    end
  end
  wire hand = tb_valid && !abort;
  wire luma = tb_cidx == 2'd0;

  // Implicit RDPCM in a later partition of an NxN CU, and an NxN luma block without it beside one with it
  c_implicit_nxn_later_partition :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      hand && luma && tb_implicit && cu_nxn && part != 2'd0);

  c_implicit_nxn_mixed :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      hand && luma && !tb_implicit && implicit_base && cu_nxn && rdpcm_part != 4'd0);

  // Chroma implicit RDPCM in each format
  c_implicit_chroma_420 :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      hand && !luma && tb_implicit && chroma_format == 2'd1);

  c_implicit_chroma_422 :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      hand && !luma && tb_implicit && chroma_format == 2'd2);

  c_implicit_chroma_444_later_partition :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      hand && !luma && tb_implicit && chroma_format == 2'd3 && cu_nxn && part != 2'd0);

  // A 4:2:2 chroma block without implicit RDPCM in a CU whose luma mode has it
  c_implicit_422_luma_only :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      hand && !luma && !tb_implicit && implicit_base && chroma_format == 2'd2 &&
      (luma_mode == 6'd10 || luma_mode == 6'd26));

  // Explicit RDPCM with a bypassed block and with transform skip above 4x4
  c_explicit_bypass :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) hand && tb_explicit && tb_bypass);

  c_explicit_ts_large :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      hand && tb_explicit && tb_ts_allowed && tb_log2 > 3'd2);

  // Transform skip of 32x32 luma and chroma, a block above the limit, and chroma under it in a TU whose
  // luma is above it
  c_ts_luma_32 :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) hand && luma && tb_ts_allowed && tb_log2 == 3'd5);

  c_ts_chroma_32 :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) hand && !luma && tb_ts_allowed && tb_log2 == 3'd5);

  c_ts_over_limit :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) hand && ts_base && !tb_ts_allowed);

  c_ts_chroma_under_luma_over :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) hand && !luma && tb_ts_allowed && !ts_luma);

  // Fields loaded while the residual unit works, for a handoff in the tb_done cycle
  c_implicit_back_to_back :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) hand && !hand_first && tb_implicit);

  c_explicit_back_to_back :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) hand && !hand_first && tb_explicit);

endmodule

bind nel_ctu_tt nel_ctu_tt_cov u_nel_ctu_tt_cov (.*);
