// Bin pipeline cover points
`include "nel_defs.vh"

module nel_bin_cov (
    input logic       clk,
    input logic       rst_n,
    input logic [3:0] s2_op,
    input logic [7:0] s2_ctx,
    input logic       s2_align,
    input logic       s2_fire,
    input logic       s2_bin,
    input logic [2:0] s2_byp_n,
    input logic [2:0] byp_used,
    input logic [8:0] range_value,
    input logic       armed,
    input logic       fd_cross,
    input logic       stall_prefetch,
    input logic       stall_feed,
    input logic       core_err,
    input logic [7:0] core_err_code
);

  // Bypass groups of four bins, taken whole
  c_bypass_four :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      s2_fire && s2_op == `NEL_OP_BYP && s2_byp_n == 3'd4 && byp_used == 3'd4);

  // Regular bin followed at once by a bypass group
  c_regular_then_bypass :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      s2_fire && s2_op == `NEL_OP_REG ##1 s2_fire && s2_op == `NEL_OP_BYP);

  // Aligned group of four bins right after a regular bin, and the offset check
  c_align_after_regular :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      s2_fire && s2_op == `NEL_OP_REG ##1 s2_fire && s2_align && byp_used == 3'd4);

  c_align_offset :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) $past(rst_n) && $rose(
      core_err
  ) && core_err_code == `NEL_ERR_ALIGN_OFFSET);

  // PCM flag set, then raw sample bits
  c_pcm_flag :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      s2_fire && s2_op == `NEL_OP_TRM && s2_ctx == `NEL_TRM_PCM && s2_bin);

  c_raw_read :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) s2_fire && s2_op == `NEL_OP_RAW);

  // End of a substream and of a slice segment
  c_subset_end :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      s2_fire && s2_op == `NEL_OP_TRM && s2_ctx == `NEL_TRM_SUBSET && s2_bin);

  c_segment_end :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      s2_fire && s2_op == `NEL_OP_TRM && s2_ctx == `NEL_TRM_EOS && s2_bin);

  // Context storage operations
  c_wpp_save :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) s2_fire && s2_op == `NEL_OP_WPP_SAVE);

  c_wpp_load :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) s2_fire && s2_op == `NEL_OP_WPP_LOAD);

  c_dep_save :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) s2_fire && s2_op == `NEL_OP_DEP_SAVE);

  c_dep_load :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) s2_fire && s2_op == `NEL_OP_DEP_LOAD);

  // Range at both ends of its interval
  c_range_low :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) armed && range_value == 9'd256);

  c_range_high :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) armed && range_value == 9'd510);

  // Byte feed crossing and stalls
  c_feed_cross :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) fd_cross);

  c_prefetch_stall :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) stall_prefetch);

  c_feed_stall :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) stall_feed);

  c_core_error :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) $past(rst_n) && $rose(core_err));

endmodule

bind nel_bin nel_bin_cov u_nel_bin_cov (
    .clk           (clk),
    .rst_n         (rst_n),
    .s2_op         (s2_op),
    .s2_ctx        (s2_ctx_reg),
    .s2_align      (s2_align_reg),
    .s2_fire       (s2_fire),
    .s2_bin        (s2_bin),
    .s2_byp_n      (s2_byp_n),
    .byp_used      (byp_used),
    .range_value   (u_ade.range_reg),
    .armed         (u_ade.armed_reg),
    .fd_cross      (fd_cross),
    .stall_prefetch(cnt_pf_stall),
    .stall_feed    (cnt_fd_stall),
    .core_err      (core_err),
    .core_err_code (core_err_code)
);
