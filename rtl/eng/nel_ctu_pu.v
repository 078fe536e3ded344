// Inter prediction unit syntax
`include "nel_defs.vh"

module nel_ctu_pu (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  abort,
    input  wire                  slice_b,
    input  wire [           2:0] max_merge,
    input  wire [           3:0] num_ref_l0_m1,
    input  wire [           3:0] num_ref_l1_m1,
    input  wire                  mvd_l1_zero,
    input  wire [           1:0] cu_depth,
    input  wire                  pu_small,
    input  wire                  active,
    input  wire                  enter,
    input  wire                  enter_skip,
    input  wire [           1:0] enter_idx,
    input  wire                  step,
    input  wire                  stall,
    input  wire                  sel,
    input  wire [           3:0] s2_byp_bits,
    input  wire [           2:0] s2_byp_n,
    output reg  [ `NEL_OP_W-1:0] c0_op,
    output reg  [`NEL_CTX_W-1:0] c0_ctx,
    output reg  [           2:0] c0_n,
    output reg                   c0_exit,
    output reg                   c0_merge,
    output reg  [ `NEL_OP_W-1:0] c1_op,
    output reg  [`NEL_CTX_W-1:0] c1_ctx,
    output reg  [           2:0] c1_n,
    output reg                   c1_exit,
    output reg                   c1_merge,
    output wire [           2:0] byp_used,
    output wire                  byp_done,
    output wire                  mvd_bad,
    output wire [      4*64-1:0] rec_word0,
    output wire [      4*64-1:0] rec_word1,
    output wire [           3:0] rec_long,
    output wire [          63:0] end_word0,
    output wire [          63:0] end_word_late
);

  // Phases, each naming the operation held in S2
  localparam PP_MERGE = 4'd0;
  localparam PP_MIDX0 = 4'd1;
  localparam PP_MIDX = 4'd2;
  localparam PP_IPI0 = 4'd3;
  localparam PP_IPI1 = 4'd4;
  localparam PP_REF0 = 4'd5;
  localparam PP_REF1 = 4'd6;
  localparam PP_REFB = 4'd7;
  localparam PP_GT0X = 4'd8;
  localparam PP_GT0Y = 4'd9;
  localparam PP_GT1X = 4'd10;
  localparam PP_GT1Y = 4'd11;
  localparam PP_EGP = 4'd12;
  localparam PP_EGS = 4'd13;
  localparam PP_SIGN = 4'd14;
  localparam PP_MVP = 4'd15;

  localparam [1:0] PRED_L0 = 2'd0;
  localparam [1:0] PRED_L1 = 2'd1;
  localparam [1:0] PRED_BI = 2'd2;
  localparam [3:0] EG_PREFIX_MAX = 4'd15;

  // Fields of the last PU word that the bin decodes: merge_flag, merge_idx and mvp_lX_flag
  localparam [63:0] LATE_FIELDS = 64'h0000_0030_03C0_0100;

  reg  [ 3:0] phase_reg;
  reg  [ 3:0] phase_next;
  reg  [ 1:0] idx_reg;
  reg  [ 1:0] idx_next;
  reg         skip_reg;
  reg         skip_next;
  reg         merge_reg;
  reg         merge_next;
  reg  [ 2:0] midx_reg;
  reg  [ 2:0] midx_next;
  reg  [ 1:0] ipi_reg;
  reg  [ 1:0] ipi_next;
  reg         list_reg;
  reg         list_next;
  reg  [ 3:0] ref0_reg;
  reg  [ 3:0] ref0_next;
  reg  [ 3:0] ref1_reg;
  reg  [ 3:0] ref1_next;
  reg  [ 1:0] gt0_reg;
  reg  [ 1:0] gt0_next;
  reg  [ 1:0] gt1_reg;
  reg  [ 1:0] gt1_next;
  reg         comp_reg;
  reg         comp_next;
  reg  [ 3:0] ones_reg;
  reg  [ 3:0] ones_next;
  reg  [15:0] abs_lead_reg;
  reg  [15:0] abs_lead_next;
  reg  [15:0] abs_suffix_reg;
  reg  [15:0] abs_suffix_next;
  reg  [63:0] mvd_reg;
  reg  [ 1:0] mvp_reg;
  reg  [ 1:0] mvp_next;
  reg         byp_unary_reg;
  reg         byp_unary_next;
  reg  [ 5:0] byp_rem_reg;
  reg  [ 5:0] byp_rem_next;
  reg  [15:0] byp_val_reg;
  reg  [15:0] byp_val_next;
  reg  [63:0] word0_reg       [0:3];
  reg  [63:0] word1_reg       [0:3];
  reg  [ 3:0] long_reg;

  // Writes of the previous edge, which reach storage one cycle late
  reg         late_mvd_reg;
  reg         late_clear_reg;
  reg  [ 1:0] late_slot_reg;
  reg         late_sign_reg;
  reg  [15:0] late_abs_reg;
  reg         late_word_reg;
  reg  [ 1:0] late_idx_reg;
  reg  [63:0] late_word0_reg;
  reg  [63:0] mvd_next;

  // Bypass groups: merge_idx and ref_idx tails, abs_mvd_minus2 prefix and suffix, mvd_sign_flag
  wire [ 2:0] byp_ones;
  wire [ 3:0] byp_take;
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
  wire [15:0] byp_val_fl = (byp_val_reg << byp_used) | {12'd0, byp_take};
  wire [15:0] byp_val_un = byp_val_reg + {13'd0, byp_ones};

  // Reference list lengths and the mvd that is skipped for the second list
  wire [ 3:0] nref_cur = list_reg ? num_ref_l1_m1 : num_ref_l0_m1;

  // Candidate descriptors for both bin values
  reg  [ 3:0] d_phase                                                    [0:1];
  reg  [ 3:0] d_op                                                       [0:1];
  reg  [ 7:0] d_ctx                                                      [0:1];
  reg  [ 2:0] d_n                                                        [0:1];
  reg         d_exit                                                     [0:1];
  reg         d_list                                                     [0:1];

  // Copies of the values that the candidate tasks read, so the block is sensitive to them
  reg  [ 3:0] k_nref0;
  reg  [ 3:0] k_nref1;
  reg         k_l1_zero;
  reg  [ 1:0] k_gt0;
  reg  [ 1:0] k_gt1;
  reg  [ 1:0] k_ipi;

  /* verilator lint_off UNUSEDSIGNAL */
  task t_set;
    input integer b;
    input [3:0] phase;
    input [3:0] op;
    input [7:0] ctx;
    input [2:0] n;
    begin
      d_phase[b] = phase;
      d_op[b]    = op;
      d_ctx[b]   = ctx;
      d_n[b]     = n;
    end
  endtask
  /* verilator lint_on UNUSEDSIGNAL */

  // mvd_coding of one list, or its mvp flag alone when MvdL1 is forced to zero
  task t_mvd;
    input integer b;
    input list;
    input [1:0] ipi;
    begin
      d_list[b] = list;
      if (list && k_l1_zero && ipi == PRED_BI) begin
        t_set(b, PP_MVP, `NEL_OP_REG, `NEL_CTX_MVP_FLAG, 3'd0);
      end else begin
        t_set(b, PP_GT0X, `NEL_OP_REG, `NEL_CTX_MVD_GT0, 3'd0);
      end
    end
  endtask

  // ref_idx of one list when more than one reference is active
  task t_list;
    input integer b;
    input list;
    input [1:0] ipi;
    begin
      d_list[b] = list;
      if ((list ? k_nref1 : k_nref0) != 4'd0) begin
        t_set(b, PP_REF0, `NEL_OP_REG, `NEL_CTX_REF_IDX, 3'd0);
      end else begin
        t_mvd(b, list, ipi);
      end
    end
  endtask

  // Tail of one mvd component: abs_mvd_minus2 or only the sign
  task t_comp;
    input integer b;
    input gt1;
    begin
      if (gt1) begin
        t_set(b, PP_EGP, `NEL_OP_BYP, 8'd0, 3'd4);
      end else begin
        t_set(b, PP_SIGN, `NEL_OP_BYP, 8'd0, 3'd1);
      end
    end
  endtask

  // Component y after component x, or the mvp flag
  task t_after_x;
    input integer b;
    input gt0y;
    input gt1y;
    begin
      if (gt0y) begin
        t_comp(b, gt1y);
      end else begin
        t_set(b, PP_MVP, `NEL_OP_REG, `NEL_CTX_MVP_FLAG, 3'd0);
      end
    end
  endtask

  integer b;
  always @(*) begin
    k_nref0   = num_ref_l0_m1;
    k_nref1   = num_ref_l1_m1;
    k_l1_zero = mvd_l1_zero;
    k_gt0     = gt0_reg;
    k_gt1     = gt1_reg;
    k_ipi     = ipi_reg;
    for (b = 0; b < 2; b = b + 1) begin
      d_phase[b] = phase_reg;
      d_op[b]    = `NEL_OP_NONE;
      d_ctx[b]   = 8'd0;
      d_n[b]     = `NEL_STALL_PREFETCH;
      d_exit[b]  = 1'b0;
      d_list[b]  = list_reg;
    end
    case (phase_reg)
      PP_MERGE: begin
        if (!slice_b) begin
          t_list(0, 1'b0, PRED_L0);
        end else if (pu_small) begin
          t_set(0, PP_IPI1, `NEL_OP_REG, `NEL_CTX_INTER_PRED + 8'd4, 3'd0);
        end else begin
          t_set(0, PP_IPI0, `NEL_OP_REG, `NEL_CTX_INTER_PRED + {6'd0, cu_depth}, 3'd0);
        end
        if (max_merge > 3'd1) begin
          t_set(1, PP_MIDX0, `NEL_OP_REG, `NEL_CTX_MERGE_IDX, 3'd0);
        end else begin
          d_exit[1] = 1'b1;
        end
      end
      PP_MIDX0: begin
        d_exit[0] = 1'b1;
        if (max_merge > 3'd2) begin
          t_set(1, PP_MIDX, `NEL_OP_BYP, 8'd0, 3'd4);
        end else begin
          d_exit[1] = 1'b1;
        end
      end
      PP_MIDX, PP_REFB, PP_EGP, PP_EGS: begin
        t_set(0, phase_reg, `NEL_OP_BYP, 8'd0, 3'd4);
        case (phase_reg)
          PP_MIDX: d_exit[1] = 1'b1;
          PP_REFB: t_mvd(1, list_reg, ipi_reg);
          PP_EGP:  t_set(1, PP_EGS, `NEL_OP_BYP, 8'd0, 3'd4);
          default: t_set(1, PP_SIGN, `NEL_OP_BYP, 8'd0, 3'd1);
        endcase
      end
      PP_IPI0: begin
        t_set(0, PP_IPI1, `NEL_OP_REG, `NEL_CTX_INTER_PRED + 8'd4, 3'd0);
        t_list(1, 1'b0, PRED_BI);
      end
      PP_IPI1: begin
        t_list(0, 1'b0, PRED_L0);
        t_list(1, 1'b1, PRED_L1);
      end
      PP_REF0: begin
        t_mvd(0, list_reg, ipi_reg);
        if (nref_cur > 4'd1) begin
          t_set(1, PP_REF1, `NEL_OP_REG, `NEL_CTX_REF_IDX + 8'd1, 3'd0);
        end else begin
          t_mvd(1, list_reg, ipi_reg);
        end
      end
      PP_REF1: begin
        t_mvd(0, list_reg, ipi_reg);
        if (nref_cur > 4'd2) begin
          t_set(1, PP_REFB, `NEL_OP_BYP, 8'd0, 3'd4);
        end else begin
          t_mvd(1, list_reg, ipi_reg);
        end
      end
      PP_GT0X: begin
        t_set(0, PP_GT0Y, `NEL_OP_REG, `NEL_CTX_MVD_GT0, 3'd0);
        t_set(1, PP_GT0Y, `NEL_OP_REG, `NEL_CTX_MVD_GT0, 3'd0);
      end
      PP_GT0Y: begin
        for (b = 0; b < 2; b = b + 1) begin
          if (k_gt0[0]) begin
            t_set(b, PP_GT1X, `NEL_OP_REG, `NEL_CTX_MVD_GT1, 3'd0);
          end else if (b == 1) begin
            t_set(b, PP_GT1Y, `NEL_OP_REG, `NEL_CTX_MVD_GT1, 3'd0);
          end else begin
            t_set(b, PP_MVP, `NEL_OP_REG, `NEL_CTX_MVP_FLAG, 3'd0);
          end
        end
      end
      PP_GT1X: begin
        for (b = 0; b < 2; b = b + 1) begin
          if (k_gt0[1]) begin
            t_set(b, PP_GT1Y, `NEL_OP_REG, `NEL_CTX_MVD_GT1, 3'd0);
          end else begin
            t_comp(b, b == 1);
          end
        end
      end
      PP_GT1Y: begin
        for (b = 0; b < 2; b = b + 1) begin
          if (k_gt0[0]) begin
            t_comp(b, k_gt1[0]);
          end else begin
            t_comp(b, b == 1);
          end
        end
      end
      PP_SIGN: begin
        if (!comp_reg) begin
          t_after_x(1, k_gt0[1], k_gt1[1]);
        end else begin
          t_set(1, PP_MVP, `NEL_OP_REG, `NEL_CTX_MVP_FLAG, 3'd0);
        end
      end
      PP_MVP: begin
        for (b = 0; b < 2; b = b + 1) begin
          if (!list_reg && k_ipi == PRED_BI) begin
            t_list(b, 1'b1, PRED_BI);
          end else begin
            d_exit[b] = 1'b1;
          end
        end
      end
      default: ;
    endcase
    c0_op    = d_op[0];
    c0_ctx   = d_ctx[0];
    c0_n     = d_n[0];
    c0_exit  = d_exit[0];
    c0_merge = (phase_reg == PP_MERGE) ? 1'b0 : merge_reg;
    c1_op    = d_op[1];
    c1_ctx   = d_ctx[1];
    c1_n     = d_n[1];
    c1_exit  = d_exit[1];
    c1_merge = (phase_reg == PP_MERGE) ? 1'b1 : merge_reg;
  end

  // Leading one of the magnitude after an EG1 suffix, 2 + 2 * (2^ones_reg - 1)
  wire    [15:0] eg_lead = 16'd2 << ones_reg;

  // Form the magnitude in the cycles after the suffix, because the suffix bins resolve late. The
  // suffix has ones_reg + 1 bits below its leading one, so OR adds them, wrapping as the sum does
  // after 15 prefix ones.
  wire    [15:0] abs_mag = abs_lead_reg | abs_suffix_reg;
  wire           abs_above = abs_mag[15] && (abs_mag[14:0] != 15'd0);
  wire           abs_edge = abs_mag[15] && (abs_mag[14:0] == 15'd0);
  wire           sign_bit = byp_take[0];
  wire           abs_over = abs_above || (abs_edge && !sign_bit);
  wire    [ 1:0] mvd_slot = {list_reg, comp_reg};

  // State update at the edge where the operation in S2 fires
  wire           fire = step && active && !stall;
  wire           sel_exit = sel ? d_exit[1] : d_exit[0];
  integer        i;
  reg     [63:0] word0;
  always @(*) begin
    phase_next      = phase_reg;
    idx_next        = idx_reg;
    skip_next       = skip_reg;
    merge_next      = merge_reg;
    midx_next       = midx_reg;
    ipi_next        = ipi_reg;
    list_next       = list_reg;
    ref0_next       = ref0_reg;
    ref1_next       = ref1_reg;
    gt0_next        = gt0_reg;
    gt1_next        = gt1_reg;
    comp_next       = comp_reg;
    ones_next       = ones_reg;
    abs_lead_next   = abs_lead_reg;
    abs_suffix_next = abs_suffix_reg;
    mvp_next        = mvp_reg;
    byp_unary_next  = byp_unary_reg;
    byp_rem_next    = byp_rem_reg;
    byp_val_next    = byp_val_reg;

    if (fire) begin
      phase_next = sel ? d_phase[1] : d_phase[0];
      list_next  = sel ? d_list[1] : d_list[0];
      case (phase_reg)
        PP_MERGE: merge_next = sel;
        PP_MIDX0: midx_next = {2'd0, sel};
        PP_MIDX: begin
          byp_rem_next = byp_rem_reg - {3'd0, byp_used};
          midx_next    = midx_reg + byp_ones;
        end
        PP_IPI0:  ipi_next = sel ? PRED_BI : PRED_L0;
        PP_IPI1:  ipi_next = sel ? PRED_L1 : PRED_L0;
        PP_REF0, PP_REF1: begin
          if (list_reg) begin
            ref1_next = ref1_reg + {3'd0, sel};
          end else begin
            ref0_next = ref0_reg + {3'd0, sel};
          end
        end
        PP_REFB: begin
          byp_rem_next = byp_rem_reg - {3'd0, byp_used};
          if (list_reg) begin
            ref1_next = ref1_reg + {1'b0, byp_ones};
          end else begin
            ref0_next = ref0_reg + {1'b0, byp_ones};
          end
        end
        PP_GT0X:  gt0_next[0] = sel;
        PP_GT0Y:  gt0_next[1] = sel;
        PP_GT1X:  gt1_next[0] = sel;
        PP_GT1Y:  gt1_next[1] = sel;
        PP_EGP: begin
          byp_rem_next = byp_rem_reg - {3'd0, byp_used};
          byp_val_next = byp_val_un;
          ones_next    = byp_val_un[3:0];
        end
        PP_EGS: begin
          byp_rem_next = byp_rem_reg - {3'd0, byp_used};
          byp_val_next = byp_val_fl;
          if (byp_done) begin
            abs_lead_next   = eg_lead;
            abs_suffix_next = byp_val_fl;
          end
        end
        PP_MVP:   mvp_next[list_reg] = sel;
        default:  ;
      endcase

      // Start each bypass group with its own length and mode
      if (phase_next != phase_reg || byp_done) begin
        byp_val_next = 16'd0;
        case (phase_next)
          PP_MIDX: begin
            byp_unary_next = 1'b1;
            byp_rem_next   = {3'd0, max_merge} - 6'd2;
          end
          PP_REFB: begin
            byp_unary_next = 1'b1;
            byp_rem_next   = {2'd0, nref_cur} - 6'd2;
          end
          PP_EGP: begin
            byp_unary_next = 1'b1;
            byp_rem_next   = {2'd0, EG_PREFIX_MAX};
          end
          PP_EGS: begin
            byp_unary_next = 1'b0;
            byp_rem_next   = {2'd0, ones_next} + 6'd1;
          end
          default: begin
            byp_unary_next = 1'b0;
            byp_rem_next   = 6'd1;
          end
        endcase
      end

      // Select the component and its magnitude for the next tail
      if (phase_next == PP_EGP || phase_next == PP_SIGN) begin
        if (phase_reg != PP_EGS && phase_reg != PP_EGP) begin
          abs_lead_next = 16'd0;
          abs_suffix_next = 16'd1;
          comp_next = (phase_reg == PP_SIGN) ? 1'b1 :
                      (phase_reg == PP_GT1X) ? 1'b0 :
                      (phase_reg == PP_GT1Y) ? !gt0_reg[0] : comp_reg;
        end
      end
    end

    // Build the record of the unit that ends at this edge, before a next unit is entered. A unit
    // ends only at merge_flag, merge_idx or mvp_lX_flag, so inter_pred_idc and ref_idx_lX are
    // final in their registers and only the other fields take the bin.
    word0        = 64'd0;
    word0[7:0]   = `NEL_REC_PU;
    word0[19:8]  = {11'd0, !merge_next};
    word0[21:20] = idx_reg;
    word0[22]    = merge_next;
    word0[25:23] = midx_next;
    word0[27:26] = ipi_reg;
    word0[31:28] = ref0_reg;
    word0[35:32] = ref1_reg;
    word0[36]    = mvp_next[0];
    word0[37]    = mvp_next[1];

    // Enter a prediction unit, at merge_idx for a skipped coding unit
    if (enter) begin
      phase_next = enter_skip ? PP_MIDX0 : PP_MERGE;
      idx_next   = enter_idx;
      skip_next  = enter_skip;
      merge_next = enter_skip;
      midx_next  = 3'd0;
      ipi_next   = PRED_L0;
      list_next  = 1'b0;
      ref0_next  = 4'd0;
      ref1_next  = 4'd0;
      gt0_next   = 2'b00;
      gt1_next   = 2'b00;
      mvp_next   = 2'b00;
    end
    if (abort) begin
      phase_next = PP_MERGE;
    end
  end


  always @(posedge clk) begin
    if (!rst_n) begin
      phase_reg      <= PP_MERGE;
      idx_reg        <= 2'd0;
      skip_reg       <= 1'b0;
      merge_reg      <= 1'b0;
      midx_reg       <= 3'd0;
      ipi_reg        <= PRED_L0;
      list_reg       <= 1'b0;
      ref0_reg       <= 4'd0;
      ref1_reg       <= 4'd0;
      gt0_reg        <= 2'b00;
      gt1_reg        <= 2'b00;
      comp_reg       <= 1'b0;
      ones_reg       <= 4'd0;
      abs_lead_reg   <= 16'd0;
      abs_suffix_reg <= 16'd0;
      mvp_reg        <= 2'b00;
      byp_unary_reg  <= 1'b0;
      byp_rem_reg    <= 6'd0;
      byp_val_reg    <= 16'd0;
    end else begin
      phase_reg      <= phase_next;
      idx_reg        <= idx_next;
      skip_reg       <= skip_next;
      merge_reg      <= merge_next;
      midx_reg       <= midx_next;
      ipi_reg        <= ipi_next;
      list_reg       <= list_next;
      ref0_reg       <= ref0_next;
      ref1_reg       <= ref1_next;
      gt0_reg        <= gt0_next;
      gt1_reg        <= gt1_next;
      comp_reg       <= comp_next;
      ones_reg       <= ones_next;
      abs_lead_reg   <= abs_lead_next;
      abs_suffix_reg <= abs_suffix_next;
      mvp_reg        <= mvp_next;
      byp_unary_reg  <= byp_unary_next;
      byp_rem_reg    <= byp_rem_next;
      byp_val_reg    <= byp_val_next;
    end
  end

  // Capture the mvd sign and the record of an ending unit at the edge of their bin. Only these
  // registers take the bin in its cycle, and the mvd and record storage take it one cycle later.
  always @(posedge clk) begin
    if (!rst_n) begin
      late_mvd_reg   <= 1'b0;
      late_clear_reg <= 1'b0;
      late_word_reg  <= 1'b0;
    end else begin
      late_mvd_reg   <= fire && (phase_reg == PP_SIGN);
      late_clear_reg <= enter;
      late_word_reg  <= fire && sel_exit;
    end
  end
  always @(posedge clk) begin
    late_slot_reg  <= mvd_slot;
    late_sign_reg  <= sign_bit;
    late_abs_reg   <= abs_mag;
    late_idx_reg   <= idx_reg;
    late_word0_reg <= word0;
  end

  // Motion vector differences with the late write applied, cleared when a unit is entered
  always @(*) begin
    for (i = 0; i < 4; i = i + 1) begin
      mvd_next[i*16+:16] = mvd_reg[i*16+:16];
      if (late_clear_reg) begin
        mvd_next[i*16+:16] = 16'd0;
      end else if (late_mvd_reg && (late_slot_reg == i[1:0])) begin
        mvd_next[i*16+:16] = late_sign_reg ? 16'd0 - late_abs_reg : late_abs_reg;
      end
    end
  end

  // Record words and motion vector differences
  always @(posedge clk) begin
    mvd_reg <= mvd_next;
    if (late_word_reg) begin
      word0_reg[late_idx_reg] <= late_word0_reg;
      word1_reg[late_idx_reg] <= mvd_reg;
    end
  end
  always @(posedge clk) begin
    if (!rst_n) begin
      long_reg <= 4'd0;
    end else if (late_word_reg) begin
      long_reg[late_idx_reg] <= !late_word0_reg[22];
    end
  end

  // Take the record of the unit that ended at the previous edge until it is written. Its mvd
  // are in mvd_reg for that one cycle, because the clear of a unit entered at the same edge lands
  // one cycle late as well.
  genvar g;
  generate
    for (g = 0; g < 4; g = g + 1) begin : g_rec
      wire late_hit = late_word_reg && (late_idx_reg == g);
      assign rec_word0[g*64+:64] = late_hit ? late_word0_reg : word0_reg[g];
      assign rec_word1[g*64+:64] = late_hit ? mvd_reg : word1_reg[g];
      assign rec_long[g]         = late_hit ? !late_word0_reg[22] : long_reg[g];
    end
  endgenerate

  // Push the last PU word without the fields that the bin decodes, which the queue takes from the
  // captured word one cycle later
  assign end_word0 = word0 & ~LATE_FIELDS;
  assign end_word_late = late_word0_reg & LATE_FIELDS;
  assign mvd_bad = fire && (((phase_reg == PP_EGP) && byp_done && (byp_val_un[3:0] == EG_PREFIX_MAX)) ||
                            ((phase_reg == PP_SIGN) && abs_over));

endmodule
