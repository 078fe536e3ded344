// Transform tree and residual handoff
`include "nel_defs.vh"

module nel_ctu_tt (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  abort,
    input  wire [           2:0] log2_min_tb,
    input  wire [           2:0] log2_max_tb,
    input  wire [           2:0] max_th_depth_intra,
    input  wire [           2:0] max_th_depth_inter,
    input  wire [           3:0] bit_depth_y,
    input  wire [           1:0] chroma_format,
    input  wire                  cu_qp_delta_enabled,
    input  wire                  ts_enabled,
    input  wire                  sdh_enabled,
    input  wire                  ts_context_enabled,
    input  wire                  implicit_rdpcm_enabled,
    input  wire                  explicit_rdpcm_enabled,
    input  wire [           1:0] log2_max_ts_minus2,
    input  wire [           2:0] cu_x8,
    input  wire [           2:0] cu_y8,
    input  wire [           2:0] cu_log2,
    input  wire                  cu_intra,
    input  wire                  cu_nxn,
    input  wire                  cu_part_split,
    input  wire                  cu_tqb,
    input  wire [          23:0] mode_y,
    input  wire [          23:0] mode_c,
    input  wire                  active,
    input  wire                  enter,
    input  wire                  step,
    input  wire                  stall,
    input  wire                  sel,
    input  wire                  qg_reset,
    input  wire [           3:0] s2_byp_bits,
    input  wire [           2:0] s2_byp_n,
    input  wire [           3:0] rec_left,
    input  wire                  rec_afull,
    input  wire                  cu_pending,
    output wire [ `NEL_OP_W-1:0] first_op,
    output wire [`NEL_CTX_W-1:0] first_ctx,
    output wire [           2:0] first_n,
    output wire [           2:0] first_need,
    output wire [ `NEL_OP_W-1:0] c0_op,
    output wire [`NEL_CTX_W-1:0] c0_ctx,
    output wire [           2:0] c0_n,
    output wire [           2:0] c0_need,
    output wire                  c0_exit,
    output wire [ `NEL_OP_W-1:0] c1_op,
    output wire [`NEL_CTX_W-1:0] c1_ctx,
    output wire [           2:0] c1_n,
    output wire [           2:0] c1_need,
    output wire                  c1_exit,
    output wire [ `NEL_OP_W-1:0] re_op,
    output wire [`NEL_CTX_W-1:0] re_ctx,
    output wire [           2:0] re_n,
    output wire [           2:0] re_need,
    output wire [           2:0] push_now,
    output reg  [           2:0] push_n,
    output reg  [          64:0] push_word,
    output wire [          63:0] push_word_late,
    output wire [           2:0] byp_used,
    output wire                  byp_done,
    output wire                  qp_bad,
    output wire                  hold,
    output wire                  owner,
    input  wire                  tb_done,
    output wire                  tb_valid,
    output wire                  hand_first,
    output reg  [           2:0] tb_log2,
    output reg  [           1:0] tb_cidx,
    output reg                   tb_lower,
    output reg  [           1:0] tb_scan,
    output reg                   tb_ts_allowed,
    output reg                   tb_bypass,
    output reg                   tb_sdh,
    output reg                   tb_ts_ctx,
    output reg                   tb_explicit,
    output reg                   tb_implicit
);

  `include "nel_ctu_tt_phase.vh"

  reg [3:0] phase_reg;
  reg [3:0] phase_next;
  reg [7:0] t_z_reg;
  reg [7:0] t_z_next;
  reg [2:0] t_log2_reg;
  reg [2:0] t_log2_next;
  reg [2:0] t_depth_reg;
  reg [2:0] t_depth_next;
  reg t_split_reg;
  reg t_split_next;
  reg [4:0] cbf_cb_reg;
  reg [4:0] cbf_cb_next;
  reg [4:0] cbf_cr_reg;
  reg [4:0] cbf_cr_next;
  reg [4:0] cbf_cb_lower_reg;
  reg [4:0] cbf_cb_lower_next;
  reg [4:0] cbf_cr_lower_reg;
  reg [4:0] cbf_cr_lower_next;
  reg cbf_luma_reg;
  reg cbf_luma_next;
  reg [4:0] blk_mask_reg;
  reg [4:0] blk_mask_next;
  reg [2:0] blk_cur_reg;
  reg [2:0] blk_cur_next;
  reg qp_coded_reg;
  reg qp_coded_next;
  reg [6:0] qp_val_reg;
  reg [6:0] qp_val_next;
  reg [6:0] qp_abs_reg;
  reg [6:0] qp_abs_next;
  reg [2:0] qp_bin_reg;
  reg [2:0] qp_bin_next;
  reg byp_unary_reg;
  reg byp_unary_next;
  reg [5:0] byp_rem_reg;
  reg [5:0] byp_rem_next;
  reg [5:0] byp_val_reg;
  reg [5:0] byp_val_next;
  reg owner_reg;
  reg owner_next;

  // Bypass groups of cu_qp_delta_abs and its sign
  wire [2:0] byp_ones;
  wire [3:0] byp_take;
  nel_ctu_byp u_byp (
      .unary    (byp_unary_reg),
      .remaining(byp_rem_reg),
      .bits     (s2_byp_bits),
      .avail    (s2_byp_n),
      .used     (byp_used),
      .done     (byp_done),
      .ones     (byp_ones),
      .take     (byp_take)
  );
  wire [5:0] byp_val_fl = (byp_val_reg << byp_used) | {2'd0, byp_take};
  wire [5:0] byp_val_un = byp_val_reg + {3'd0, byp_ones};

  wire [3:0] qp_bd_half = (bit_depth_y - 4'd8) + (bit_depth_y - 4'd8) + (bit_depth_y - 4'd8);

  // Suffix prefix ones after which cu_qp_delta_abs exceeds 26 + QpBdOffsetY / 2 whatever follows
  wire [5:0] qp_prefix_limit = (bit_depth_y > 4'd11) ? 6'd6 : 6'd5;
  wire fmt_444 = chroma_format == 2'd3;

  /* verilator lint_off UNUSEDSIGNAL */
  function [3:0] z_x4;
    input [7:0] z;
    begin
      z_x4 = {z[6], z[4], z[2], z[0]};
    end
  endfunction

  function [3:0] z_y4;
    input [7:0] z;
    begin
      z_y4 = {z[7], z[5], z[3], z[1]};
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function [1:0] scan_idx;
    input [5:0] mode;
    begin
      if (mode >= 6'd6 && mode <= 6'd14) begin
        scan_idx = 2'd2;
      end else if (mode >= 6'd22 && mode <= 6'd30) begin
        scan_idx = 2'd1;
      end else begin
        scan_idx = 2'd0;
      end
    end
  endfunction

  // Candidates for both values of the bin in S2
  wire [3:0] first_phase;
  wire       first_split;
  wire [3:0] cand0_phase;
  wire       cand0_tt;
  wire [7:0] cand0_tz;
  wire [2:0] cand0_tlog2;
  wire [2:0] cand0_tdepth;
  wire       cand0_tsplit;
  wire [3:0] cand1_phase;
  wire       cand1_tt;
  wire [7:0] cand1_tz;
  wire [2:0] cand1_tlog2;
  wire [2:0] cand1_tdepth;
  wire       cand1_tsplit;
  wire       leaf_small;
  wire       chroma_here;
  wire       blk_cb;
  wire       blk_cr;
  wire       blk_cb_lower;
  wire       blk_cr_lower;
  wire       luma_parsed;

  nel_ctu_tt_cand u_cand (
      .log2_min_tb        (log2_min_tb),
      .log2_max_tb        (log2_max_tb),
      .max_th_depth_intra (max_th_depth_intra),
      .max_th_depth_inter (max_th_depth_inter),
      .cu_qp_delta_enabled(cu_qp_delta_enabled),
      .chroma_format      (chroma_format),
      .cu_log2            (cu_log2),
      .cu_intra           (cu_intra),
      .cu_nxn             (cu_nxn),
      .cu_part_split      (cu_part_split),
      .active             (active),
      .stall              (stall),
      .rec_left           (rec_left),
      .rec_afull          (rec_afull),
      .cu_pending         (cu_pending),
      .phase_reg          (phase_reg),
      .t_z_reg            (t_z_reg),
      .t_log2_reg         (t_log2_reg),
      .t_depth_reg        (t_depth_reg),
      .t_split_reg        (t_split_reg),
      .cbf_cb_reg         (cbf_cb_reg),
      .cbf_cr_reg         (cbf_cr_reg),
      .cbf_cb_lower_reg   (cbf_cb_lower_reg),
      .cbf_cr_lower_reg   (cbf_cr_lower_reg),
      .qp_coded_reg       (qp_coded_reg),
      .qp_bin_reg         (qp_bin_reg),
      .blk_mask_reg       (blk_mask_reg),
      .blk_cur_reg        (blk_cur_reg),
      .first_phase        (first_phase),
      .first_op           (first_op),
      .first_ctx          (first_ctx),
      .first_n            (first_n),
      .first_need         (first_need),
      .first_split        (first_split),
      .c0_op              (c0_op),
      .c0_ctx             (c0_ctx),
      .c0_n               (c0_n),
      .c0_need            (c0_need),
      .c0_exit            (c0_exit),
      .c0_phase           (cand0_phase),
      .c0_tt              (cand0_tt),
      .c0_tz              (cand0_tz),
      .c0_tlog2           (cand0_tlog2),
      .c0_tdepth          (cand0_tdepth),
      .c0_tsplit          (cand0_tsplit),
      .c1_op              (c1_op),
      .c1_ctx             (c1_ctx),
      .c1_n               (c1_n),
      .c1_need            (c1_need),
      .c1_exit            (c1_exit),
      .c1_phase           (cand1_phase),
      .c1_tt              (cand1_tt),
      .c1_tz              (cand1_tz),
      .c1_tlog2           (cand1_tlog2),
      .c1_tdepth          (cand1_tdepth),
      .c1_tsplit          (cand1_tsplit),
      .re_op              (re_op),
      .re_ctx             (re_ctx),
      .re_n               (re_n),
      .re_need            (re_need),
      .push_now           (push_now),
      .leaf_small         (leaf_small),
      .chroma_here        (chroma_here),
      .blk_cb             (blk_cb),
      .blk_cr             (blk_cr),
      .blk_cb_lower       (blk_cb_lower),
      .blk_cr_lower       (blk_cr_lower),
      .luma_parsed        (luma_parsed)
  );

  // Value of cu_qp_delta at the end of its syntax
  reg qp_coded_tu;
  reg [6:0] qp_val_eff;
  reg qp_range_err;
  reg [63:0] word_tu;
  wire luma_bin = luma_parsed ? sel : 1'b1;
  wire [3:0] tu_x4 = {cu_x8, 1'b0} + z_x4(t_z_reg);
  wire [3:0] tu_y4 = {cu_y8, 1'b0} + z_y4(t_z_reg);
  always @(*) begin
    qp_coded_tu  = 1'b0;
    qp_val_eff   = qp_val_reg;
    qp_range_err = 1'b0;
    if (phase_reg == TP_QP_PRE) begin
      qp_coded_tu = 1'b1;
      qp_val_eff  = 7'd0;
    end else if (phase_reg == TP_QP_SIGN) begin
      qp_coded_tu = 1'b1;
      qp_val_eff = byp_take[0] ? 7'd0 - qp_abs_reg : qp_abs_reg;
      qp_range_err = byp_take[0] ? (qp_abs_reg > 7'd26 + {3'd0, qp_bd_half}) :
                                   (qp_abs_reg > 7'd25 + {3'd0, qp_bd_half});
    end
    word_tu        = 64'd0;
    word_tu[7:0]   = `NEL_REC_TU;
    word_tu[23:20] = tu_x4;
    word_tu[27:24] = tu_y4;
    word_tu[29:28] = t_log2_reg[1:0] - 2'd2;
    word_tu[31]    = blk_cb;
    word_tu[32]    = blk_cr;
    word_tu[33]    = chroma_here;
    word_tu[34]    = qp_coded_tu;
    word_tu[45]    = blk_cb_lower;
    word_tu[46]    = blk_cr_lower;
  end

  // Parameters of the next transform block, taken in the order luma, Cb upper, Cb lower, Cr upper
  // and Cr lower
  reg [2:0] hand_blk;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [4:0] hand_mask;
  /* verilator lint_on UNUSEDSIGNAL */
  always @(*) begin
    hand_mask = (phase_reg == TP_RES) ? (blk_mask_reg & ~(5'd1 << blk_cur_reg)) : blk_mask_next;
    if (hand_mask[0]) begin
      hand_blk = BLK_LUMA;
    end else if (hand_mask[1]) begin
      hand_blk = BLK_CB;
    end else if (hand_mask[2]) begin
      hand_blk = BLK_CB_LOWER;
    end else if (hand_mask[3]) begin
      hand_blk = BLK_CR;
    end else begin
      hand_blk = BLK_CR_LOWER;
    end
  end
  wire hand_luma = hand_blk == BLK_LUMA;
  wire [1:0] hand_cidx = hand_luma ? 2'd0 : (hand_blk <= BLK_CB_LOWER) ? 2'd1 : 2'd2;
  wire hand_lower = (hand_blk == BLK_CB_LOWER) || (hand_blk == BLK_CR_LOWER);

  // Partition of the block for the intra modes, the quadrant at depth 1 of an NxN CU
  wire [2:0] part_shift = {cu_log2[1:0] - 2'd3, 1'b0};
  wire [1:0] part = (cu_intra && cu_nxn) ? t_z_reg[part_shift+:2] : 2'd0;
  wire [5:0] luma_mode = mode_y[part*6+:6];
  wire [5:0] chroma_mode = mode_c[part*6+:6];

  // Chroma block size log2TrafoSizeC, and the scan of H.265 7.4.9.11
  wire [2:0] chroma_log2 = fmt_444 ? t_log2_reg : leaf_small ? 3'd2 : t_log2_reg - 3'd1;
  wire [2:0] hand_log2 = hand_luma ? t_log2_reg : chroma_log2;
  wire hand_mode_scan = hand_luma ? (hand_log2 <= 3'd3) :
                                    ((hand_log2 == 3'd2) || (fmt_444 && (hand_log2 == 3'd3)));
  wire [1:0] hand_scan = (!cu_intra || !hand_mode_scan) ? 2'd0 : scan_idx(
      hand_luma ? luma_mode : chroma_mode
  );

  // Transform skip, RDPCM and sign hiding fields of a luma and a chroma block, from registered
  // CU, mode and picture fields, so that the bin only selects between them
  wire [2:0] log2_max_ts = {1'b0, log2_max_ts_minus2} + 3'd2;
  wire ts_base = ts_enabled && !cu_tqb;
  wire ts_luma = ts_base && (t_log2_reg <= log2_max_ts);
  wire ts_chroma = ts_base && (chroma_log2 <= log2_max_ts);
  wire implicit_base = implicit_rdpcm_enabled && cu_intra;
  wire implicit_luma = implicit_base && ((luma_mode == 6'd10) || (luma_mode == 6'd26));
  wire implicit_chroma = implicit_base && ((chroma_mode == 6'd10) || (chroma_mode == 6'd26));
  wire explicit_cu = explicit_rdpcm_enabled && !cu_intra;

  // Next block of the transform unit handed over in the cycle the last one returns. Its fields
  // are loaded while the residual unit works, and the record queue and pending CU record
  // checked then, since neither changes while that unit owns S1.
  wire [4:0] rest_mask = blk_mask_reg & ~(5'd1 << blk_cur_reg);
  reg tb_valid_reg;
  reg tb_next_reg;
  wire tb_load_next = (phase_reg == TP_RES) && owner_reg && !tb_valid;
  wire hand_now = active && !stall && !abort && (phase_reg == TP_RES) && owner_reg && tb_done &&
      tb_next_reg;

  // State update at the edge where the operation in S2 fires
  wire fire = step && active && !stall;
  always @(*) begin
    phase_next        = phase_reg;
    t_z_next          = t_z_reg;
    t_log2_next       = t_log2_reg;
    t_depth_next      = t_depth_reg;
    t_split_next      = t_split_reg;
    cbf_cb_next       = cbf_cb_reg;
    cbf_cr_next       = cbf_cr_reg;
    cbf_cb_lower_next = cbf_cb_lower_reg;
    cbf_cr_lower_next = cbf_cr_lower_reg;
    cbf_luma_next     = cbf_luma_reg;
    blk_mask_next     = blk_mask_reg;
    blk_cur_next      = blk_cur_reg;
    qp_coded_next     = qp_coded_reg;
    qp_val_next       = qp_val_reg;
    qp_abs_next       = qp_abs_reg;
    qp_bin_next       = qp_bin_reg;
    byp_unary_next    = byp_unary_reg;
    byp_rem_next      = byp_rem_reg;
    byp_val_next      = byp_val_reg;
    owner_next        = owner_reg;
    push_n            = 3'd0;
    push_word         = {1'b1, word_tu};

    if (fire) begin
      phase_next = sel ? cand1_phase : cand0_phase;
      case (phase_reg)
        TP_NODE:     t_split_next = 1'b1;
        TP_SPLIT:    t_split_next = sel;
        TP_CB:       cbf_cb_next[t_depth_reg] = sel;
        TP_CR:       cbf_cr_next[t_depth_reg] = sel;
        TP_CB_LOWER: cbf_cb_lower_next[t_depth_reg] = sel;
        TP_CR_LOWER: cbf_cr_lower_next[t_depth_reg] = sel;
        TP_LUMA: begin
          cbf_luma_next = luma_bin;
          blk_mask_next = {blk_cr_lower, blk_cr, blk_cb_lower, blk_cb, luma_bin};
          if (phase_next == TP_QP_PRE) begin
            qp_coded_next = 1'b1;
            qp_bin_next   = 3'd0;
          end else begin
            push_n = 3'd1;
          end
        end
        TP_QP_PRE: begin
          qp_bin_next = qp_bin_reg + 3'd1;
          if (!sel) begin
            qp_abs_next = {4'd0, qp_bin_reg};
            if (qp_bin_reg == 3'd0) begin
              qp_val_next = 7'd0;
              push_n      = 3'd1;
            end else begin
              byp_unary_next = 1'b0;
              byp_rem_next   = 6'd1;
              byp_val_next   = 6'd0;
            end
          end else if (qp_bin_reg == 3'd4) begin
            byp_unary_next = 1'b1;
            byp_rem_next   = qp_prefix_limit;
            byp_val_next   = 6'd0;
          end
        end
        TP_QP_EGP: begin
          byp_rem_next = byp_rem_reg - {3'd0, byp_used};
          byp_val_next = byp_val_un;
          if (byp_done) begin
            byp_unary_next = 1'b0;
            byp_val_next   = 6'd0;
            if (byp_val_un == qp_prefix_limit) begin
              phase_next = TP_HALT;
            end else if (byp_val_un == 6'd0) begin
              qp_abs_next  = 7'd5;
              byp_rem_next = 6'd1;
            end else begin
              phase_next   = TP_QP_EGS;
              byp_rem_next = byp_val_un;
              qp_abs_next  = {1'b0, byp_val_un};
            end
          end
        end
        TP_QP_EGS: begin
          byp_rem_next = byp_rem_reg - {3'd0, byp_used};
          byp_val_next = byp_val_fl;
          if (byp_done) begin
            qp_abs_next  = 7'd4 + (7'd1 << qp_abs_reg[2:0]) + {1'b0, byp_val_fl};
            byp_rem_next = 6'd1;
            byp_val_next = 6'd0;
          end
        end
        TP_QP_SIGN: begin
          byp_rem_next = byp_rem_reg - {3'd0, byp_used};
          if (byp_done) begin
            qp_val_next = qp_val_eff;
            if (qp_range_err) begin
              phase_next = TP_HALT;
            end else begin
              push_n = 3'd1;
            end
          end
        end
        TP_RES: begin
          owner_next    = 1'b0;
          blk_mask_next = rest_mask;
        end
        default:     ;
      endcase

      // Effects of the selected candidate
      if (sel ? cand1_tt : cand0_tt) begin
        t_z_next                        = sel ? cand1_tz : cand0_tz;
        t_log2_next                     = sel ? cand1_tlog2 : cand0_tlog2;
        t_depth_next                    = sel ? cand1_tdepth : cand0_tdepth;
        t_split_next                    = sel ? cand1_tsplit : cand0_tsplit;
        cbf_cb_next[t_depth_next]       = 1'b0;
        cbf_cr_next[t_depth_next]       = 1'b0;
        cbf_cb_lower_next[t_depth_next] = 1'b0;
        cbf_cr_lower_next[t_depth_next] = 1'b0;
      end
      if (phase_next == TP_HAND) begin
        blk_cur_next = hand_blk;
        owner_next   = 1'b1;
      end
    end

    // Keep S1 for the residual unit, which takes the next block at once
    if (hand_now) begin
      phase_next    = TP_RES;
      owner_next    = 1'b1;
      blk_cur_next  = hand_blk;
      blk_mask_next = rest_mask;
    end

    // Enter the tree at its root
    if (enter) begin
      phase_next           = first_phase;
      t_z_next             = 8'd0;
      t_log2_next          = cu_log2;
      t_depth_next         = 3'd0;
      t_split_next         = first_split;
      cbf_cb_next[0]       = 1'b0;
      cbf_cr_next[0]       = 1'b0;
      cbf_cb_lower_next[0] = 1'b0;
      cbf_cr_lower_next[0] = 1'b0;
    end
    if (qg_reset) begin
      qp_coded_next = 1'b0;
      qp_val_next   = 7'd0;
    end
    if (abort) begin
      phase_next = TP_NODE;
      owner_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      phase_reg        <= TP_NODE;
      t_z_reg          <= 8'd0;
      t_log2_reg       <= 3'd2;
      t_depth_reg      <= 3'd0;
      t_split_reg      <= 1'b0;
      cbf_cb_reg       <= 5'd0;
      cbf_cr_reg       <= 5'd0;
      cbf_cb_lower_reg <= 5'd0;
      cbf_cr_lower_reg <= 5'd0;
      cbf_luma_reg     <= 1'b0;
      blk_mask_reg     <= 5'd0;
      blk_cur_reg      <= 3'd0;
      qp_coded_reg     <= 1'b0;
      qp_val_reg       <= 7'd0;
      qp_abs_reg       <= 7'd0;
      qp_bin_reg       <= 3'd0;
      byp_unary_reg    <= 1'b0;
      byp_rem_reg      <= 6'd0;
      byp_val_reg      <= 6'd0;
      owner_reg        <= 1'b0;
    end else begin
      phase_reg        <= phase_next;
      t_z_reg          <= t_z_next;
      t_log2_reg       <= t_log2_next;
      t_depth_reg      <= t_depth_next;
      t_split_reg      <= t_split_next;
      cbf_cb_reg       <= cbf_cb_next;
      cbf_cr_reg       <= cbf_cr_next;
      cbf_cb_lower_reg <= cbf_cb_lower_next;
      cbf_cr_lower_reg <= cbf_cr_lower_next;
      cbf_luma_reg     <= cbf_luma_next;
      blk_mask_reg     <= blk_mask_next;
      blk_cur_reg      <= blk_cur_next;
      qp_coded_reg     <= qp_coded_next;
      qp_val_reg       <= qp_val_next;
      qp_abs_reg       <= qp_abs_next;
      qp_bin_reg       <= qp_bin_next;
      byp_unary_reg    <= byp_unary_next;
      byp_rem_reg      <= byp_rem_next;
      byp_val_reg      <= byp_val_next;
      owner_reg        <= owner_next;
    end
  end

  // Push the TU word without cbf_luma and CuQpDeltaVal, which the bin decodes. The queue takes
  // them one cycle later, from cbf_luma_reg and from the captured value.
  reg [6:0] late_qp_reg;
  always @(posedge clk) begin
    late_qp_reg <= qp_val_eff;
  end
  assign push_word_late = {22'd0, late_qp_reg, 4'd0, cbf_luma_reg, 30'd0};

  // Residual handoff, with the fields of the next block loaded while the residual unit works
  always @(posedge clk) begin
    if (!rst_n) begin
      tb_valid_reg  <= 1'b0;
      tb_next_reg   <= 1'b0;
      tb_log2       <= 3'd2;
      tb_cidx       <= 2'd0;
      tb_lower      <= 1'b0;
      tb_scan       <= 2'd0;
      tb_ts_allowed <= 1'b0;
      tb_bypass     <= 1'b0;
      tb_sdh        <= 1'b0;
      tb_ts_ctx     <= 1'b0;
      tb_explicit   <= 1'b0;
      tb_implicit   <= 1'b0;
    end else begin
      tb_valid_reg <= fire && (phase_next == TP_HAND) && !abort;
      tb_next_reg  <= tb_load_next && (rest_mask != 5'd0) && (rec_left == 4'd0) && !cu_pending;
      if ((fire && (phase_next == TP_HAND)) || tb_load_next) begin
        tb_log2       <= hand_log2;
        tb_cidx       <= hand_cidx;
        tb_lower      <= hand_lower;
        tb_scan       <= hand_scan;
        tb_ts_allowed <= hand_luma ? ts_luma : ts_chroma;
        tb_bypass     <= cu_tqb;
        tb_sdh        <= sdh_enabled;
        tb_ts_ctx     <= ts_context_enabled;
        tb_explicit   <= explicit_cu;
        tb_implicit   <= hand_luma ? implicit_luma : implicit_chroma;
      end
    end
  end

  assign qp_bad = fire && (((phase_reg == TP_QP_SIGN) && byp_done && qp_range_err) ||
                           ((phase_reg == TP_QP_EGP) && byp_done && (byp_val_un == qp_prefix_limit)));
  assign hold = owner_reg ? !(phase_reg == TP_HAND || tb_done) :
                            (active && phase_reg == TP_RES && !tb_done);
  assign owner = owner_reg && !(tb_done && !hand_now);
  assign tb_valid = tb_valid_reg || hand_now;
  assign hand_first = tb_valid_reg;

endmodule
