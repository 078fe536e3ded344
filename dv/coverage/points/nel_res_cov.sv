// Residual block cover points

module nel_res_cov (
    input logic       clk,
    input logic       rst_n,
    input logic       tb_valid,
    input logic [2:0] tb_log2,
    input logic [1:0] tb_cidx,
    input logic       tb_lower,
    input logic [2:0] log2_reg,
    input logic [1:0] cidx_reg,
    input logic [1:0] scan_reg,
    input logic       s2_fire,
    input logic       s2_bin,
    input logic [4:0] phase_reg,
    input logic [3:0] k_reg,
    input logic       close_we,
    input logic [2:0] cur_x,
    input logic [2:0] cur_y,
    input logic       ts_flag_reg,
    input logic       bypass_reg,
    input logic       sdh_reg,
    input logic       ts_ctx_reg,
    input logic       explicit_reg,
    input logic       implicit_reg,
    input logic       rdpcm_reg,
    input logic       sig_ts_reg,
    input logic       hidden,
    input logic       span_wide
);

  localparam logic [4:0] P_START = 5'd1;
  localparam logic [4:0] P_TS = 5'd2;
  localparam logic [4:0] P_LASTX = 5'd3;
  localparam logic [4:0] P_LASTY = 5'd4;
  localparam logic [4:0] P_SIG = 5'd8;
  localparam logic [4:0] P_RDPCM = 5'd17;
  localparam logic [4:0] P_RDIR = 5'd18;

  wire chroma = (cidx_reg != 2'd0);

  // Chroma blocks of 4:4:4 and 4:2:2
  c_chroma_32x32 :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) tb_valid && tb_cidx != 2'd0 && tb_log2 == 3'd5);

  c_lower_block :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) tb_valid && tb_lower && tb_cidx == 2'd2);

  // Last bin of the chroma last position prefix at 32x32, on the second context
  c_chroma_32x32_last_prefix :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      s2_fire && phase_reg == P_LASTY && k_reg == 4'd8 && chroma && log2_reg == 3'd5);

  // Far sub-block of a chroma 32x32 block, and a chroma 8x8 block in a vertical scan
  c_chroma_32x32_far_subblock :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      close_we && chroma && log2_reg == 3'd5 && cur_x == 3'd7 && cur_y == 3'd7);

  c_chroma_8x8_vertical :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      close_we && chroma && log2_reg == 3'd3 && scan_reg == 2'd2);

  // Transform skip above 4x4
  wire ts_set = s2_fire && phase_reg == P_TS && s2_bin;

  c_ts_8x8_luma :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) ts_set && !chroma && log2_reg == 3'd3);

  c_ts_8x8_chroma :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) ts_set && chroma && log2_reg == 3'd3);

  c_ts_16x16_luma :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) ts_set && !chroma && log2_reg == 3'd4);

  c_ts_16x16_chroma :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) ts_set && chroma && log2_reg == 3'd4);

  c_ts_32x32_luma :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) ts_set && !chroma && log2_reg == 3'd5);

  c_ts_32x32_chroma :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) ts_set && chroma && log2_reg == 3'd5);

  // sig_coeff_flag with the transform-skip context on and off
  wire sig_bin = s2_fire && phase_reg == P_SIG;

  c_sig_ts_context_skipped :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) sig_bin && sig_ts_reg && ts_flag_reg);

  c_sig_ts_context_bypassed :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) sig_bin && sig_ts_reg && bypass_reg);

  c_sig_ts_context_off :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) sig_bin && !ts_ctx_reg && ts_flag_reg);

  // explicit_rdpcm_flag 0 and 1 with both directions, in skipped and bypassed blocks
  wire rdpcm_bin = s2_fire && phase_reg == P_RDPCM;
  wire rdir_bin = s2_fire && phase_reg == P_RDIR;

  c_rdpcm_off_skipped :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) rdpcm_bin && !s2_bin && ts_flag_reg);

  c_rdpcm_off_bypassed :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) rdpcm_bin && !s2_bin && bypass_reg);

  c_rdpcm_dir0_skipped :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) rdir_bin && !s2_bin && ts_flag_reg);

  c_rdpcm_dir1_skipped :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) rdir_bin && s2_bin && ts_flag_reg);

  c_rdpcm_dir0_bypassed :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) rdir_bin && !s2_bin && bypass_reg);

  c_rdpcm_dir1_bypassed :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) rdir_bin && s2_bin && bypass_reg);

  // Handoff held in P_START, then each way out of it
  wire start_leave = s2_fire && phase_reg == P_START;

  c_start_to_ts :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) start_leave ##1 phase_reg == P_TS);

  c_start_to_rdpcm :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) start_leave ##1 phase_reg == P_RDPCM);

  c_start_to_lastx :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) start_leave ##1 phase_reg == P_LASTX);

  c_start_to_lastx_explicit :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      start_leave && explicit_reg && !bypass_reg ##1 phase_reg == P_LASTX);

  c_start_to_lastx_bypassed :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      start_leave && bypass_reg && !explicit_reg ##1 phase_reg == P_LASTX);

  // Sub-blocks whose signs the RDPCM rules keep, and the cases that still hide one
  wire wide_close = close_we && sdh_reg && span_wide;

  c_no_hide_implicit :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      wide_close && implicit_reg && ts_flag_reg && !hidden);

  c_no_hide_explicit :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) wide_close && rdpcm_reg && !hidden);

  c_hide_skipped :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      wide_close && ts_flag_reg && !implicit_reg && !explicit_reg && hidden);

  c_hide_explicit_off :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      wide_close && ts_flag_reg && explicit_reg && !rdpcm_reg && hidden);

  c_hide_implicit_unskipped :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      wide_close && implicit_reg && !ts_flag_reg && hidden);

endmodule

bind nel_res nel_res_cov u_nel_res_cov (
    .clk         (clk),
    .rst_n       (rst_n),
    .tb_valid    (tb_valid),
    .tb_log2     (tb_log2),
    .tb_cidx     (tb_cidx),
    .tb_lower    (tb_lower),
    .log2_reg    (log2_reg),
    .cidx_reg    (cidx_reg),
    .scan_reg    (scan_reg),
    .s2_fire     (s2_fire),
    .s2_bin      (s2_bin),
    .phase_reg   (phase_reg),
    .k_reg       (k_reg),
    .close_we    (close_we),
    .cur_x       (cur_x),
    .cur_y       (cur_y),
    .ts_flag_reg (ts_flag_reg),
    .bypass_reg  (bypass_reg),
    .sdh_reg     (sdh_reg),
    .ts_ctx_reg  (ts_ctx_reg),
    .explicit_reg(explicit_reg),
    .implicit_reg(implicit_reg),
    .rdpcm_reg   (rdpcm_reg),
    .sig_ts_reg  (sig_ts_reg),
    .hidden      (hidden),
    .span_wide   ((u_sig.lastsig_reg > u_sig.firstsig_reg) &&
                  (u_sig.lastsig_reg - u_sig.firstsig_reg > 4'd3))
);
