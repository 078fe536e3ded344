// Coding-tree phase control
`include "nel_defs.vh"

module nel_ctu_ctl (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire                 abort,
    input  wire [          2:0] log2_ctb,
    input  wire [          2:0] log2_min_cb,
    input  wire                 cu_qp_delta_enabled,
    input  wire [          1:0] diff_cu_qp_delta_depth,
    input  wire                 sao_enabled,
    input  wire                 seg_start,
    input  wire                 seg_dependent,
    input  wire [          1:0] seg_slice_type,
    input  wire                 seg_sao_luma,
    input  wire                 seg_sao_chroma,
    input  wire [          2:0] seg_max_merge,
    input  wire [          3:0] seg_num_ref_l0,
    input  wire [          3:0] seg_num_ref_l1,
    input  wire                 seg_mvd_l1_zero,
    input  wire [          9:0] seg_index,
    input  wire                 step,
    input  wire                 sel,
    input  wire                 s2_byp_first,
    input  wire [         17:0] ctb_rs,
    input  wire                 subset_after,
    input  wire                 last_in_pic,
    input  wire                 reaches_limit,
    input  wire [         63:0] sao_word0,
    input  wire [          2:0] sao_present,
    input  wire [        191:0] sao_words,
    input  wire                 cu_push,
    input  wire [          2:0] cu_push_n,
    input  wire [        194:0] cu_push_data,
    input  wire                 cu_blocks,
    input  wire [          2:0] in_push_n,
    input  wire [        129:0] in_push_data,
    input  wire [          2:0] tt_push_n,
    input  wire [         64:0] tt_push_word,
    input  wire [         63:0] tt_push_late,
    input  wire [        129:0] in_push_late,
    input  wire                 qp_bad,
    input  wire                 pu_c0_exit,
    input  wire                 pu_c1_exit,
    input  wire                 mvd_bad,
    input  wire [     4*64-1:0] pu_word0,
    input  wire [     4*64-1:0] pu_word1,
    input  wire [          3:0] pu_long,
    input  wire [         63:0] pu_end_word0,
    input  wire [         63:0] pu_end_late,
    input  wire [          4:0] cand0_phase,
    input  wire [          4:0] cand1_phase,
    input  wire                 cand0_stall,
    input  wire                 cand1_stall,
    input  wire                 cand0_node,
    input  wire                 cand1_node,
    input  wire [          5:0] cand0_qz,
    input  wire [          5:0] cand1_qz,
    input  wire [          2:0] cand0_qlog2,
    input  wire [          2:0] cand1_qlog2,
    input  wire                 cand0_leaf,
    input  wire                 cand1_leaf,
    input  wire                 cand0_intra,
    input  wire                 cand1_intra,
    input  wire                 cand0_pcm,
    input  wire                 cand1_pcm,
    input  wire                 cand0_tt,
    input  wire                 cand1_tt,
    input  wire                 cand0_pu,
    input  wire                 cand1_pu,
    input  wire                 cand0_skip,
    input  wire                 cand1_skip,
    input  wire [          1:0] cand0_pidx,
    input  wire [          1:0] cand1_pidx,
    input  wire [          3:0] ctx_choice,
    input  wire                 qn_wrap,
    input  wire [          5:0] qn_z,
    input  wire [          2:0] qn_log2,
    input  wire                 node_inside,
    input  wire                 node_fits,
    input  wire [          2:0] stall_need,
    input  wire [          4:0] room,
    output reg  [          4:0] phase_reg,
    output reg                  stall_reg,
    output reg                  rec_pend_reg,
    output reg                  first_seg_reg,
    output reg                  sub_start_reg,
    output reg  [`NEL_OP_W-1:0] ctxop_reg,
    output reg                  sao_luma_reg,
    output reg                  sao_chroma_reg,
    output reg                  seg_dependent_reg,
    output reg  [          1:0] slice_type_reg,
    output reg  [          2:0] max_merge_reg,
    output reg  [          3:0] num_ref_l0_reg,
    output reg  [          3:0] num_ref_l1_reg,
    output reg                  mvd_l1_zero_reg,
    output reg  [          5:0] q_z_reg,
    output reg  [          2:0] q_log2_reg,
    output reg  [          2:0] cu_x8_reg,
    output reg  [          2:0] cu_y8_reg,
    output reg  [          2:0] cu_log2_reg,
    output reg                  cu_tqb_reg,
    output reg                  cu_nxn_reg,
    output reg                  cu_intra_reg,
    output reg  [          2:0] cu_part_reg,
    output reg                  cu_rqt_reg,
    output reg  [          1:0] pu_idx_reg,
    output reg                  pu_skip_reg,
    output wire                 slice_intra,
    output wire                 pu_last,
    output wire                 rec_last_pu,
    output wire                 pu_small,
    output reg                  walk_advance,
    output reg                  lb_read,
    output reg                  lb_latch,
    output reg                  lb_write,
    output reg                  leaf_write,
    output reg                  skip_write,
    output reg                  inter_fill,
    output reg                  sao_ctu_start,
    output reg                  intra_enter,
    output reg                  intra_enter_pcm,
    output reg                  tt_enter,
    output reg                  qg_reset,
    output reg                  pu_enter,
    output reg                  pu_enter_skip,
    output reg  [          1:0] pu_enter_idx,
    output reg  [          2:0] push_n,
    output reg  [     4*65-1:0] push_data,
    output reg  [     4*65-1:0] push_late,
    output reg                  ctu_done,
    output reg  [         17:0] ctu_addr_rs,
    output reg                  seg_end,
    output reg                  seg_err,
    output reg  [          7:0] seg_err_code
);

  // Syntax phases, each naming the operation held in S2
  `include "nel_ctu_phase.vh"

  // Next-state values
  reg [4:0] phase_next;
  reg stall_next;
  reg first_seg_next;
  reg sub_start_next;
  reg [`NEL_OP_W-1:0] ctxop_next;
  reg [9:0] seg_index_reg;
  reg [5:0] q_z_next;
  reg [2:0] q_log2_next;
  reg [2:0] cu_x8_next;
  reg [2:0] cu_y8_next;
  reg [2:0] cu_log2_next;
  reg cu_tqb_next;
  reg cu_nxn_next;
  reg cu_intra_next;
  reg [2:0] cu_part_next;
  reg cu_hor_reg;
  reg cu_hor_next;
  reg cu_rqt_next;
  reg [1:0] pu_idx_next;
  reg pu_skip_next;
  reg [1:0] rec_idx_reg;
  reg [1:0] rec_idx_next;
  reg rec_pend_next;

  // Partition counts and the inter_pred_idc size rule of H.265 9.3.4.2.2
  wire [2:0] pu_count = (cu_part_reg == 3'd0) ? 3'd1 : (cu_part_reg == 3'd3) ? 3'd4 : 3'd2;
  assign slice_intra = slice_type_reg == SLICE_I;
  assign pu_last = {1'b0, pu_idx_reg} + 3'd1 == pu_count;
  assign rec_last_pu = {1'b0, rec_idx_reg} + 3'd1 == pu_count;
  assign pu_small = (cu_log2_reg == 3'd3) && (cu_part_reg == 3'd1 || cu_part_reg == 3'd2);

  wire [2:0] log2_qg = log2_ctb - {1'b0, diff_cu_qp_delta_depth};

  // Quadtree node geometry
  `include "nel_ctu_zorder.vh"

  wire sel_stall = sel ? cand1_stall : cand0_stall;

  // CTU record words
  wire [1:0] sao_nwords = {1'b0, sao_present[0]} + {1'b0, sao_present[1]} + {1'b0, sao_present[2]};
  reg [63:0] word_ctu;
  reg [63:0] word_end;
  reg [4*65-1:0] ctu_rec_words;
  always @(*) begin
    word_ctu        = sao_word0;
    word_ctu[7:0]   = `NEL_REC_CTU;
    word_ctu[19:8]  = {10'd0, sao_nwords};
    word_ctu[37:20] = ctb_rs;
    word_ctu[47:38] = seg_index_reg;
    word_end        = 64'd0;
    word_end[7:0]   = `NEL_REC_CTU_END;
    word_end[37:20] = ctb_rs;
  end

  // CTU record with its SAO words
  always @(*) begin
    ctu_rec_words[0*65+:65] = {sao_nwords == 2'd0, word_ctu};
    ctu_rec_words[1*65+:65] = {
      sao_nwords == 2'd1,
      sao_present[0] ? sao_words[63:0] : sao_present[1] ? sao_words[127:64] : sao_words[191:128]
    };
    ctu_rec_words[2*65+:65] = {
      sao_nwords == 2'd2,
      (sao_present[0] && sao_present[1]) ? sao_words[127:64] : sao_words[191:128]
    };
    ctu_rec_words[3*65+:65] = {1'b1, sao_words[191:128]};
  end

  // Coding unit records of skipped and inter coding units
  reg [63:0] word_skip;
  reg [63:0] word_inter;
  always @(*) begin
    word_skip         = 64'd0;
    word_skip[7:0]    = `NEL_REC_CU;
    word_skip[22:20]  = cu_x8_reg;
    word_skip[25:23]  = cu_y8_reg;
    word_skip[27:26]  = cu_log2_reg[1:0] - 2'd3;
    word_skip[29:28]  = 2'd2;
    word_skip[33]     = cu_tqb_reg;
    word_inter        = 64'd0;
    word_inter[7:0]   = `NEL_REC_CU;
    word_inter[22:20] = cu_x8_reg;
    word_inter[25:23] = cu_y8_reg;
    word_inter[27:26] = cu_log2_reg[1:0] - 2'd3;
    word_inter[29:28] = 2'd1;
    word_inter[32:30] = cu_part_reg;
    word_inter[33]    = cu_tqb_reg;
    word_inter[38]    = phase_reg != PH_RQT;
  end
  wire [63:0] pu_w0 = pu_word0[rec_idx_reg*64+:64];
  wire [63:0] pu_w1 = pu_word1[rec_idx_reg*64+:64];
  wire pu_w1_on = pu_long[rec_idx_reg];

  // State update at the edge where the operation in S2 fires
  always @(*) begin
    phase_next      = phase_reg;
    stall_next      = stall_reg;
    first_seg_next  = first_seg_reg;
    sub_start_next  = sub_start_reg;
    ctxop_next      = ctxop_reg;
    q_z_next        = q_z_reg;
    q_log2_next     = q_log2_reg;
    cu_x8_next      = cu_x8_reg;
    cu_y8_next      = cu_y8_reg;
    cu_log2_next    = cu_log2_reg;
    cu_tqb_next     = cu_tqb_reg;
    cu_nxn_next     = cu_nxn_reg;
    cu_intra_next   = cu_intra_reg;
    cu_part_next    = cu_part_reg;
    cu_hor_next     = cu_hor_reg;
    cu_rqt_next     = cu_rqt_reg;
    pu_idx_next     = pu_idx_reg;
    pu_skip_next    = pu_skip_reg;
    rec_idx_next    = rec_idx_reg;
    rec_pend_next   = 1'b0;
    skip_write      = 1'b0;
    inter_fill      = 1'b0;
    pu_enter        = 1'b0;
    pu_enter_skip   = 1'b0;
    pu_enter_idx    = 2'd0;
    walk_advance    = 1'b0;
    lb_read         = 1'b0;
    lb_latch        = 1'b0;
    lb_write        = 1'b0;
    leaf_write      = 1'b0;
    sao_ctu_start   = 1'b0;
    intra_enter     = 1'b0;
    intra_enter_pcm = 1'b0;
    tt_enter        = 1'b0;
    qg_reset        = 1'b0;
    push_n          = 3'd0;

    // Records of the active sub-FSM
    if (cu_push) begin
      push_n = cu_push_n;
    end else if (phase_reg == PH_INTRA) begin
      push_n = in_push_n;
    end else if (phase_reg == PH_TT) begin
      push_n = tt_push_n;
    end

    // Push the CTU record under the root split_cu_flag, which pushes nothing itself
    if (rec_pend_reg) begin
      push_n = 3'd1 + {1'b0, sao_nwords};
    end

    if (step) begin
      if (stall_reg) begin
        stall_next = ({2'b00, stall_need} > room) || cu_blocks;
      end else begin
        phase_next = sel ? cand1_phase : cand0_phase;
        stall_next = sel_stall;

        // Values decoded by the operation in S2. The bin sets only how many record words are
        // pushed.
        case (phase_reg)
          PH_CTU_START: lb_read = 1'b1;
          PH_CTU_LB: begin
            lb_latch       = 1'b1;
            sao_ctu_start  = 1'b1;
            ctxop_next     = ctx_choice;
            first_seg_next = 1'b0;
            sub_start_next = 1'b0;
          end
          PH_CTUREC: begin
            if (phase_next != PH_CTUREC) begin
              push_n = 3'd1 + {1'b0, sao_nwords};
            end
          end
          PH_QT_NODE: begin
            if (!node_inside) begin
              if (qn_wrap) begin
                phase_next = PH_CTU_END;
              end else begin
                q_z_next    = qn_z;
                q_log2_next = qn_log2;
              end
            end else if (!node_fits) begin
              q_log2_next = q_log2_reg - 3'd1;
            end
            qg_reset = !cu_qp_delta_enabled || (q_log2_next >= log2_qg);
          end
          PH_SAO:       rec_pend_next = phase_next == PH_SPLIT;
          PH_TQB:       cu_tqb_next = sel;
          PH_PART:      cu_nxn_next = !sel;
          PH_TT: begin
            if (qp_bad) begin
              phase_next = PH_HALT;
            end
          end
          PH_SKIP: begin
            skip_write    = 1'b1;
            inter_fill    = sel;
            cu_intra_next = 1'b0;
            if (sel && (max_merge_reg == 3'd1) && (phase_next != PH_SKIPEND)) begin
              push_n = 3'd1;
            end
          end
          PH_SKIPEND:   push_n = 3'd1;
          PH_PRED: begin
            cu_intra_next = sel;
            inter_fill    = !sel;
          end
          PH_PM0:       cu_part_next = 3'd0;
          PH_PM1: begin
            cu_hor_next  = sel;
            cu_part_next = sel ? 3'd1 : 3'd2;
          end
          PH_PM2: begin
            if (cu_log2_reg > log2_min_cb) begin
              cu_part_next = cu_hor_reg ? 3'd1 : 3'd2;
            end else begin
              cu_part_next = sel ? 3'd2 : 3'd3;
            end
          end
          PH_PM3:       cu_part_next = {1'b1, !cu_hor_reg, s2_byp_first};
          PH_PU: begin
            if (mvd_bad) begin
              phase_next = PH_HALT;
            end else if (pu_skip_reg) begin
              if (sel ? pu_c1_exit : pu_c0_exit) begin
                push_n = 3'd1;
              end
            end else if (phase_next == PH_TT) begin
              push_n = 3'd2;
            end
          end
          PH_RQT: begin
            cu_rqt_next = sel;
            push_n      = 3'd2 + {2'd0, pu_w1_on};
          end
          PH_PUREC: begin
            rec_idx_next = rec_idx_reg + 2'd1;
            push_n       = 3'd1 + {2'd0, pu_w1_on};
          end
          PH_EOS: begin
            lb_write = 1'b1;
            if (sel || !(last_in_pic || reaches_limit || subset_after)) begin
              push_n = 3'd1;
            end
            if (!sel && !(last_in_pic || reaches_limit || subset_after)) begin
              walk_advance = 1'b1;
            end
          end
          PH_SUBSET: begin
            if (sel) begin
              push_n         = 3'd1;
              walk_advance   = 1'b1;
              sub_start_next = 1'b1;
            end
          end
          default:      ;
        endcase

        // Effects of the selected candidate
        if (sel ? cand1_node : cand0_node) begin
          q_z_next    = sel ? cand1_qz : cand0_qz;
          q_log2_next = sel ? cand1_qlog2 : cand0_qlog2;
          qg_reset    = !cu_qp_delta_enabled || (q_log2_next >= log2_qg);
        end
        if (sel ? cand1_leaf : cand0_leaf) begin
          leaf_write = 1'b1;
          cu_x8_next = z_x8(q_z_next);
          cu_y8_next = z_y8(q_z_next);
          cu_log2_next = q_log2_next;
          cu_tqb_next = 1'b0;
          cu_nxn_next = 1'b0;
          cu_intra_next = 1'b1;
          cu_part_next = 3'd0;
          cu_hor_next = 1'b0;
          cu_rqt_next = 1'b1;
        end
        intra_enter     = sel ? cand1_intra : cand0_intra;
        intra_enter_pcm = sel ? cand1_pcm : cand0_pcm;
        tt_enter        = sel ? cand1_tt : cand0_tt;
        if (sel ? cand1_pu : cand0_pu) begin
          pu_enter      = 1'b1;
          pu_enter_skip = sel ? cand1_skip : cand0_skip;
          pu_enter_idx  = sel ? cand1_pidx : cand0_pidx;
          pu_idx_next   = pu_enter_idx;
          pu_skip_next  = pu_enter_skip;
        end
        if (phase_next == PH_RQT) begin
          rec_idx_next = 2'd0;
        end else if (phase_next == PH_PUREC && phase_reg != PH_PUREC) begin
          rec_idx_next = 2'd1;
        end
      end
    end
    if (phase_reg == PH_IDLE && seg_start) begin
      phase_next     = PH_SEG;
      first_seg_next = 1'b1;
      sub_start_next = 1'b0;
      stall_next     = 1'b0;
    end
    if (abort) begin
      phase_next    = PH_IDLE;
      stall_next    = 1'b0;
      rec_pend_next = 1'b0;
    end
  end

  // Choose the record words by the phase and the pending pushes alone, because the queue
  // registers them at every edge and the bin only sets how many are taken
  always @(*) begin
    push_data = {4 * 65{1'b0}};
    if (cu_push) begin
      push_data[194:0] = cu_push_data;
    end else if (phase_reg == PH_INTRA) begin
      push_data[129:0] = in_push_data;
    end else if (phase_reg == PH_TT) begin
      push_data[64:0] = tt_push_word;
    end
    if (rec_pend_reg) begin
      push_data = ctu_rec_words;
    end
    if (!cu_push) begin
      case (phase_reg)
        PH_CTUREC: push_data = ctu_rec_words;
        PH_SKIP, PH_SKIPEND: push_data[0*65+:65] = {1'b1, word_skip};
        PH_PU: begin
          if (pu_skip_reg) begin
            push_data[0*65+:65] = {1'b1, word_skip};
          end else begin
            push_data[0*65+:65] = {1'b1, word_inter};
            push_data[1*65+:65] = {1'b1, pu_end_word0};
          end
        end
        PH_RQT: begin
          push_data[0*65+:65] = {1'b1, word_inter};
          push_data[1*65+:65] = {!pu_w1_on, pu_w0};
          push_data[2*65+:65] = {1'b1, pu_w1};
        end
        PH_PUREC: begin
          push_data[0*65+:65] = {!pu_w1_on, pu_w0};
          push_data[1*65+:65] = {1'b1, pu_w1};
        end
        PH_EOS, PH_SUBSET: push_data[0*65+:65] = {1'b1, word_end};
        default: ;
      endcase
    end
  end

  // Add the fields that the bin decodes to the words pushed at the previous edge: merge_idx of
  // the skip CU word, the last PU word, rqt_root_cbf, cbf_luma and CuQpDeltaVal, and the PCM
  // sample. The bin reaches them only through these narrow registers, not the staged words.
  reg [4:0] late_phase_reg;
  reg       late_cu_push_reg;
  reg       late_skip_reg;
  reg       late_sel_reg;
  always @(posedge clk) begin
    late_phase_reg   <= phase_reg;
    late_cu_push_reg <= cu_push;
    late_skip_reg    <= pu_skip_reg;
    late_sel_reg     <= sel;
  end
  always @(*) begin
    push_late = {4 * 65{1'b0}};
    if (!late_cu_push_reg) begin
      case (late_phase_reg)
        PH_INTRA: push_late[129:0] = in_push_late;
        PH_TT:    push_late[63:0] = tt_push_late;
        PH_PU: begin
          if (late_skip_reg) begin
            push_late[37:35] = pu_end_late[25:23];
          end else begin
            push_late[1*65+:64] = pu_end_late;
          end
        end
        PH_RQT:   push_late[38] = late_sel_reg;
        default:  ;
      endcase
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      phase_reg     <= PH_IDLE;
      stall_reg     <= 1'b0;
      first_seg_reg <= 1'b0;
      sub_start_reg <= 1'b0;
      ctxop_reg     <= `NEL_OP_NONE;
      q_z_reg       <= 6'd0;
      q_log2_reg    <= 3'd6;
      cu_x8_reg     <= 3'd0;
      cu_y8_reg     <= 3'd0;
      cu_log2_reg   <= 3'd3;
      cu_tqb_reg    <= 1'b0;
      cu_nxn_reg    <= 1'b0;
      cu_intra_reg  <= 1'b1;
      cu_part_reg   <= 3'd0;
      cu_hor_reg    <= 1'b0;
      cu_rqt_reg    <= 1'b1;
      pu_idx_reg    <= 2'd0;
      pu_skip_reg   <= 1'b0;
      rec_idx_reg   <= 2'd0;
      rec_pend_reg  <= 1'b0;
    end else begin
      phase_reg     <= phase_next;
      stall_reg     <= stall_next;
      first_seg_reg <= first_seg_next;
      sub_start_reg <= sub_start_next;
      ctxop_reg     <= ctxop_next;
      q_z_reg       <= q_z_next;
      q_log2_reg    <= q_log2_next;
      cu_x8_reg     <= cu_x8_next;
      cu_y8_reg     <= cu_y8_next;
      cu_log2_reg   <= cu_log2_next;
      cu_tqb_reg    <= cu_tqb_next;
      cu_nxn_reg    <= cu_nxn_next;
      cu_intra_reg  <= cu_intra_next;
      cu_part_reg   <= cu_part_next;
      cu_hor_reg    <= cu_hor_next;
      cu_rqt_reg    <= cu_rqt_next;
      pu_idx_reg    <= pu_idx_next;
      pu_skip_reg   <= pu_skip_next;
      rec_idx_reg   <= rec_idx_next;
      rec_pend_reg  <= rec_pend_next;
    end
  end

  // Segment fields
  always @(posedge clk) begin
    if (!rst_n) begin
      sao_luma_reg      <= 1'b0;
      sao_chroma_reg    <= 1'b0;
      seg_index_reg     <= 10'd0;
      seg_dependent_reg <= 1'b0;
      slice_type_reg    <= SLICE_I;
      max_merge_reg     <= 3'd1;
      num_ref_l0_reg    <= 4'd0;
      num_ref_l1_reg    <= 4'd0;
      mvd_l1_zero_reg   <= 1'b0;
    end else if (phase_reg == PH_IDLE && seg_start) begin
      sao_luma_reg      <= seg_sao_luma && sao_enabled;
      sao_chroma_reg    <= seg_sao_chroma && sao_enabled;
      seg_index_reg     <= seg_index;
      seg_dependent_reg <= seg_dependent;
      slice_type_reg    <= seg_slice_type;
      max_merge_reg     <= seg_max_merge;
      num_ref_l0_reg    <= seg_num_ref_l0;
      num_ref_l1_reg    <= seg_num_ref_l1;
      mvd_l1_zero_reg   <= seg_mvd_l1_zero;
    end
  end

  // Status pulses
  wire eos_fire = step && !stall_reg && (phase_reg == PH_EOS);
  wire eos_bad = !sel && (last_in_pic || reaches_limit);
  wire subset_fire = step && !stall_reg && (phase_reg == PH_SUBSET);
  wire end_pushed = (eos_fire && (sel || !(last_in_pic || reaches_limit || subset_after))) ||
                    (subset_fire && sel);
  always @(posedge clk) begin
    if (!rst_n) begin
      ctu_done     <= 1'b0;
      ctu_addr_rs  <= 18'd0;
      seg_end      <= 1'b0;
      seg_err      <= 1'b0;
      seg_err_code <= `NEL_ERR_NONE;
    end else begin
      ctu_done <= end_pushed && !abort;
      seg_end  <= step && !stall_reg && (phase_reg == PH_DEPSAVE) && !abort;
      seg_err  <= 1'b0;
      if (end_pushed) begin
        ctu_addr_rs <= ctb_rs;
      end
      if (!abort) begin
        if (eos_fire && eos_bad) begin
          seg_err      <= 1'b1;
          seg_err_code <= `NEL_ERR_END_MISSING;
        end else if (subset_fire && !sel) begin
          seg_err      <= 1'b1;
          seg_err_code <= `NEL_ERR_SUBSET_BIT;
        end else if (qp_bad) begin
          seg_err      <= 1'b1;
          seg_err_code <= `NEL_ERR_QP_DELTA;
        end else if (mvd_bad) begin
          seg_err      <= 1'b1;
          seg_err_code <= `NEL_ERR_MVD_RANGE;
        end
      end
    end
  end

endmodule
