// Slice segment header tail
module nel_hdr_slice_tail (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         start,
    input  wire         dependent,
    input  wire [  1:0] slice_type,
    input  wire         sao_luma,
    input  wire         sao_chroma,
    input  wire         tmvp,
    input  wire [  5:0] total_curr,
    input  wire [  8:0] word_start,
    // The tail needs only some of the parameter-set fields
    // verilator lint_off UNUSEDSIGNAL
    input  wire [127:0] sps_fields,
    input  wire [127:0] pps_fields,
    // verilator lint_on UNUSEDSIGNAL
    output reg          entry_start,
    output wire         entry_present,
    input  wire         entry_done,
    input  wire [  7:0] entry_err,
    output reg          pwt_start,
    output wire         pwt_slice_b,
    output wire [  3:0] pwt_nref_l0_m1,
    output wire [  3:0] pwt_nref_l1_m1,
    output wire [  8:0] pwt_addr,
    input  wire         pwt_done,
    input  wire [  7:0] pwt_err,
    input  wire [  8:0] pwt_next_addr,
    input  wire [  2:0] pwt_luma_denom,
    input  wire [  2:0] pwt_chroma_denom,
    output reg          rec_en,
    output reg  [  8:0] rec_addr,
    output reg  [ 63:0] rec_wdata,
    output reg          el_valid,
    output reg  [  1:0] el_kind,
    output reg  [  5:0] el_bits,
    input  wire         el_done,
    input  wire [ 31:0] el_value,
    input  wire         el_fail,
    input  wire         el_trunc,
    output reg          done,
    output wire         fail,
    output wire [  7:0] err,
    output wire [  8:0] word_end,
    output wire [ 63:0] word0,
    output wire [ 63:0] word2,
    output wire [ 63:0] word3,
    output wire [ 63:0] be0
);

  `include "nel_defs.vh"
  `include "nel_hdr_fields.vh"

  localparam KIND_U = 2'd0;
  localparam KIND_UE = 2'd1;
  localparam KIND_SE = 2'd2;
  localparam KIND_ALIGN = 2'd3;
  localparam TYPE_B = 2'd0;
  localparam TYPE_P = 2'd1;
  localparam TYPE_I = 2'd2;
  localparam OFFSET_LOW = 5'b10100;
  localparam OFFSET_HIGH = 5'b01100;

  localparam S_IDLE = 5'd0;
  localparam S_PRE_P = 5'd1;
  localparam S_OVERRIDE = 5'd2;
  localparam S_NREF0 = 5'd3;
  localparam S_NREF1 = 5'd4;
  localparam S_MOD_FLAG = 5'd5;
  localparam S_MOD_ENTRY = 5'd6;
  localparam S_POST_MOD = 5'd7;
  localparam S_MVD_L1 = 5'd8;
  localparam S_CABAC = 5'd9;
  localparam S_COL_L0 = 5'd10;
  localparam S_COL_IDX = 5'd11;
  localparam S_POST_COL = 5'd12;
  localparam S_PWT_WAIT = 5'd13;
  localparam S_MERGE = 5'd14;
  localparam S_QP = 5'd15;
  localparam S_CB = 5'd16;
  localparam S_CR = 5'd17;
  localparam S_POST_QP = 5'd18;
  localparam S_DBK_OVR = 5'd19;
  localparam S_DBK_DIS = 5'd20;
  localparam S_BETA = 5'd21;
  localparam S_TC = 5'd22;
  localparam S_LF = 5'd23;
  localparam S_POST_DBK = 5'd24;
  localparam S_ENTRY_WAIT = 5'd25;
  localparam S_EXT_LEN = 5'd28;
  localparam S_EXT_BYTE = 5'd29;
  localparam S_ALIGN = 5'd30;
  localparam S_END = 5'd31;

  reg [4:0] state_reg, state_next;
  reg fail_reg, fail_next;
  reg [7:0] err_reg, err_next;
  reg [6:0] qp_reg, qp_next;
  reg cabac_reg, cabac_next;
  reg [2:0] merge_reg, merge_next;
  reg [3:0] nref0_reg, nref0_next;
  reg [3:0] nref1_reg, nref1_next;
  reg mvd_l1_reg, mvd_l1_next;
  reg dbk_dis_reg, dbk_dis_next;
  reg [3:0] beta_reg, beta_next;
  reg [3:0] tc_reg, tc_next;
  reg lf_reg, lf_next;
  reg col_l0_reg, col_l0_next;
  reg [3:0] col_idx_reg, col_idx_next;
  reg [4:0] cb_reg, cb_next;
  reg [4:0] cr_reg, cr_next;
  reg mod0_reg, mod0_next;
  reg mod1_reg, mod1_next;
  reg pwt_reg, pwt_next;
  reg [2:0] ld_reg, ld_next;
  reg [2:0] cd_reg, cd_next;
  reg [8:0] bw_reg, bw_next;
  reg [4:0] idx_reg, idx_next;
  reg list_reg, list_next;
  reg [63:0] bytes_reg, bytes_next;
  reg [8:0] ext_reg, ext_next;
  reg [9:0] ent_idx_reg, ent_idx_next;
  reg [5:0] mod_bits_reg;
  reg curr_none_reg;
  reg [4:0] cb_low_reg, cb_low_next;
  reg [4:0] cb_high_reg, cb_high_next;
  reg [4:0] cr_low_reg, cr_low_next;
  reg [4:0] cr_high_reg, cr_high_next;

  // Parameter-set fields
  wire [3:0] bd_y = sps_fields[`SPSF_BD_Y];
  wire slice_b = (slice_type == TYPE_B);
  wire slice_i = (slice_type == TYPE_I);
  wire [3:0] nref_m1 = list_reg ? nref1_reg : nref0_reg;
  wire signed [31:0] sval = el_value;
  wire [3:0] bd_ext = bd_y - 4'd8;
  wire [7:0] qp_bd = {2'd0, bd_ext, 2'b0} + {3'd0, bd_ext, 1'b0};

  // Slice QP sum, exact whenever slice_qp_delta is within -100 to 100
  wire signed [8:0] qp_sum = $signed(
      {{2{pps_fields[25]}}, pps_fields[`PPSF_INIT_QP]}
  ) + $signed(
      el_value[8:0]
  );
  wire signed [8:0] qp_floor = -$signed({1'b0, qp_bd});

  // Bound the slice chroma offsets so that the sum with the PPS offset stays within -12 to 12. The bounds are
  // registered at the start, so the decoded offset meets only a 5-bit compare beside its own range check.
  wire [4:0] pps_cb = pps_fields[`PPSF_CB];
  wire [4:0] pps_cr = pps_fields[`PPSF_CR];
  wire signed [4:0] offset = el_value[4:0];
  wire signed [4:0] offset_low = (state_reg == S_CB) ? cb_low_reg : cr_low_reg;
  wire signed [4:0] offset_high = (state_reg == S_CB) ? cb_high_reg : cr_high_reg;
  wire offset_bad = (sval < -32'sd12) || (sval > 32'sd12) || (offset < offset_low) || (offset > offset_high);


  // Ceil(Log2(n)) for small counts
  function [5:0] ceil_log2;
    input [6:0] n;
    integer b;
    begin
      ceil_log2 = 6'd0;
      for (b = 0; b < 7; b = b + 1) begin
        if (((n - 7'd1) >> b) != 7'd0) begin
          ceil_log2 = b[5:0] + 6'd1;
        end
      end
    end
  endfunction

  assign pwt_slice_b = slice_b;
  assign pwt_nref_l0_m1 = nref0_reg;
  assign pwt_nref_l1_m1 = nref1_reg;
  assign pwt_addr = bw_reg;
  assign fail = fail_reg;
  assign err = err_reg;
  assign word_end = bw_reg;
  assign word0 = {1'b0, mvd_l1_reg, nref1_reg, nref0_reg, merge_reg, cabac_reg, qp_reg, 43'd0};
  assign word2 = {2'd0, col_l0_reg, lf_reg, tc_reg, beta_reg, dbk_dis_reg, 51'd0};
  assign word3 = {14'd0, col_idx_reg, cr_reg, cb_reg, 36'd0};
  assign be0 = {28'd0, 1'b0, cd_reg, 1'b0, ld_reg, pwt_reg, mod1_reg, mod0_reg, 25'd0};
  assign entry_present = pps_fields[`PPSF_TILES] || pps_fields[`PPSF_SYNC];

  // Fail the segment and skip the rest of its header
  task automatic fail_with;
    input [7:0] code;
    begin
      fail_next  = 1'b1;
      err_next   = code;
      state_next = S_END;
    end
  endtask

  always @(*) begin
    state_next   = state_reg;
    fail_next    = fail_reg;
    err_next     = err_reg;
    qp_next      = qp_reg;
    cabac_next   = cabac_reg;
    merge_next   = merge_reg;
    nref0_next   = nref0_reg;
    nref1_next   = nref1_reg;
    mvd_l1_next  = mvd_l1_reg;
    dbk_dis_next = dbk_dis_reg;
    beta_next    = beta_reg;
    tc_next      = tc_reg;
    lf_next      = lf_reg;
    col_l0_next  = col_l0_reg;
    col_idx_next = col_idx_reg;
    cb_next      = cb_reg;
    cr_next      = cr_reg;
    cb_low_next  = cb_low_reg;
    cb_high_next = cb_high_reg;
    cr_low_next  = cr_low_reg;
    cr_high_next = cr_high_reg;
    mod0_next    = mod0_reg;
    mod1_next    = mod1_reg;
    pwt_next     = pwt_reg;
    ld_next      = ld_reg;
    cd_next      = cd_reg;
    bw_next      = bw_reg;
    idx_next     = idx_reg;
    list_next    = list_reg;
    bytes_next   = bytes_reg;
    ext_next     = ext_reg;
    ent_idx_next = ent_idx_reg;
    el_valid     = 1'b0;
    el_kind      = KIND_U;
    el_bits      = 6'd1;
    pwt_start    = 1'b0;
    entry_start  = 1'b0;
    rec_en       = 1'b0;
    rec_addr     = bw_reg;
    rec_wdata    = 64'd0;
    done         = 1'b0;

    case (state_reg)
      S_IDLE: begin
        if (start) begin
          fail_next  = 1'b0;
          err_next   = `NEL_ERR_NONE;
          bw_next    = word_start;
          state_next = S_POST_DBK;
          if (!dependent) begin
            mod0_next    = 1'b0;
            mod1_next    = 1'b0;
            pwt_next     = 1'b0;
            ld_next      = 3'd0;
            cd_next      = 3'd0;
            nref0_next   = 4'd0;
            nref1_next   = 4'd0;
            mvd_l1_next  = 1'b0;
            cabac_next   = 1'b0;
            col_l0_next  = 1'b1;
            col_idx_next = 4'd0;
            merge_next   = 3'd5;
            cb_next      = 5'd0;
            cr_next      = 5'd0;
            cb_low_next  = pps_cb[4] ? (OFFSET_LOW - pps_cb) : OFFSET_LOW;
            cb_high_next = pps_cb[4] ? OFFSET_HIGH : (OFFSET_HIGH - pps_cb);
            cr_low_next  = pps_cr[4] ? (OFFSET_LOW - pps_cr) : OFFSET_LOW;
            cr_high_next = pps_cr[4] ? OFFSET_HIGH : (OFFSET_HIGH - pps_cr);
            dbk_dis_next = pps_fields[`PPSF_DBK_DIS];
            beta_next    = pps_fields[`PPSF_BETA];
            tc_next      = pps_fields[`PPSF_TC];
            lf_next      = pps_fields[`PPSF_LF_SLICES];
            state_next   = S_PRE_P;
          end
        end
      end

      // Reference indices
      S_PRE_P: begin
        nref0_next = pps_fields[`PPSF_REF_L0];
        nref1_next = slice_b ? pps_fields[`PPSF_REF_L1] : 4'd0;
        list_next = 1'b0;
        ent_idx_next = 10'd0;
        bytes_next = 64'd0;
        if (slice_i) begin
          nref0_next = 4'd0;
          state_next = S_QP;
        end else begin
          state_next = S_OVERRIDE;
        end
      end
      S_OVERRIDE: begin
        el_valid = 1'b1;
        if (el_done) begin
          state_next = el_value[0] ? S_NREF0 : S_POST_MOD;
          if (!el_value[0] && pps_fields[`PPSF_LISTS_MOD] && total_curr > 6'd1) begin
            state_next = S_MOD_FLAG;
          end
          if (!el_value[0] && curr_none_reg) begin
            fail_with(`NEL_ERR_HDR_SLICE);
          end
        end
      end
      S_NREF0, S_NREF1: begin
        el_valid = 1'b1;
        el_kind  = KIND_UE;
        if (el_done) begin
          if (el_value > 32'd14 || (curr_none_reg && (state_reg == S_NREF1 || !slice_b))) begin
            fail_with(`NEL_ERR_HDR_SLICE);
          end else if (state_reg == S_NREF0) begin
            nref0_next = el_value[3:0];
            state_next = slice_b ? S_NREF1 : ((pps_fields[`PPSF_LISTS_MOD] && total_curr > 6'd1) ? S_MOD_FLAG : S_POST_MOD);
          end else begin
            nref1_next = el_value[3:0];
            state_next = (pps_fields[`PPSF_LISTS_MOD] && total_curr > 6'd1) ? S_MOD_FLAG : S_POST_MOD;
          end
        end
      end

      // Reference list modification
      S_MOD_FLAG: begin
        el_valid = 1'b1;
        if (el_done) begin
          idx_next = 5'd0;
          if (list_reg) begin
            mod1_next = el_value[0];
          end else begin
            mod0_next = el_value[0];
          end
          if (el_value[0]) begin
            state_next = S_MOD_ENTRY;
          end else if (!list_reg && slice_b) begin
            list_next = 1'b1;
          end else begin
            state_next = S_POST_MOD;
          end
        end
      end
      S_MOD_ENTRY: begin
        el_valid = 1'b1;
        el_bits  = mod_bits_reg;
        if (el_done) begin
          bytes_next[8*ent_idx_reg[2:0]+:8] = el_value[7:0];
          idx_next = idx_reg + 5'd1;
          ent_idx_next = ent_idx_reg + 10'd1;
          if (ent_idx_reg[2:0] == 3'd7) begin
            rec_en = 1'b1;
            rec_addr = bw_reg;
            rec_wdata = bytes_reg;
            rec_wdata[8*ent_idx_reg[2:0]+:8] = el_value[7:0];
            bw_next = bw_reg + 9'd1;
            bytes_next = 64'd0;
          end
          if (idx_reg[3:0] == nref_m1) begin
            if (!list_reg && slice_b) begin
              list_next  = 1'b1;
              state_next = S_MOD_FLAG;
            end else begin
              state_next = S_POST_MOD;
            end
          end
        end
      end
      S_POST_MOD: begin
        if (ent_idx_reg[2:0] != 3'd0) begin
          rec_en       = 1'b1;
          rec_addr     = bw_reg;
          rec_wdata    = bytes_reg;
          bw_next      = bw_reg + 9'd1;
          ent_idx_next = 10'd0;
        end
        if (slice_b) begin
          state_next = S_MVD_L1;
        end else if (pps_fields[`PPSF_CABAC_INIT]) begin
          state_next = S_CABAC;
        end else begin
          state_next = S_POST_COL;
          if (tmvp) begin
            state_next = S_COL_IDX;
          end
        end
      end
      S_MVD_L1: begin
        el_valid = 1'b1;
        if (el_done) begin
          mvd_l1_next = el_value[0];
          state_next  = pps_fields[`PPSF_CABAC_INIT] ? S_CABAC : (tmvp ? S_COL_L0 : S_POST_COL);
        end
      end
      S_CABAC: begin
        el_valid = 1'b1;
        if (el_done) begin
          cabac_next = el_value[0];
          state_next = tmvp ? (slice_b ? S_COL_L0 : S_COL_IDX) : S_POST_COL;
        end
      end
      S_COL_L0: begin
        el_valid = 1'b1;
        if (el_done) begin
          col_l0_next = el_value[0];
          state_next  = S_COL_IDX;
        end
      end
      S_COL_IDX: begin
        el_valid = (col_l0_reg ? nref0_reg : nref1_reg) != 4'd0;
        el_kind  = KIND_UE;
        if (!el_valid) begin
          state_next = S_POST_COL;
        end
        if (el_valid && el_done) begin
          if (el_value > {28'd0, col_l0_reg ? nref0_reg : nref1_reg}) begin
            fail_with(`NEL_ERR_HDR_SLICE);
          end else begin
            col_idx_next = el_value[3:0];
            state_next   = S_POST_COL;
          end
        end
      end
      S_POST_COL: begin
        if ((pps_fields[`PPSF_WP] && slice_type == TYPE_P) || (pps_fields[`PPSF_WBP] && slice_b)) begin
          pwt_start  = 1'b1;
          pwt_next   = 1'b1;
          state_next = S_PWT_WAIT;
        end else begin
          state_next = S_MERGE;
        end
      end
      S_PWT_WAIT: begin
        if (pwt_done) begin
          bw_next = pwt_next_addr;
          ld_next = pwt_luma_denom;
          cd_next = pwt_chroma_denom;
          if (pwt_err != `NEL_ERR_NONE) begin
            fail_with(pwt_err);
          end else begin
            state_next = S_MERGE;
          end
        end
      end
      S_MERGE: begin
        el_valid = 1'b1;
        el_kind  = KIND_UE;
        if (el_done) begin
          if (el_value > 32'd4) begin
            fail_with(`NEL_ERR_HDR_SLICE);
          end else begin
            merge_next = 3'd5 - el_value[2:0];
            state_next = S_QP;
          end
        end
      end

      // QP, chroma offsets and deblocking
      S_QP: begin
        el_valid = 1'b1;
        el_kind  = KIND_SE;
        if (el_done) begin
          qp_next = pps_fields[`PPSF_INIT_QP] + el_value[6:0];
          if (sval < -32'sd100 || sval > 32'sd100 || qp_sum > 9'sd51 || qp_sum < qp_floor) begin
            fail_with(`NEL_ERR_HDR_SLICE);
          end else begin
            state_next = pps_fields[`PPSF_CHROMA_OFF] ? S_CB : S_POST_QP;
          end
        end
      end
      S_CB, S_CR: begin
        el_valid = 1'b1;
        el_kind  = KIND_SE;
        if (el_done) begin
          if (offset_bad) begin
            fail_with(`NEL_ERR_HDR_SLICE);
          end else if (state_reg == S_CB) begin
            cb_next    = el_value[4:0];
            state_next = S_CR;
          end else begin
            cr_next    = el_value[4:0];
            state_next = S_POST_QP;
          end
        end
      end
      S_POST_QP: begin
        state_next = pps_fields[`PPSF_DBK_OVERRIDE] ? S_DBK_OVR : S_LF;
      end
      S_DBK_OVR: begin
        el_valid = 1'b1;
        if (el_done) begin
          state_next = el_value[0] ? S_DBK_DIS : S_LF;
        end
      end
      S_DBK_DIS: begin
        el_valid = 1'b1;
        if (el_done) begin
          dbk_dis_next = el_value[0];
          state_next   = el_value[0] ? S_LF : S_BETA;
        end
      end
      S_BETA, S_TC: begin
        el_valid = 1'b1;
        el_kind  = KIND_SE;
        if (el_done) begin
          if (sval < -32'sd6 || sval > 32'sd6) begin
            fail_with(`NEL_ERR_HDR_SLICE);
          end else if (state_reg == S_BETA) begin
            beta_next  = el_value[3:0];
            state_next = S_TC;
          end else begin
            tc_next    = el_value[3:0];
            state_next = S_LF;
          end
        end
      end
      S_LF: begin
        el_valid = pps_fields[`PPSF_LF_SLICES] && (sao_luma || sao_chroma || !dbk_dis_reg);
        if (!el_valid) begin
          state_next = S_POST_DBK;
        end
        if (el_valid && el_done) begin
          lf_next    = el_value[0];
          state_next = S_POST_DBK;
        end
      end
      S_POST_DBK: begin
        entry_start = 1'b1;
        state_next  = S_ENTRY_WAIT;
      end
      S_ENTRY_WAIT: begin
        if (entry_done) begin
          if (entry_err != `NEL_ERR_NONE) begin
            fail_with(entry_err);
          end else begin
            state_next = S_EXT_LEN;
          end
        end
      end

      // Header extension and alignment
      S_EXT_LEN: begin
        el_valid = pps_fields[`PPSF_HDR_EXT];
        el_kind  = KIND_UE;
        if (!el_valid) begin
          state_next = S_ALIGN;
        end
        if (el_valid && el_done) begin
          if (el_value > 32'd256) begin
            fail_with(`NEL_ERR_HDR_SLICE);
          end else begin
            ext_next   = el_value[8:0];
            state_next = (el_value == 32'd0) ? S_ALIGN : S_EXT_BYTE;
          end
        end
      end
      S_EXT_BYTE: begin
        el_valid = 1'b1;
        el_bits  = 6'd8;
        if (el_done) begin
          ext_next = ext_reg - 9'd1;
          if (ext_reg == 9'd1) begin
            state_next = S_ALIGN;
          end
        end
      end
      S_ALIGN: begin
        el_valid = 1'b1;
        el_kind  = KIND_ALIGN;
        if (el_done) begin
          state_next = S_END;
        end
      end
      S_END: begin
        done       = 1'b1;
        state_next = S_IDLE;
      end
      default: state_next = S_IDLE;
    endcase

    // Stop on a bit reader failure
    if (el_valid && (el_fail || el_trunc)) begin
      fail_with(el_trunc ? `NEL_ERR_HDR_TRUNC : `NEL_ERR_HDR_SLICE);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg     <= S_IDLE;
      mod_bits_reg  <= 6'd0;
      curr_none_reg <= 1'b0;
      fail_reg      <= 1'b0;
      err_reg       <= 8'd0;
      qp_reg        <= 7'd0;
      cabac_reg     <= 1'b0;
      merge_reg     <= 3'd0;
      nref0_reg     <= 4'd0;
      nref1_reg     <= 4'd0;
      mvd_l1_reg    <= 1'b0;
      dbk_dis_reg   <= 1'b0;
      beta_reg      <= 4'd0;
      tc_reg        <= 4'd0;
      lf_reg        <= 1'b0;
      col_l0_reg    <= 1'b1;
      col_idx_reg   <= 4'd0;
      cb_reg        <= 5'd0;
      cr_reg        <= 5'd0;
      cb_low_reg    <= OFFSET_LOW;
      cb_high_reg   <= OFFSET_HIGH;
      cr_low_reg    <= OFFSET_LOW;
      cr_high_reg   <= OFFSET_HIGH;
      mod0_reg      <= 1'b0;
      mod1_reg      <= 1'b0;
      pwt_reg       <= 1'b0;
      ld_reg        <= 3'd0;
      cd_reg        <= 3'd0;
      bw_reg        <= 9'd0;
      idx_reg       <= 5'd0;
      list_reg      <= 1'b0;
      bytes_reg     <= 64'd0;
      ext_reg       <= 9'd0;
      ent_idx_reg   <= 10'd0;
    end else begin
      state_reg     <= state_next;
      mod_bits_reg  <= ceil_log2({1'b0, total_curr});
      curr_none_reg <= (total_curr == 6'd0);
      fail_reg      <= fail_next;
      err_reg       <= err_next;
      qp_reg        <= qp_next;
      cabac_reg     <= cabac_next;
      merge_reg     <= merge_next;
      nref0_reg     <= nref0_next;
      nref1_reg     <= nref1_next;
      mvd_l1_reg    <= mvd_l1_next;
      dbk_dis_reg   <= dbk_dis_next;
      beta_reg      <= beta_next;
      tc_reg        <= tc_next;
      lf_reg        <= lf_next;
      col_l0_reg    <= col_l0_next;
      col_idx_reg   <= col_idx_next;
      cb_reg        <= cb_next;
      cr_reg        <= cr_next;
      cb_low_reg    <= cb_low_next;
      cb_high_reg   <= cb_high_next;
      cr_low_reg    <= cr_low_next;
      cr_high_reg   <= cr_high_next;
      mod0_reg      <= mod0_next;
      mod1_reg      <= mod1_next;
      pwt_reg       <= pwt_next;
      ld_reg        <= ld_next;
      cd_reg        <= cd_next;
      bw_reg        <= bw_next;
      idx_reg       <= idx_next;
      list_reg      <= list_next;
      bytes_reg     <= bytes_next;
      ext_reg       <= ext_next;
      ent_idx_reg   <= ent_idx_next;
    end
  end

endmodule
