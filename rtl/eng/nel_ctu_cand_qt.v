// Coding quadtree candidates
`include "nel_defs.vh"

module nel_ctu_cand_qt (
    input  wire [              13:0] pic_width,
    input  wire [              12:0] pic_height,
    input  wire [               2:0] log2_ctb,
    input  wire [               2:0] log2_min_cb,
    input  wire                      amp_enabled,
    input  wire                      pcm_enabled,
    input  wire [               2:0] log2_min_pcm,
    input  wire [               2:0] log2_max_pcm,
    input  wire                      tq_bypass_enabled,
    input  wire [               4:0] phase_reg,
    input  wire [               5:0] q_z_reg,
    input  wire [               2:0] q_log2_reg,
    input  wire [               2:0] cu_log2_reg,
    input  wire [               2:0] cu_x8_reg,
    input  wire [               2:0] cu_y8_reg,
    input  wire [               2:0] cu_part_reg,
    input  wire                      cu_rqt_reg,
    input  wire [               1:0] pu_idx_reg,
    input  wire                      pu_last,
    input  wire                      pu_skip_reg,
    input  wire                      rec_last_pu,
    input  wire [               2:0] max_merge_reg,
    input  wire                      slice_intra,
    input  wire                      wpp_save,
    input  wire [               3:0] rec_count,
    input  wire [`NEL_CTB_COL_W-1:0] ctb_x,
    input  wire [               8:0] ctb_y,
    input  wire                      left_avail,
    input  wire                      up_avail,
    input  wire [               3:0] rem_w8,
    input  wire [               3:0] rem_h8,
    input  wire [              15:0] left_depth,
    input  wire [              15:0] above_depth,
    input  wire [               7:0] left_skip,
    input  wire [               7:0] above_skip,
    input  wire [     `NEL_OP_W-1:0] in_c0_op,
    input  wire [    `NEL_CTX_W-1:0] in_c0_ctx,
    input  wire [               2:0] in_c0_n,
    input  wire [               2:0] in_c0_need,
    input  wire [               1:0] in_c0_exit,
    input  wire [     `NEL_OP_W-1:0] in_c1_op,
    input  wire [    `NEL_CTX_W-1:0] in_c1_ctx,
    input  wire [               2:0] in_c1_n,
    input  wire [               2:0] in_c1_need,
    input  wire [               1:0] in_c1_exit,
    input  wire [     `NEL_OP_W-1:0] tt_first_op,
    input  wire [    `NEL_CTX_W-1:0] tt_first_ctx,
    input  wire [               2:0] tt_first_n,
    input  wire [               2:0] tt_first_need,
    input  wire [     `NEL_OP_W-1:0] tt_c0_op,
    input  wire [    `NEL_CTX_W-1:0] tt_c0_ctx,
    input  wire [               2:0] tt_c0_n,
    input  wire [               2:0] tt_c0_need,
    input  wire                      tt_c0_exit,
    input  wire [     `NEL_OP_W-1:0] tt_c1_op,
    input  wire [    `NEL_CTX_W-1:0] tt_c1_ctx,
    input  wire [               2:0] tt_c1_n,
    input  wire [               2:0] tt_c1_need,
    input  wire                      tt_c1_exit,
    input  wire [     `NEL_OP_W-1:0] pu_c0_op,
    input  wire [    `NEL_CTX_W-1:0] pu_c0_ctx,
    input  wire [               2:0] pu_c0_n,
    input  wire                      pu_c0_exit,
    input  wire                      pu_c0_merge,
    input  wire [     `NEL_OP_W-1:0] pu_c1_op,
    input  wire [    `NEL_CTX_W-1:0] pu_c1_ctx,
    input  wire [               2:0] pu_c1_n,
    input  wire                      pu_c1_exit,
    input  wire                      pu_c1_merge,
    output wire [               4:0] c0_phase,
    output wire [     `NEL_OP_W-1:0] c0_op,
    output wire [    `NEL_CTX_W-1:0] c0_ctx,
    output wire [               2:0] c0_n,
    output wire [               2:0] c0_need,
    output wire                      c0_node,
    output wire [               5:0] c0_qz,
    output wire [               2:0] c0_qlog2,
    output wire                      c0_leaf,
    output wire                      c0_intra,
    output wire                      c0_pcm,
    output wire                      c0_tt,
    output wire                      c0_pu,
    output wire                      c0_skip,
    output wire [               1:0] c0_pidx,
    output wire [               4:0] c1_phase,
    output wire [     `NEL_OP_W-1:0] c1_op,
    output wire [    `NEL_CTX_W-1:0] c1_ctx,
    output wire [               2:0] c1_n,
    output wire [               2:0] c1_need,
    output wire                      c1_node,
    output wire [               5:0] c1_qz,
    output wire [               2:0] c1_qlog2,
    output wire                      c1_leaf,
    output wire                      c1_intra,
    output wire                      c1_pcm,
    output wire                      c1_tt,
    output wire                      c1_pu,
    output wire                      c1_skip,
    output wire [               1:0] c1_pidx,
    output reg                       qn_wrap,
    output reg  [               5:0] qn_z,
    output reg  [               2:0] qn_log2,
    output wire                      node_inside,
    output wire                      node_fits,
    output wire [    `NEL_CTX_W-1:0] root_split_ctx
);

  `include "nel_ctu_phase.vh"

  localparam CAND_PHASE_W = 5;

  // Picture fields passed to the candidate tasks, by bit position
  localparam PIC_MAX_PCM = 0;
  localparam PIC_MIN_PCM = 3;
  localparam PIC_PCM_ON = 6;
  localparam PIC_TQB = 7;
  localparam PIC_MIN_CB = 8;
  localparam PIC_CTB = 11;
  localparam PIC_W = 14;
  wire [PIC_W-1:0] pic = {
    log2_ctb, log2_min_cb, tq_bypass_enabled, pcm_enabled, log2_min_pcm, log2_max_pcm
  };

  // Quadtree node geometry
  `include "nel_ctu_zorder.vh"

  // Copies of the values that the candidate tasks read, so the block is sensitive to them
  reg [15:0] k_left_depth;
  reg [15:0] k_above_depth;
  reg        k_left_avail;
  reg        k_up_avail;
  reg [ 3:0] k_rem_w8;
  reg [ 3:0] k_rem_h8;
  reg        k_part_one;
  reg        k_qn_wrap;
  reg        k_wpp_save;
  reg [ 5:0] k_qn_z;
  reg [ 2:0] k_qn_log2;
  reg [ 7:0] k_left_skip;
  reg [ 7:0] k_above_skip;
  reg        k_slice_intra;
  reg [ 2:0] k_max_merge;
  reg [ 1:0] k_pu_idx;
  reg        k_pu_last;
  reg        k_part0;
  reg        k_rqt;
  reg [ 3:0] k_tt_op;
  reg [ 7:0] k_tt_ctx;
  reg [ 2:0] k_tt_n;
  reg [ 2:0] k_tt_need;

  // Whether a node lies wholly inside the picture, from the CTU's columns and rows inside it
  function node_fits8;
    input [5:0] z;
    input [2:0] log2;
    input [3:0] cols;
    input [3:0] rows;
    reg [3:0] size8;
    begin
      size8 = 4'd1 << (log2 - 3'd3);
      node_fits8 = ({1'b0, z_x8(z)} + size8 <= cols) && ({1'b0, z_y8(z)} + size8 <= rows);
    end
  endfunction

  // A skipped coding unit whose last bin is its cu_skip_flag may be followed at once by the
  // next cu_skip_flag, which reads the flag in flight; give that case one cycle
  wire skip_next_hazard = !qn_wrap && (qn_log2 == log2_min_cb) && !tq_bypass_enabled && node_fits8(
      qn_z, qn_log2, rem_w8, rem_h8
  );

  // Split context from left and above depths
  function [7:0] split_ctx;
    input [2:0] x8;
    input [2:0] y8;
    input [2:0] depth;
    input [15:0] depths_l;
    input [15:0] depths_a;
    input avail_l;
    input avail_a;
    reg [1:0] dl;
    reg [1:0] da;
    reg       cond_l;
    reg       cond_a;
    begin
      dl        = depths_l[y8*2+:2];
      da        = depths_a[x8*2+:2];
      cond_l    = ((x8 != 3'd0) || avail_l) && ({1'b0, dl} > depth);
      cond_a    = ((y8 != 3'd0) || avail_a) && ({1'b0, da} > depth);
      split_ctx = `NEL_CTX_SPLIT_CU + {7'd0, cond_l} + {7'd0, cond_a};
    end
  endfunction

  // split_cu_flag context of the root node
  assign root_split_ctx = split_ctx(
      3'd0, 3'd0, 3'd0, left_depth, above_depth, left_avail, up_avail
  );

  // cu_skip_flag context from left and above skip flags
  function [7:0] skip_ctx;
    input [2:0] x8;
    input [2:0] y8;
    input [7:0] skips_l;
    input [7:0] skips_a;
    input avail_l;
    input avail_a;
    reg cond_l;
    reg cond_a;
    begin
      cond_l   = ((x8 != 3'd0) || avail_l) && skips_l[y8];
      cond_a   = ((y8 != 3'd0) || avail_a) && skips_a[x8];
      skip_ctx = `NEL_CTX_SKIP + {7'd0, cond_l} + {7'd0, cond_a};
    end
  endfunction

  // Next quadtree node after a leaf
  reg [6:0] qn_sum;
  always @(*) begin
    qn_sum = {1'b0, q_z_reg} + (7'd1 << {q_log2_reg - 3'd3, 1'b0});
    qn_z = qn_sum[5:0];
    qn_wrap = qn_sum == (7'd1 << {log2_ctb - 3'd3, 1'b0});
    if (qn_sum[1:0] != 2'd0) begin
      qn_log2 = 3'd3;
    end else if (qn_sum[3:2] != 2'd0) begin
      qn_log2 = 3'd4;
    end else if (qn_sum[5:4] != 2'd0) begin
      qn_log2 = 3'd5;
    end else begin
      qn_log2 = 3'd6;
    end
  end

  // Picture-edge evaluation of the registered quadtree node
  wire [13:0] node_x0 = ({4'd0, ctb_x} << log2_ctb) + {8'd0, z_x8(q_z_reg), 3'd0};
  wire [13:0] node_y0 = ({5'd0, ctb_y} << log2_ctb) + {8'd0, z_y8(q_z_reg), 3'd0};
  wire [14:0] node_size = 15'd1 << q_log2_reg;
  assign node_inside = (node_x0 < pic_width) && ({1'b0, node_y0} < {2'b00, pic_height});
  assign node_fits = ({1'b0, node_x0} + node_size <= {1'b0, pic_width}) &&
                   ({1'b0, node_y0} + node_size <= {2'b00, pic_height});

  // Candidate descriptors for both bin values
  `include "nel_ctu_cand_desc.vh"

  `include "nel_ctu_cand_set.vh"

  // Coding unit after cu_transquant_bypass_flag and part_mode
  task t_after_part;
    input integer b;
    input [PIC_W-1:0] fields;
    input [2:0] log2;
    input nxn;
    begin
      d_intra[b] = 1'b1;
      if (!nxn && fields[PIC_PCM_ON] && (log2 >= fields[PIC_MIN_PCM+:3]) &&
          (log2 <= fields[PIC_MAX_PCM+:3])) begin
        d_pcm[b] = 1'b1;
        t_set(b, PH_INTRA, `NEL_OP_TRM, `NEL_TRM_PCM, 3'd0, 3'd1);
      end else begin
        t_set(b, PH_INTRA, `NEL_OP_REG, `NEL_CTX_PREV_INTRA, 3'd0, 3'd0);
      end
    end
  endtask

  task t_after_pred;
    input integer b;
    input [PIC_W-1:0] fields;
    input [2:0] log2;
    begin
      if (log2 == fields[PIC_MIN_CB+:3]) begin
        t_set(b, PH_PART, `NEL_OP_REG, `NEL_CTX_PART_MODE, 3'd0, 3'd0);
      end else begin
        t_after_part(b, fields, log2, 1'b0);
      end
    end
  endtask

  // Coding unit after cu_transquant_bypass_flag, with cu_skip_flag in P and B slices
  task t_after_tqb;
    input integer b;
    input [PIC_W-1:0] fields;
    input [2:0] log2;
    input [2:0] x8;
    input [2:0] y8;
    begin
      if (!k_slice_intra) begin
        t_set(b, PH_SKIP, `NEL_OP_REG, skip_ctx(
              x8, y8, k_left_skip, k_above_skip, k_left_avail, k_up_avail), 3'd0, 3'd0);
      end else begin
        t_after_pred(b, fields, log2);
      end
    end
  endtask

  task t_cu_first;
    input integer b;
    input [PIC_W-1:0] fields;
    input [2:0] log2;
    input [5:0] z;
    begin
      d_leaf[b] = 1'b1;
      if (fields[PIC_TQB]) begin
        t_set(b, PH_TQB, `NEL_OP_REG, `NEL_CTX_TQ_BYPASS, 3'd0, 3'd0);
      end else begin
        t_after_tqb(b, fields, log2, z_x8(z), z_y8(z));
      end
    end
  endtask

  // Entry into a prediction unit, or into merge_idx of a skipped coding unit
  task t_pu;
    input integer b;
    input skip;
    input [1:0] idx;
    input [2:0] need;
    begin
      d_pu[b]   = 1'b1;
      d_skip[b] = skip;
      d_pidx[b] = idx;
      if (skip) begin
        t_set(b, PH_PU, `NEL_OP_REG, `NEL_CTX_MERGE_IDX, 3'd0, need);
      end else begin
        t_set(b, PH_PU, `NEL_OP_REG, `NEL_CTX_MERGE_FLAG, 3'd0, need);
      end
    end
  endtask

  // Transform tree entry
  task t_tt_first;
    input integer b;
    input [3:0] op;
    input [7:0] ctx;
    input [2:0] n;
    input [2:0] need;
    begin
      d_tt[b] = 1'b1;
      t_set(b, PH_TT, op, ctx, n, need);
    end
  endtask

  // After a prediction unit: the next one, rqt_root_cbf, or the records
  task t_pu_done;
    input integer b;
    input merge0;
    begin
      if (!k_pu_last) begin
        t_pu(b, 1'b0, k_pu_idx + 2'd1, 3'd0);
      end else if (k_part0 && merge0) begin
        t_tt_first(b, k_tt_op, k_tt_ctx, k_tt_n, k_tt_need);
      end else begin
        t_set(b, PH_RQT, `NEL_OP_REG, `NEL_CTX_RQT_ROOT_CBF, 3'd0, 3'd3);
      end
    end
  endtask

  // Entry into a coding quadtree node
  task t_node;
    input integer b;
    input [PIC_W-1:0] fields;
    input [5:0] z;
    input [2:0] log2;
    begin
      d_node[b]  = 1'b1;
      d_qz[b]    = z;
      d_qlog2[b] = log2;
      if (!node_fits8(z, log2, k_rem_w8, k_rem_h8)) begin
        t_set(b, PH_QT_NODE, `NEL_OP_NONE, 8'd0, `NEL_STALL_PREFETCH, 3'd0);
      end else if (log2 > fields[PIC_MIN_CB+:3]) begin
        t_set(b, PH_SPLIT, `NEL_OP_REG, split_ctx(
              z_x8(
                  z
              ),
              z_y8(
                  z
              ),
              fields[PIC_CTB+:3] - log2,
              k_left_depth,
              k_above_depth,
              k_left_avail,
              k_up_avail
              ), 3'd0, 3'd0);
      end else begin
        t_cu_first(b, fields, log2, z);
      end
    end
  endtask

  task t_qt_next;
    input integer b;
    input [PIC_W-1:0] fields;
    begin
      if (k_qn_wrap && k_wpp_save) begin
        t_set(b, PH_WPPSAVE, `NEL_OP_WPP_SAVE, 8'd0, 3'd0, 3'd0);
      end else if (k_qn_wrap) begin
        t_set(b, PH_EOS, `NEL_OP_TRM, `NEL_TRM_EOS, 3'd0, 3'd1);
      end else begin
        t_node(b, fields, k_qn_z, k_qn_log2);
      end
    end
  endtask

  // Candidates of the quadtree, coding unit and prediction unit phases
  integer b;
  always @(*) begin
    k_left_depth  = left_depth;
    k_above_depth = above_depth;
    k_left_avail  = left_avail;
    k_up_avail    = up_avail;
    k_rem_w8      = rem_w8;
    k_rem_h8      = rem_h8;
    k_part_one    = cu_part_reg == 3'd0;
    k_qn_wrap     = qn_wrap;
    k_wpp_save    = wpp_save;
    k_qn_z        = qn_z;
    k_qn_log2     = qn_log2;
    k_left_skip   = left_skip;
    k_above_skip  = above_skip;
    k_slice_intra = slice_intra;
    k_max_merge   = max_merge_reg;
    k_pu_idx      = pu_idx_reg;
    k_pu_last     = pu_last;
    k_part0       = cu_part_reg == 3'd0;
    k_rqt         = cu_rqt_reg;
    k_tt_op       = tt_first_op;
    k_tt_ctx      = tt_first_ctx;
    k_tt_n        = tt_first_n;
    k_tt_need     = tt_first_need;
    for (b = 0; b < 2; b = b + 1) begin
      t_clear(b, phase_reg, q_z_reg, q_log2_reg);
    end
    case (phase_reg)
      PH_CTUREC: begin
        if (rec_count <= 4'd4) begin
          t_node(0, pic, 6'd0, log2_ctb);
        end else begin
          t_wait(0, phase_reg, `NEL_STALL_RECORD);
        end
      end
      PH_QT_NODE: begin
        if (!node_inside) begin
          t_wait(0, phase_reg, `NEL_STALL_PREFETCH);
        end else if (node_fits && q_log2_reg > log2_min_cb) begin
          t_set(0, PH_SPLIT, `NEL_OP_REG, split_ctx(
                z_x8(
                    q_z_reg
                ),
                z_y8(
                    q_z_reg
                ),
                log2_ctb - q_log2_reg,
                left_depth,
                above_depth,
                left_avail,
                up_avail
                ), 3'd0, 3'd0);
        end else if (!node_fits) begin
          t_wait(0, phase_reg, `NEL_STALL_PREFETCH);
        end else begin
          t_cu_first(0, pic, q_log2_reg, q_z_reg);
        end
      end
      PH_SPLIT: begin
        t_cu_first(0, pic, q_log2_reg, q_z_reg);
        t_node(1, pic, q_z_reg, q_log2_reg - 3'd1);
      end
      PH_TQB: begin
        t_after_tqb(0, pic, cu_log2_reg, cu_x8_reg, cu_y8_reg);
        t_after_tqb(1, pic, cu_log2_reg, cu_x8_reg, cu_y8_reg);
      end
      PH_SKIP: begin
        t_set(0, PH_PRED, `NEL_OP_REG, `NEL_CTX_PRED_MODE, 3'd0, 3'd0);
        if (k_max_merge > 3'd1) begin
          t_pu(1, 1'b1, 2'd0, 3'd1);
        end else if (skip_next_hazard) begin
          t_set(1, PH_SKIPEND, `NEL_OP_NONE, 8'd0, `NEL_STALL_PREFETCH, 3'd1);
        end else begin
          t_qt_next(1, pic);
        end
      end
      PH_SKIPEND: t_qt_next(0, pic);
      PH_PRED: begin
        t_set(0, PH_PM0, `NEL_OP_REG, `NEL_CTX_PART_MODE, 3'd0, 3'd0);
        t_after_pred(1, pic, cu_log2_reg);
      end
      PH_PM0: begin
        t_set(0, PH_PM1, `NEL_OP_REG, `NEL_CTX_PART_MODE + 8'd1, 3'd0, 3'd0);
        t_pu(1, 1'b0, 2'd0, 3'd2);
      end
      PH_PM1: begin
        for (b = 0; b < 2; b = b + 1) begin
          if (cu_log2_reg > log2_min_cb) begin
            if (amp_enabled) begin
              t_set(b, PH_PM2, `NEL_OP_REG, `NEL_CTX_PART_MODE + 8'd3, 3'd0, 3'd0);
            end else begin
              t_pu(b, 1'b0, 2'd0, 3'd0);
            end
          end else if (b == 1 || cu_log2_reg == 3'd3) begin
            t_pu(b, 1'b0, 2'd0, 3'd0);
          end else begin
            t_set(b, PH_PM2, `NEL_OP_REG, `NEL_CTX_PART_MODE + 8'd2, 3'd0, 3'd0);
          end
        end
      end
      PH_PM2: begin
        if (cu_log2_reg > log2_min_cb) begin
          t_set(0, PH_PM3, `NEL_OP_BYP, 8'd0, 3'd1, 3'd0);
        end else begin
          t_pu(0, 1'b0, 2'd0, 3'd0);
        end
        t_pu(1, 1'b0, 2'd0, 3'd0);
      end
      PH_PM3: t_pu(1, 1'b0, 2'd0, 3'd0);
      PH_PU: begin
        if (pu_c0_exit) begin
          if (pu_skip_reg) begin
            t_qt_next(0, pic);
          end else begin
            t_pu_done(0, pu_c0_merge);
          end
        end else begin
          t_set(0, PH_PU, pu_c0_op, pu_c0_ctx, pu_c0_n, 3'd0);
        end
        if (pu_c1_exit) begin
          if (pu_skip_reg) begin
            t_qt_next(1, pic);
          end else begin
            t_pu_done(1, pu_c1_merge);
          end
        end else begin
          t_set(1, PH_PU, pu_c1_op, pu_c1_ctx, pu_c1_n, 3'd0);
        end
      end
      PH_RQT: begin
        if (!k_part_one) begin
          t_set(0, PH_PUREC, `NEL_OP_NONE, 8'd0, `NEL_STALL_RECORD, 3'd2);
          t_set(1, PH_PUREC, `NEL_OP_NONE, 8'd0, `NEL_STALL_RECORD, 3'd2);
        end else begin
          t_qt_next(0, pic);
          t_tt_first(1, k_tt_op, k_tt_ctx, k_tt_n, k_tt_need);
        end
      end
      PH_PUREC: begin
        if (!rec_last_pu) begin
          t_set(0, PH_PUREC, `NEL_OP_NONE, 8'd0, `NEL_STALL_RECORD, 3'd2);
        end else if (k_rqt) begin
          t_tt_first(0, k_tt_op, k_tt_ctx, k_tt_n, k_tt_need);
        end else begin
          t_qt_next(0, pic);
        end
      end
      PH_PART: begin
        t_after_part(0, pic, cu_log2_reg, 1'b1);
        t_after_part(1, pic, cu_log2_reg, 1'b0);
      end
      PH_INTRA: begin
        if (in_c0_exit == EXIT_QT) begin
          t_qt_next(0, pic);
        end else if (in_c0_exit == EXIT_TT) begin
          t_tt_first(0, tt_first_op, tt_first_ctx, tt_first_n, tt_first_need);
        end else begin
          t_set(0, PH_INTRA, in_c0_op, in_c0_ctx, in_c0_n, in_c0_need);
        end
        if (in_c1_exit == EXIT_QT) begin
          t_qt_next(1, pic);
        end else if (in_c1_exit == EXIT_TT) begin
          t_tt_first(1, tt_first_op, tt_first_ctx, tt_first_n, tt_first_need);
        end else begin
          t_set(1, PH_INTRA, in_c1_op, in_c1_ctx, in_c1_n, in_c1_need);
        end
      end
      PH_TT: begin
        if (tt_c0_exit) begin
          t_qt_next(0, pic);
        end else begin
          t_set(0, PH_TT, tt_c0_op, tt_c0_ctx, tt_c0_n, tt_c0_need);
        end
        if (tt_c1_exit) begin
          t_qt_next(1, pic);
        end else begin
          t_set(1, PH_TT, tt_c1_op, tt_c1_ctx, tt_c1_n, tt_c1_need);
        end
      end
      default: ;
    endcase
  end

  // Descriptors of both bin values
  assign c0_phase = d_phase[0];
  assign c0_op = d_op[0];
  assign c0_ctx = d_ctx[0];
  assign c0_n = d_n[0];
  assign c0_need = d_need[0];
  assign c0_node = d_node[0];
  assign c0_qz = d_qz[0];
  assign c0_qlog2 = d_qlog2[0];
  assign c0_leaf = d_leaf[0];
  assign c0_intra = d_intra[0];
  assign c0_pcm = d_pcm[0];
  assign c0_tt = d_tt[0];
  assign c0_pu = d_pu[0];
  assign c0_skip = d_skip[0];
  assign c0_pidx = d_pidx[0];
  assign c1_phase = d_phase[1];
  assign c1_op = d_op[1];
  assign c1_ctx = d_ctx[1];
  assign c1_n = d_n[1];
  assign c1_need = d_need[1];
  assign c1_node = d_node[1];
  assign c1_qz = d_qz[1];
  assign c1_qlog2 = d_qlog2[1];
  assign c1_leaf = d_leaf[1];
  assign c1_intra = d_intra[1];
  assign c1_pcm = d_pcm[1];
  assign c1_tt = d_tt[1];
  assign c1_pu = d_pu[1];
  assign c1_skip = d_skip[1];
  assign c1_pidx = d_pidx[1];

endmodule
