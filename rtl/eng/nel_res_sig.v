// Residual positions and significance pass
`include "nel_defs.vh"

module nel_res_sig (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  clr,
    input  wire [           1:0] scan,
    input  wire [           2:0] log2_size,
    input  wire                  chroma,
    input  wire                  ts_ctx,
    input  wire                  hide_allowed,
    input  wire                  blk_start,
    input  wire                  last_end,
    input  wire [           3:0] last_xpre,
    input  wire [           3:0] last_ypre,
    input  wire                  lsuf_fire,
    input  wire [           2:0] lsuf_used,
    input  wire [           3:0] lsuf_bits,
    input  wire                  lastpos_fire,
    input  wire                  csbf_fire,
    input  wire                  sig_fire,
    input  wire                  adv,
    input  wire                  s2_bin,
    output wire [           3:0] sn,
    output wire                  infer,
    output wire [           4:0] nsig,
    output wire [           3:0] lsp,
    output wire                  lsb_dc,
    output wire [`NEL_CTX_W-1:0] ctx_lp1,
    output wire [`NEL_CTX_W-1:0] ctx_c15,
    output wire [`NEL_CTX_W-1:0] ctx_n15,
    output wire [`NEL_CTX_W-1:0] nn_ctx,
    output wire [           1:0] pc_nxt,
    output wire                  cur_dc,
    output wire                  nxt_dc,
    output wire [          63:0] pos,
    output wire [          15:0] sigmap,
    output wire [           2:0] cur_x,
    output wire [           2:0] cur_y,
    output wire [           3:0] first_pos,
    output wire                  hidden
);

  `include "nel_res_last.vh"

  function [4:0] suffix_base;
    input [3:0] prefix;
    begin
      if (prefix > 4'd3) suffix_base = {3'd0, 1'b1, prefix[0]} << (prefix[3:1] - 3'd1);
      else suffix_base = {1'b0, prefix};
    end
  endfunction

  // Read previous coded sub-block flags of a sub-block
  function [1:0] prev_csbf;
    input [63:0] flags;
    input [2:0] x;
    input [2:0] y;
    input [3:0] limit;
    reg right, below;
    begin
      right = ({1'b0, x} < limit) ? flags[{y, x}+6'd1] : 1'b0;
      below = ({1'b0, y} < limit) ? flags[{y, x}+6'd8] : 1'b0;
      prev_csbf = {below, right};
    end
  endfunction

  // Last position
  reg [4:0] lx_reg, lx_next;
  reg [4:0] ly_reg, ly_next;
  reg [1:0] xsb_reg, xsb_next;
  reg [1:0] ysb_reg, ysb_next;
  reg [2:0] lsq_reg, lsq_next;

  // Sub-block queue and flags
  reg [63:0] csbf_reg, csbf_next;
  reg [5:0] cur_idx_reg, cur_idx_next;
  reg [2:0] cur_x_reg, cur_x_next;
  reg [2:0] cur_y_reg, cur_y_next;
  reg [5:0] nxt_idx_reg, nxt_idx_next;
  reg [2:0] nxt_x_reg, nxt_x_next;
  reg [2:0] nxt_y_reg, nxt_y_next;
  reg [5:0] nxt2_idx_reg, nxt2_idx_next;
  reg [2:0] nxt2_x_reg, nxt2_x_next;
  reg [2:0] nxt2_y_reg, nxt2_y_next;
  reg sbq_load_reg, sbq_load_next;

  // Significance pass
  reg [3:0] sn_reg, sn_next;
  reg [3:0] sr_reg, sr_next;
  reg [3:0] nn_r_reg, nn_r_next;
  reg [`NEL_CTX_W-1:0] nn_ctx_reg, nn_ctx_next;
  reg [1:0] pc_reg, pc_next;
  reg infer_reg, infer_next;
  reg [15:0] sigmap_reg, sigmap_next;
  reg [63:0] pos_reg, pos_next;
  reg [4:0] nsig_reg, nsig_next;
  reg [3:0] lastsig_reg, lastsig_next;
  reg [3:0] firstsig_reg, firstsig_next;

  wire [1:0] size = log2_size[1:0] - 2'd2;
  wire [3:0] sbw_m1 = (4'd1 << size) - 4'd1;
  wire [1:0] pc_cur = prev_csbf(csbf_reg, cur_x_reg, cur_y_reg, sbw_m1);
  assign pc_nxt = prev_csbf(csbf_reg, nxt_x_reg, nxt_y_reg, sbw_m1);

  // Scan lookups and significance contexts
  wire [4:0] last_x;
  wire [4:0] last_y;
  wire [5:0] lsb;
  wire [1:0] p1_x;
  wire [1:0] p1_y;
  wire [1:0] p2_x;
  wire [1:0] p2_y;
  wire [1:0] ss_x;
  wire [1:0] ss_y;
  wire [1:0] p14_x;
  wire [1:0] p14_y;
  wire [5:0] sba_idx;
  wire [2:0] sba_x;
  wire [2:0] sba_y;
  wire [5:0] sbb_idx;
  wire [2:0] sbb_x;
  wire [2:0] sbb_y;
  wire [`NEL_CTX_W-1:0] ctx_lp2;
  wire [`NEL_CTX_W-1:0] ctx_ss;
  wire [`NEL_CTX_W-1:0] ctx_c14;
  wire [`NEL_CTX_W-1:0] ctx_n14;

  nel_res_look u_look (
      .scan      (scan),
      .size      (size),
      .log2_size (log2_size),
      .chroma    (chroma),
      .ts_ctx    (ts_ctx),
      .lx        (lx_reg),
      .ly        (ly_reg),
      .sig_pos   (sn_reg),
      .cur_idx   (cur_idx_reg),
      .nxt_idx   (nxt_idx_reg),
      .nxt2_idx  (nxt2_idx_reg),
      .queue_load(sbq_load_reg),
      .pc_sig    (pc_reg),
      .pc_cur    (pc_cur),
      .pc_nxt    (pc_nxt),
      .last_x    (last_x),
      .last_y    (last_y),
      .lsp       (lsp),
      .lsb       (lsb),
      .lsb_dc    (lsb_dc),
      .p1_x      (p1_x),
      .p1_y      (p1_y),
      .p2_x      (p2_x),
      .p2_y      (p2_y),
      .ss_x      (ss_x),
      .ss_y      (ss_y),
      .p14_x     (p14_x),
      .p14_y     (p14_y),
      .sba_idx   (sba_idx),
      .sba_x     (sba_x),
      .sba_y     (sba_y),
      .sbb_idx   (sbb_idx),
      .sbb_x     (sbb_x),
      .sbb_y     (sbb_y),
      .ctx_lp1   (ctx_lp1),
      .ctx_lp2   (ctx_lp2),
      .ctx_ss    (ctx_ss),
      .ctx_c15   (ctx_c15),
      .ctx_c14   (ctx_c14),
      .ctx_n15   (ctx_n15),
      .ctx_n14   (ctx_n14)
  );

  // Sign hiding of the current sub-block
  wire [3:0] sig_span = lastsig_reg - firstsig_reg;
  assign hidden = hide_allowed && (lastsig_reg > firstsig_reg) && (sig_span > 4'd3);
  wire [3:0] first_rank = nsig_reg[3:0] - 4'd1;
  assign first_pos = pos_reg[first_rank*4+:4];

  // Enter the significance pass of a sub-block at position 15
  task enter_sig15;
    input [`NEL_CTX_W-1:0] ctx14;
    input [1:0] pc;
    input infer_start;
    input [3:0] pos14;
    begin
      sn_next = 4'd15;
      sr_next = 4'd15;
      nn_r_next = pos14;
      nn_ctx_next = ctx14;
      pc_next = pc;
      infer_next = infer_start;
      nsig_next = 5'd0;
      sigmap_next = 16'd0;
    end
  endtask

  // Move to the next sub-block in scan order
  task advance;
    input [5:0] cur_idx;
    input [5:0] nxt_idx;
    input [2:0] nxt_x;
    input [2:0] nxt_y;
    input [5:0] nxt2_idx;
    input [2:0] nxt2_x;
    input [2:0] nxt2_y;
    input [5:0] new_idx;
    input [2:0] new_x;
    input [2:0] new_y;
    input [`NEL_CTX_W-1:0] ctx14;
    input [1:0] pc;
    input [3:0] pos14;
    begin
      if (cur_idx != 6'd0) begin
        cur_idx_next = nxt_idx;
        cur_x_next = nxt_x;
        cur_y_next = nxt_y;
        nxt_idx_next = nxt2_idx;
        nxt_x_next = nxt2_x;
        nxt_y_next = nxt2_y;
        nxt2_idx_next = new_idx;
        nxt2_x_next = new_x;
        nxt2_y_next = new_y;
        if (nxt_idx == 6'd0) enter_sig15(ctx14, pc, 1'b0, pos14);
      end
    end
  endtask

  integer i;
  always @(*) begin
    lx_next = lx_reg;
    ly_next = ly_reg;
    xsb_next = xsb_reg;
    ysb_next = ysb_reg;
    lsq_next = lsq_reg;
    csbf_next = csbf_reg;
    cur_idx_next = cur_idx_reg;
    cur_x_next = cur_x_reg;
    cur_y_next = cur_y_reg;
    nxt_idx_next = nxt_idx_reg;
    nxt_x_next = nxt_x_reg;
    nxt_y_next = nxt_y_reg;
    nxt2_idx_next = nxt2_idx_reg;
    nxt2_x_next = nxt2_x_reg;
    nxt2_y_next = nxt2_y_reg;
    sbq_load_next = 1'b0;
    sn_next = sn_reg;
    sr_next = sr_reg;
    nn_r_next = nn_r_reg;
    nn_ctx_next = nn_ctx_reg;
    pc_next = pc_reg;
    infer_next = infer_reg;
    sigmap_next = sigmap_reg;
    pos_next = pos_reg;
    nsig_next = nsig_reg;
    lastsig_next = lastsig_reg;
    firstsig_next = firstsig_reg;

    // Fill the sub-block queue after the last position
    if (sbq_load_reg) begin
      nxt_idx_next = sba_idx;
      nxt_x_next = sba_x;
      nxt_y_next = sba_y;
      nxt2_idx_next = sbb_idx;
      nxt2_x_next = sbb_x;
      nxt2_y_next = sbb_y;
    end

    if (blk_start) csbf_next = 64'd0;

    // Take the last position prefixes
    if (last_end) begin
      xsb_next = last_suffix_bits(last_xpre);
      ysb_next = last_suffix_bits(last_ypre);
      lx_next  = suffix_base(last_xpre);
      ly_next  = suffix_base(last_ypre);
      lsq_next = 3'd0;
    end

    // Shift in the last position suffix bins, x first
    if (lsuf_fire) begin
      for (i = 0; i < 4; i = i + 1) begin
        if (i < lsuf_used) begin
          if (lsq_reg + i[2:0] < {1'b0, xsb_reg}) begin
            lx_next[xsb_reg-3'd1-lsq_reg-i[2:0]] = lsuf_bits[i];
          end else begin
            ly_next[{1'b0, xsb_reg}+{1'b0, ysb_reg}-3'd1-lsq_reg-i[2:0]] = lsuf_bits[i];
          end
        end
      end
      lsq_next = lsq_reg + lsuf_used;
    end

    // Start the last sub-block at the last position
    if (lastpos_fire) begin
      csbf_next[{last_y[4:2], last_x[4:2]}] = 1'b1;
      cur_idx_next = lsb;
      cur_x_next = last_x[4:2];
      cur_y_next = last_y[4:2];
      sbq_load_next = 1'b1;
      sigmap_next = 16'd1 << {last_y[1:0], last_x[1:0]};
      pos_next[3:0] = {last_y[1:0], last_x[1:0]};
      nsig_next = 5'd1;
      lastsig_next = lsp;
      firstsig_next = lsp;
      pc_next = 2'd0;
      infer_next = 1'b0;
      if (lsp != 4'd0) begin
        sn_next = lsp - 4'd1;
        sr_next = {p1_y, p1_x};
        nn_r_next = {p2_y, p2_x};
        nn_ctx_next = ctx_lp2;
      end
    end

    // Decode a coded sub-block flag
    if (csbf_fire) begin
      csbf_next[{cur_y_reg, cur_x_reg}] = s2_bin;
      if (s2_bin) enter_sig15(ctx_c14, pc_cur, 1'b1, {p14_y, p14_x});
      else
        advance(cur_idx_reg, nxt_idx_reg, nxt_x_reg, nxt_y_reg, nxt2_idx_reg, nxt2_x_reg,
                nxt2_y_reg, sbb_idx, sbb_x, sbb_y, ctx_n14, pc_nxt, {p14_y, p14_x});
    end

    // Decode a significance flag
    if (sig_fire) begin
      if (s2_bin) begin
        sigmap_next[sr_reg] = 1'b1;
        pos_next[nsig_reg[3:0]*4+:4] = sr_reg;
        nsig_next = nsig_reg + 5'd1;
        firstsig_next = sn_reg;
        if (nsig_reg == 5'd0) lastsig_next = sn_reg;
        infer_next = 1'b0;
      end
      if ((sn_reg >= 4'd2) || ((sn_reg == 4'd1) && (s2_bin || !infer_reg))) begin
        sn_next = sn_reg - 4'd1;
        sr_next = nn_r_reg;
        nn_r_next = {ss_y, ss_x};
        nn_ctx_next = ctx_ss;
      end else if (sn_reg == 4'd1) begin
        sigmap_next[nn_r_reg] = 1'b1;
        pos_next[3:0] = nn_r_reg;
        nsig_next = 5'd1;
        firstsig_next = 4'd0;
        lastsig_next = 4'd0;
      end else if ((nsig_reg == 5'd0) && !s2_bin) begin
        advance(cur_idx_reg, nxt_idx_reg, nxt_x_reg, nxt_y_reg, nxt2_idx_reg, nxt2_x_reg,
                nxt2_y_reg, sbb_idx, sbb_x, sbb_y, ctx_n14, pc_nxt, {p14_y, p14_x});
      end
    end

    if (adv)
      advance(cur_idx_reg, nxt_idx_reg, nxt_x_reg, nxt_y_reg, nxt2_idx_reg, nxt2_x_reg, nxt2_y_reg,
              sbb_idx, sbb_x, sbb_y, ctx_n14, pc_nxt, {p14_y, p14_x});
  end

  always @(posedge clk) begin
    if (!rst_n || clr) sbq_load_reg <= 1'b0;
    else sbq_load_reg <= sbq_load_next;
  end

  // Data registers are loaded before use in every block, so they need no reset
  always @(posedge clk) begin
    lx_reg <= lx_next;
    ly_reg <= ly_next;
    xsb_reg <= xsb_next;
    ysb_reg <= ysb_next;
    lsq_reg <= lsq_next;
    csbf_reg <= csbf_next;
    cur_idx_reg <= cur_idx_next;
    cur_x_reg <= cur_x_next;
    cur_y_reg <= cur_y_next;
    nxt_idx_reg <= nxt_idx_next;
    nxt_x_reg <= nxt_x_next;
    nxt_y_reg <= nxt_y_next;
    nxt2_idx_reg <= nxt2_idx_next;
    nxt2_x_reg <= nxt2_x_next;
    nxt2_y_reg <= nxt2_y_next;
    sn_reg <= sn_next;
    sr_reg <= sr_next;
    nn_r_reg <= nn_r_next;
    nn_ctx_reg <= nn_ctx_next;
    pc_reg <= pc_next;
    infer_reg <= infer_next;
    sigmap_reg <= sigmap_next;
    pos_reg <= pos_next;
    nsig_reg <= nsig_next;
    lastsig_reg <= lastsig_next;
    firstsig_reg <= firstsig_next;
  end

  assign sn = sn_reg;
  assign infer = infer_reg;
  assign nsig = nsig_reg;
  assign nn_ctx = nn_ctx_reg;
  assign cur_dc = (cur_idx_reg == 6'd0);
  assign nxt_dc = (nxt_idx_reg == 6'd0);
  assign pos = pos_reg;
  assign sigmap = sigmap_reg;
  assign cur_x = cur_x_reg;
  assign cur_y = cur_y_reg;

endmodule
