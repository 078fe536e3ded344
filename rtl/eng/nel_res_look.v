// Residual scan lookups and significance contexts
`include "nel_defs.vh"

module nel_res_look (
    input  wire [           1:0] scan,
    input  wire [           1:0] size,
    input  wire [           2:0] log2_size,
    input  wire                  chroma,
    input  wire                  ts_ctx,
    input  wire [           4:0] lx,
    input  wire [           4:0] ly,
    input  wire [           3:0] sig_pos,
    input  wire [           5:0] cur_idx,
    input  wire [           5:0] nxt_idx,
    input  wire [           5:0] nxt2_idx,
    input  wire                  queue_load,
    input  wire [           1:0] pc_sig,
    input  wire [           1:0] pc_cur,
    input  wire [           1:0] pc_nxt,
    output wire [           4:0] last_x,
    output wire [           4:0] last_y,
    output wire [           3:0] lsp,
    output wire [           5:0] lsb,
    output wire                  lsb_dc,
    output wire [           1:0] p1_x,
    output wire [           1:0] p1_y,
    output wire [           1:0] p2_x,
    output wire [           1:0] p2_y,
    output wire [           1:0] ss_x,
    output wire [           1:0] ss_y,
    output wire [           1:0] p14_x,
    output wire [           1:0] p14_y,
    output wire [           5:0] sba_idx,
    output wire [           2:0] sba_x,
    output wire [           2:0] sba_y,
    output wire [           5:0] sbb_idx,
    output wire [           2:0] sbb_x,
    output wire [           2:0] sbb_y,
    output wire [`NEL_CTX_W-1:0] ctx_lp1,
    output wire [`NEL_CTX_W-1:0] ctx_lp2,
    output wire [`NEL_CTX_W-1:0] ctx_ss,
    output wire [`NEL_CTX_W-1:0] ctx_c15,
    output wire [`NEL_CTX_W-1:0] ctx_c14,
    output wire [`NEL_CTX_W-1:0] ctx_n15,
    output wire [`NEL_CTX_W-1:0] ctx_n14
);

  // Last position lookups
  assign last_x = (scan == 2'd2) ? ly : lx;
  assign last_y = (scan == 2'd2) ? lx : ly;
  assign lsb_dc = (last_x[4:2] == 3'd0) && (last_y[4:2] == 3'd0);

  nel_res_scan4_inv u_lsp (
      .scan(scan),
      .x   (last_x[1:0]),
      .y   (last_y[1:0]),
      .pos (lsp)
  );

  nel_res_scansb_inv u_lsb (
      .size(size),
      .scan(scan),
      .x   (last_x[4:2]),
      .y   (last_y[4:2]),
      .idx (lsb)
  );

  nel_res_scan4 u_p1 (
      .scan(scan),
      .pos (lsp - 4'd1),
      .x   (p1_x),
      .y   (p1_y)
  );

  nel_res_scan4 u_p2 (
      .scan(scan),
      .pos (lsp - 4'd2),
      .x   (p2_x),
      .y   (p2_y)
  );

  nel_res_scan4 u_ss (
      .scan(scan),
      .pos (sig_pos - 4'd2),
      .x   (ss_x),
      .y   (ss_y)
  );

  nel_res_scan4 u_p14 (
      .scan(scan),
      .pos (4'd14),
      .x   (p14_x),
      .y   (p14_y)
  );

  // Sub-block queue lookups
  assign sba_idx = cur_idx - 6'd1;
  assign sbb_idx = queue_load ? cur_idx - 6'd2 : nxt2_idx - 6'd1;

  nel_res_scansb u_sba (
      .size(size),
      .scan(scan),
      .idx (sba_idx),
      .x   (sba_x),
      .y   (sba_y)
  );

  nel_res_scansb u_sbb (
      .size(size),
      .scan(scan),
      .idx (sbb_idx),
      .x   (sbb_x),
      .y   (sbb_y)
  );

  // Significance contexts
  nel_res_sigctx u_ctx_lp1 (
      .log2_size(log2_size),
      .chroma   (chroma),
      .ts_ctx   (ts_ctx),
      .scan     (scan),
      .sb_dc    (lsb_dc),
      .xp       (p1_x),
      .yp       (p1_y),
      .prev_csbf(2'd0),
      .ctx      (ctx_lp1)
  );

  nel_res_sigctx u_ctx_lp2 (
      .log2_size(log2_size),
      .chroma   (chroma),
      .ts_ctx   (ts_ctx),
      .scan     (scan),
      .sb_dc    (lsb_dc),
      .xp       (p2_x),
      .yp       (p2_y),
      .prev_csbf(2'd0),
      .ctx      (ctx_lp2)
  );

  nel_res_sigctx u_ctx_ss (
      .log2_size(log2_size),
      .chroma   (chroma),
      .ts_ctx   (ts_ctx),
      .scan     (scan),
      .sb_dc    (cur_idx == 6'd0),
      .xp       (ss_x),
      .yp       (ss_y),
      .prev_csbf(pc_sig),
      .ctx      (ctx_ss)
  );

  nel_res_sigctx u_ctx_c15 (
      .log2_size(log2_size),
      .chroma   (chroma),
      .ts_ctx   (ts_ctx),
      .scan     (scan),
      .sb_dc    (cur_idx == 6'd0),
      .xp       (2'd3),
      .yp       (2'd3),
      .prev_csbf(pc_cur),
      .ctx      (ctx_c15)
  );

  nel_res_sigctx u_ctx_c14 (
      .log2_size(log2_size),
      .chroma   (chroma),
      .ts_ctx   (ts_ctx),
      .scan     (scan),
      .sb_dc    (cur_idx == 6'd0),
      .xp       (p14_x),
      .yp       (p14_y),
      .prev_csbf(pc_cur),
      .ctx      (ctx_c14)
  );

  nel_res_sigctx u_ctx_n15 (
      .log2_size(log2_size),
      .chroma   (chroma),
      .ts_ctx   (ts_ctx),
      .scan     (scan),
      .sb_dc    (nxt_idx == 6'd0),
      .xp       (2'd3),
      .yp       (2'd3),
      .prev_csbf(pc_nxt),
      .ctx      (ctx_n15)
  );

  nel_res_sigctx u_ctx_n14 (
      .log2_size(log2_size),
      .chroma   (chroma),
      .ts_ctx   (ts_ctx),
      .scan     (scan),
      .sb_dc    (nxt_idx == 6'd0),
      .xp       (p14_x),
      .yp       (p14_y),
      .prev_csbf(pc_nxt),
      .ctx      (ctx_n14)
  );

endmodule
