// Intra coding unit syntax and PCM samples
`include "nel_defs.vh"

module nel_ctu_intra (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  abort,
    input  wire [           3:0] pcm_bit_depth_y,
    input  wire [           3:0] pcm_bit_depth_c,
    input  wire [           1:0] chroma_format,
    input  wire [           2:0] cu_x8,
    input  wire [           2:0] cu_y8,
    input  wire [           2:0] cu_log2,
    input  wire                  cu_nxn,
    input  wire                  cu_tqb,
    input  wire                  left_avail,
    input  wire                  active,
    input  wire                  enter,
    input  wire                  enter_pcm,
    input  wire                  dc_fill,
    input  wire                  step,
    input  wire                  stall,
    input  wire                  sel,
    input  wire [           3:0] s2_byp_bits,
    input  wire [           2:0] s2_byp_n,
    input  wire [          15:0] s2_raw,
    input  wire [           3:0] rec_count,
    output reg  [ `NEL_OP_W-1:0] c0_op,
    output reg  [`NEL_CTX_W-1:0] c0_ctx,
    output reg  [           2:0] c0_n,
    output reg  [           2:0] c0_need,
    output reg  [           1:0] c0_exit,
    output reg  [ `NEL_OP_W-1:0] c1_op,
    output reg  [`NEL_CTX_W-1:0] c1_ctx,
    output reg  [           2:0] c1_n,
    output reg  [           2:0] c1_need,
    output reg  [           1:0] c1_exit,
    output reg  [ `NEL_OP_W-1:0] re_op,
    output reg  [`NEL_CTX_W-1:0] re_ctx,
    output reg  [           2:0] re_n,
    output reg  [           2:0] re_need,
    output reg  [           2:0] push_now,
    output reg  [           2:0] push_n,
    output reg  [         129:0] push_data,
    output reg  [         129:0] push_late,
    output wire [           2:0] byp_used,
    output wire                  byp_done,
    output wire [          23:0] mode_y,
    output wire [          23:0] mode_c,
    output wire                  cu_pending,
    output wire                  cu_push,
    output wire [           2:0] cu_push_n,
    output wire [         194:0] cu_push_data
);

  // Phases, each naming the operation held in S2
  localparam IP_PCMF = 4'd0;
  localparam IP_PCM_RAW = 4'd1;
  localparam IP_PCM_AINIT = 4'd2;
  localparam IP_PREV = 4'd3;
  localparam IP_MPM = 4'd4;
  localparam IP_REM = 4'd5;
  localparam IP_CHR0 = 4'd6;
  localparam IP_CHR1 = 4'd7;

  // Exit kinds: none, to the next quadtree node, to the transform tree
  localparam [1:0] EXIT_NONE = 2'd0;
  localparam [1:0] EXIT_QT = 2'd1;
  localparam [1:0] EXIT_TT = 2'd2;

  localparam [1:0] FORMAT_422 = 2'd2;
  localparam [1:0] FORMAT_444 = 2'd3;

  reg [3:0] phase_reg;
  reg [3:0] phase_next;
  reg cu_pcm_reg;
  reg cu_pcm_next;
  reg [3:0] prev_reg;
  reg [3:0] prev_next;
  reg [7:0] mpm_reg;
  reg [19:0] rem_reg;
  reg [11:0] chroma_reg;
  reg [2:0] chroma_ready_reg;
  reg [2:0] chroma_ready_next;
  reg [1:0] pu_reg;
  reg [1:0] pu_next;
  reg [2:0] pu_ready_reg;
  reg [2:0] pu_ready_next;
  reg byp_unary_reg;
  reg byp_unary_next;
  reg [5:0] byp_rem_reg;
  reg [5:0] byp_rem_next;
  reg [5:0] byp_val_reg;
  reg [5:0] byp_val_next;
  reg [1:0] pcm_cidx_reg;
  reg [1:0] pcm_cidx_next;
  reg [10:0] pcm_idx_reg;
  reg [10:0] pcm_idx_next;
  reg [47:0] pcm_acc_reg;
  reg [47:0] pcm_acc_view;
  reg pending_reg;
  reg pending_next;

  // Mode syntax of the previous edge, which reaches storage one cycle late
  reg late_mpm_reg;
  reg late_rem_reg;
  reg late_chroma_reg;
  reg late_clear_reg;
  reg late_raw_reg;
  reg late_first_reg;
  reg [15:0] late_sample_reg;
  reg [1:0] late_pu_reg;
  reg [4:0] late_value_reg;
  reg [7:0] mpm_view;
  reg [19:0] rem_view;
  reg [11:0] chroma_view;
  reg late_mpm;
  reg late_rem;
  reg late_chroma;
  reg [4:0] late_value;

  wire [2:0] cu_npu = cu_nxn ? 3'd4 : 3'd1;
  wire pu_last = {1'b0, pu_reg} + 3'd1 == cu_npu;

  // One intra_chroma_pred_mode per partition in a 4:4:4 NxN CU, counted by pu_reg
  wire chroma_split = cu_nxn && (chroma_format == FORMAT_444);
  wire chroma_last = !chroma_split || (pu_reg == 2'd3);

  // Mode derivation
  reg ipm_start;
  reg ipm_dc_fill;
  wire ipm_done;
  nel_ctu_ipm u_ipm (
      .clk          (clk),
      .rst_n        (rst_n),
      .abort        (abort),
      .chroma_format(chroma_format),
      .cu_start     (ipm_start),
      .dc_fill      (ipm_dc_fill),
      .cu_x4        ({cu_x8, 1'b0}),
      .cu_y4        ({cu_y8, 1'b0}),
      .cu_log2      (cu_log2),
      .cu_nxn       (cu_nxn),
      .left_avail   (left_avail),
      .pu_ready     (pu_ready_reg),
      .prev_flags   (prev_reg),
      .mpm_idx      (mpm_view),
      .rem_mode     (rem_view),
      .chroma_ready (chroma_ready_reg),
      .chroma_mode  (chroma_view),
      .mode_y       (mode_y),
      .mode_c       (mode_c),
      .done         (ipm_done)
  );

  // Bypass groups of mpm_idx, rem_intra_luma_pred_mode and intra_chroma_pred_mode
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

  // PCM sample counts, (CbSize / SubWidthC) * (CbSize / SubHeightC) for chroma
  wire [1:0] pcm_shift_c = (chroma_format == FORMAT_444) ? 2'd0 :
                           (chroma_format == FORMAT_422) ? 2'd1 : 2'd2;
  wire [3:0] pcm_log2_count = {cu_log2, 1'b0} - ((pcm_cidx_reg == 2'd0) ? 4'd0 : {2'd0, pcm_shift_c});
  wire [10:0] pcm_count = 11'd1 << pcm_log2_count;
  wire pcm_last = pcm_idx_reg + 11'd1 == pcm_count;
  wire [3:0] pcm_bits_y = pcm_bit_depth_y - 4'd1;
  wire [3:0] pcm_bits_c = pcm_bit_depth_c - 4'd1;

  // Candidate descriptors for both bin values
  reg [3:0] d_phase[0:1];
  reg [3:0] d_op[0:1];
  reg [7:0] d_ctx[0:1];
  reg [2:0] d_n[0:1];
  reg [2:0] d_need[0:1];
  reg [1:0] d_exit[0:1];

  localparam CAND_PHASE_W = 4;

  `include "nel_ctu_cand_set.vh"

  integer b;
  always @(*) begin
    for (b = 0; b < 2; b = b + 1) begin
      t_wait(b, phase_reg, `NEL_STALL_PREFETCH);
      d_exit[b] = EXIT_NONE;
    end
    case (phase_reg)
      IP_PCMF: begin
        t_set(0, IP_PREV, `NEL_OP_REG, `NEL_CTX_PREV_INTRA, 3'd0, 3'd0);
        t_set(1, IP_PCM_RAW, `NEL_OP_RAW, {4'd0, pcm_bits_y}, 3'd0, 3'd2);
      end
      IP_PCM_RAW: begin
        if (!pcm_last) begin
          t_set(0, IP_PCM_RAW, `NEL_OP_RAW, {4'd0, (pcm_cidx_reg == 2'd0) ? pcm_bits_y : pcm_bits_c
                }, 3'd0, 3'd2);
        end else if (pcm_cidx_reg != 2'd2) begin
          t_set(0, IP_PCM_RAW, `NEL_OP_RAW, {4'd0, pcm_bits_c}, 3'd0, 3'd2);
        end else begin
          t_set(0, IP_PCM_AINIT, `NEL_OP_AINIT, 8'd0, 3'd0, 3'd0);
        end
      end
      IP_PCM_AINIT: d_exit[0] = EXIT_QT;
      IP_PREV: begin
        for (b = 0; b < 2; b = b + 1) begin
          if (!pu_last) begin
            t_set(b, IP_PREV, `NEL_OP_REG, `NEL_CTX_PREV_INTRA, 3'd0, 3'd0);
          end else if ((cu_npu == 3'd1) ? (b == 1) : prev_reg[0]) begin
            t_set(b, IP_MPM, `NEL_OP_BYP, 8'd0, 3'd2, 3'd0);
          end else begin
            t_set(b, IP_REM, `NEL_OP_BYP, 8'd0, 3'd4, 3'd0);
          end
        end
      end
      IP_MPM, IP_REM: begin
        t_set(0, phase_reg, `NEL_OP_BYP, 8'd0, 3'd4, 3'd0);
        if (!pu_last) begin
          if (prev_reg[pu_reg+2'd1]) begin
            t_set(1, IP_MPM, `NEL_OP_BYP, 8'd0, 3'd2, 3'd0);
          end else begin
            t_set(1, IP_REM, `NEL_OP_BYP, 8'd0, 3'd4, 3'd0);
          end
        end else begin
          t_set(1, IP_CHR0, `NEL_OP_REG, `NEL_CTX_CHROMA_PRED, 3'd0, 3'd0);
        end
      end
      IP_CHR0: begin
        if (chroma_last) begin
          d_exit[0] = EXIT_TT;
        end else begin
          t_set(0, IP_CHR0, `NEL_OP_REG, `NEL_CTX_CHROMA_PRED, 3'd0, 3'd0);
        end
        t_set(1, IP_CHR1, `NEL_OP_BYP, 8'd0, 3'd2, 3'd0);
      end
      IP_CHR1: begin
        t_set(0, IP_CHR1, `NEL_OP_BYP, 8'd0, 3'd2, 3'd0);
        if (chroma_last) begin
          d_exit[1] = EXIT_TT;
        end else begin
          t_set(1, IP_CHR0, `NEL_OP_REG, `NEL_CTX_CHROMA_PRED, 3'd0, 3'd0);
        end
      end
      default: ;
    endcase
  end

  `include "nel_ctu_cand_out.vh"

  // Operation reissued after a record stall
  always @(*) begin
    re_op   = `NEL_OP_NONE;
    re_ctx  = 8'd0;
    re_n    = 3'd0;
    re_need = 3'd1;
    case (phase_reg)
      IP_PCMF: begin
        re_op  = `NEL_OP_TRM;
        re_ctx = `NEL_TRM_PCM;
      end
      IP_PCM_RAW: begin
        re_op   = `NEL_OP_RAW;
        re_ctx  = {4'd0, (pcm_cidx_reg == 2'd0) ? pcm_bits_y : pcm_bits_c};
        re_need = 3'd2;
      end
      default: ;
    endcase
  end

  // Words the operation in S2 may push
  always @(*) begin
    push_now = 3'd0;
    if (active && !stall) begin
      case (phase_reg)
        IP_PCMF: push_now = 3'd1;
        IP_PCM_RAW: push_now = 3'd2;
        default: push_now = 3'd0;
      endcase
    end
  end

  // Record words
  reg [63:0] word_cu0;
  reg [63:0] word_cu1;
  reg [63:0] word_cu2;
  reg [63:0] word_pcm_hdr;
  reg [63:0] word_pcm_cu;
  always @(*) begin
    word_cu0        = 64'd0;
    word_cu0[7:0]   = `NEL_REC_CU;
    word_cu0[19:8]  = cu_pcm_reg ? 12'd0 : chroma_split ? 12'd2 : 12'd1;
    word_cu0[22:20] = cu_x8;
    word_cu0[25:23] = cu_y8;
    word_cu0[27:26] = cu_log2[1:0] - 2'd3;
    word_cu0[32:30] = {2'd0, cu_nxn};
    word_cu0[33]    = cu_tqb;
    word_cu0[34]    = cu_pcm_reg;
    word_cu0[38]    = 1'b1;
    if (!cu_pcm_reg) begin
      word_cu0[44:39] = mode_y[5:0];
      word_cu0[50:45] = mode_y[11:6];
      word_cu0[56:51] = mode_y[17:12];
      word_cu0[62:57] = mode_y[23:18];
    end

    word_pcm_cu         = 64'd0;
    word_pcm_cu[7:0]    = `NEL_REC_CU;
    word_pcm_cu[38:20]  = word_cu0[38:20];
    word_pcm_cu[34]     = 1'b1;

    word_cu1            = 64'd0;
    word_cu1[5:0]       = mode_c[5:0];
    word_cu1[8:6]       = chroma_view[2:0];
    word_cu1[12:9]      = prev_reg;
    word_cu1[20:13]     = mpm_view;
    word_cu1[40:21]     = rem_view;

    word_cu2            = 64'd0;
    word_cu2[17:0]      = mode_c[23:6];
    word_cu2[26:18]     = chroma_view[11:3];

    word_pcm_hdr        = 64'd0;
    word_pcm_hdr[7:0]   = `NEL_REC_PCM;
    word_pcm_hdr[19:8]  = 12'd4;
    word_pcm_hdr[21:20] = pcm_cidx_reg;
    word_pcm_hdr[32:22] = {pcm_idx_reg[10:4], 4'd0};
    word_pcm_hdr[37:33] = 5'd16;
  end

  // Choose the pushed words by the phase and the sample count alone, because the queue registers
  // them at every edge and the bin only sets how many are taken
  always @(*) begin
    push_data = 130'd0;
    case (phase_reg)
      IP_PCMF: push_data[0*65+:65] = {1'b1, word_pcm_cu};
      IP_PCM_RAW: begin
        if (pcm_idx_reg[3:2] == 2'd0) begin
          push_data[0*65+:65] = {1'b0, word_pcm_hdr};
          push_data[1*65+:65] = {1'b0, 16'd0, pcm_acc_view};
        end else begin
          push_data[0*65+:65] = {pcm_idx_reg[3:2] == 2'd3, 16'd0, pcm_acc_view};
        end
      end
      default: ;
    endcase
  end

  // State update at the edge where the operation in S2 fires
  wire fire = step && active && !stall;
  always @(*) begin
    phase_next        = phase_reg;
    cu_pcm_next       = cu_pcm_reg;
    prev_next         = prev_reg;
    chroma_ready_next = chroma_ready_reg;
    pu_next           = pu_reg;
    pu_ready_next     = pu_ready_reg;
    byp_unary_next    = byp_unary_reg;
    byp_rem_next      = byp_rem_reg;
    byp_val_next      = byp_val_reg;
    pcm_cidx_next     = pcm_cidx_reg;
    pcm_idx_next      = pcm_idx_reg;
    ipm_start         = 1'b0;
    ipm_dc_fill       = dc_fill;
    pending_next      = pending_reg && !cu_push;
    push_n            = 3'd0;
    late_mpm          = 1'b0;
    late_rem          = 1'b0;
    late_chroma       = 1'b0;
    late_value        = byp_val_fl[4:0];

    if (fire) begin
      phase_next = sel ? d_phase[1] : d_phase[0];
      case (phase_reg)
        IP_PCMF: begin
          if (sel) begin
            cu_pcm_next   = 1'b1;
            ipm_dc_fill   = 1'b1;
            pcm_cidx_next = 2'd0;
            pcm_idx_next  = 11'd0;
            push_n        = 3'd1;
          end
        end
        IP_PCM_RAW: begin
          if (pcm_idx_reg[1:0] == 2'd3) begin
            push_n = (pcm_idx_reg[3:2] == 2'd0) ? 3'd2 : 3'd1;
          end
          pcm_idx_next = pcm_idx_reg + 11'd1;
          if (pcm_last) begin
            pcm_idx_next  = 11'd0;
            pcm_cidx_next = pcm_cidx_reg + 2'd1;
          end
        end
        IP_PREV: begin
          prev_next[pu_reg] = sel;
          pu_next           = pu_reg + 2'd1;
          if (pu_last) begin
            pu_next = 2'd0;
          end
        end
        IP_MPM, IP_REM: begin
          byp_rem_next = byp_rem_reg - {3'd0, byp_used};
          byp_val_next = (phase_reg == IP_MPM) ? byp_val_un : byp_val_fl;
          if (byp_done) begin
            if (phase_reg == IP_MPM) begin
              late_mpm   = 1'b1;
              late_value = {3'd0, byp_val_un[1:0]};
            end else begin
              late_rem = 1'b1;
            end
            pu_ready_next = {1'b0, pu_reg} + 3'd1;
            pu_next       = pu_reg + 2'd1;
          end
        end
        IP_CHR0: begin
          if (!sel) begin
            late_chroma       = 1'b1;
            late_value        = 5'd4;
            chroma_ready_next = {1'b0, pu_reg} + 3'd1;
            pu_next           = pu_reg + 2'd1;
          end
        end
        IP_CHR1: begin
          byp_rem_next = byp_rem_reg - {3'd0, byp_used};
          byp_val_next = byp_val_fl;
          if (byp_done) begin
            late_chroma       = 1'b1;
            chroma_ready_next = {1'b0, pu_reg} + 3'd1;
            pu_next           = pu_reg + 2'd1;
          end
        end
        default: ;
      endcase

      if ((sel ? d_exit[1] : d_exit[0]) == EXIT_TT) begin
        pending_next = 1'b1;
      end
      if (phase_next == IP_PREV && phase_reg != IP_PREV) begin
        ipm_start = 1'b1;
        pu_next   = 2'd0;
      end
      if ((phase_next == IP_MPM || phase_next == IP_REM) &&
          !((phase_reg == IP_MPM || phase_reg == IP_REM) && !byp_done)) begin
        byp_unary_next = phase_next == IP_MPM;
        byp_rem_next   = (phase_next == IP_MPM) ? 6'd2 : 6'd5;
        byp_val_next   = 6'd0;
      end
      if (phase_next == IP_CHR0 && phase_reg != IP_CHR0 && phase_reg != IP_CHR1) begin
        pu_next = 2'd0;
      end
      if (phase_next == IP_CHR1 && phase_reg == IP_CHR0) begin
        byp_unary_next = 1'b0;
        byp_rem_next   = 6'd2;
        byp_val_next   = 6'd0;
      end
    end

    // Enter at pcm_flag or at the first prev_intra_luma_pred_flag
    if (enter) begin
      phase_next        = enter_pcm ? IP_PCMF : IP_PREV;
      cu_pcm_next       = 1'b0;
      prev_next         = 4'd0;
      chroma_ready_next = 3'd0;
      pu_next           = 2'd0;
      pu_ready_next     = 3'd0;
      ipm_start         = !enter_pcm;
    end
    if (abort) begin
      phase_next   = IP_PCMF;
      pending_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      phase_reg        <= IP_PCMF;
      cu_pcm_reg       <= 1'b0;
      prev_reg         <= 4'd0;
      chroma_ready_reg <= 3'd0;
      pu_reg           <= 2'd0;
      pu_ready_reg     <= 3'd0;
      byp_unary_reg    <= 1'b0;
      byp_rem_reg      <= 6'd0;
      byp_val_reg      <= 6'd0;
      pcm_cidx_reg     <= 2'd0;
      pcm_idx_reg      <= 11'd0;
      pending_reg      <= 1'b0;
    end else begin
      phase_reg        <= phase_next;
      cu_pcm_reg       <= cu_pcm_next;
      prev_reg         <= prev_next;
      chroma_ready_reg <= chroma_ready_next;
      pu_reg           <= pu_next;
      pu_ready_reg     <= pu_ready_next;
      byp_unary_reg    <= byp_unary_next;
      byp_rem_reg      <= byp_rem_next;
      byp_val_reg      <= byp_val_next;
      pcm_cidx_reg     <= pcm_cidx_next;
      pcm_idx_reg      <= pcm_idx_next;
      pending_reg      <= pending_next;
    end
  end

  // Write the coding unit record once its modes are derived, ahead of any transform unit record
  wire [2:0] cu_words = chroma_split ? 3'd3 : 3'd2;
  assign cu_pending = pending_reg;
  // Capture the mode syntax at the edge of its last bin. Only these registers take the bin in
  // its cycle, and the mode storage takes it one cycle later.
  always @(posedge clk) begin
    if (!rst_n) begin
      late_mpm_reg    <= 1'b0;
      late_rem_reg    <= 1'b0;
      late_chroma_reg <= 1'b0;
      late_clear_reg  <= 1'b0;
      late_raw_reg    <= 1'b0;
    end else begin
      late_mpm_reg    <= late_mpm;
      late_rem_reg    <= late_rem;
      late_chroma_reg <= late_chroma;
      late_clear_reg  <= enter;
      late_raw_reg    <= fire && (phase_reg == IP_PCM_RAW);
    end
  end
  always @(posedge clk) begin
    late_pu_reg     <= pu_reg;
    late_value_reg  <= late_value;
    late_sample_reg <= s2_raw;
    late_first_reg  <= pcm_idx_reg[3:2] == 2'd0;
  end

  // Add the sample of the previous edge to the sample word pushed there
  always @(*) begin
    push_late = 130'd0;
    if (late_raw_reg) begin
      if (late_first_reg) begin
        push_late[1*65+48+:16] = late_sample_reg;
      end else begin
        push_late[0*65+48+:16] = late_sample_reg;
      end
    end
  end

  // Apply the late write to the mode derivation and the CU record, cleared at a CU start
  always @(*) begin
    mpm_view    = mpm_reg;
    rem_view    = rem_reg;
    chroma_view = chroma_reg;
    if (late_mpm_reg) begin
      mpm_view[late_pu_reg*2+:2] = late_value_reg[1:0];
    end
    if (late_rem_reg) begin
      rem_view[late_pu_reg*5+:5] = late_value_reg;
    end
    if (late_chroma_reg) begin
      chroma_view[late_pu_reg*3+:3] = late_value_reg[2:0];
    end
    if (late_clear_reg) begin
      mpm_view    = 8'd0;
      rem_view    = 20'd0;
      chroma_view = 12'd0;
    end
  end
  // Shift the PCM sample of the previous edge into the accumulator, which the sample words of
  // this cycle read through the same shift
  always @(*) begin
    pcm_acc_view = pcm_acc_reg;
    if (late_raw_reg) begin
      pcm_acc_view = {late_sample_reg, pcm_acc_reg[47:16]};
    end
  end
  always @(posedge clk) begin
    pcm_acc_reg <= pcm_acc_view;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      mpm_reg    <= 8'd0;
      rem_reg    <= 20'd0;
      chroma_reg <= 12'd0;
    end else begin
      mpm_reg    <= mpm_view;
      rem_reg    <= rem_view;
      chroma_reg <= chroma_view;
    end
  end

  assign cu_push = pending_reg && ipm_done && (rec_count <= (chroma_split ? 4'd5 : 4'd6));
  assign cu_push_n = cu_push ? cu_words : 3'd0;
  assign cu_push_data = {{1'b1, word_cu2}, {!chroma_split, word_cu1}, {1'b0, word_cu0}};

endmodule
