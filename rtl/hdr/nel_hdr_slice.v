// Slice segment header parser
module nel_hdr_slice (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         start,
    input  wire [  5:0] nal_type,
    input  wire [  2:0] tid,
    input  wire         first_in_au,
    input  wire         indep_seen,
    input  wire         indep_bad,
    output reg          pps_ready,
    output wire [  5:0] pps_id,
    output wire         first_flag,
    input  wire         go,
    input  wire         go_bad,
    input  wire         go_abort,
    // The slice header needs only some of the parameter-set fields
    // verilator lint_off UNUSEDSIGNAL
    input  wire [127:0] sps_fields,
    input  wire [127:0] pps_fields,
    // verilator lint_on UNUSEDSIGNAL
    input  wire [ 17:0] pic_size,
    input  wire [  4:0] addr_bits,
    output wire         poc_start,
    output wire [ 15:0] poc_lsb,
    output reg          poc_commit,
    output reg          rps_start,
    output wire         rps_load,
    output wire [  6:0] rps_idx,
    output wire [  6:0] rps_num,
    input  wire         rps_done,
    input  wire [  7:0] rps_err,
    output reg          tail_start,
    output wire         tail_dependent,
    output wire [  1:0] tail_slice_type,
    output wire         tail_sao_luma,
    output wire         tail_sao_chroma,
    output wire         tail_tmvp,
    output wire [  5:0] tail_total_curr,
    output wire [  8:0] tail_word_start,
    input  wire         tail_done,
    input  wire         tail_fail,
    input  wire [  7:0] tail_err,
    input  wire [  8:0] tail_word_end,
    input  wire [ 63:0] tail_word0,
    input  wire [ 63:0] tail_word2,
    input  wire [ 63:0] tail_word3,
    input  wire [ 63:0] tail_be0,
    output reg          lt_start,
    output reg          pocs_init,
    output reg          pocs_st_start,
    output reg          pocs_lt_start,
    output reg          pocs_flush,
    input  wire         pocs_done,
    input  wire [  8:0] pocs_word_next,
    input  wire [ 24:0] pocs_counts,
    input  wire [  5:0] pocs_total_curr,
    input  wire         lt_done,
    input  wire [  7:0] lt_err,
    output wire [ 15:0] slice_lsb,
    output reg          el_valid,
    output reg  [  1:0] el_kind,
    output reg  [  5:0] el_bits,
    input  wire         el_done,
    input  wire [ 31:0] el_value,
    input  wire         el_fail,
    input  wire         el_trunc,
    output reg          done,
    output wire         bad,
    output wire         abort,
    output wire [  7:0] err,
    output wire [ 63:0] word0,
    output wire [ 63:0] word2,
    output wire [ 63:0] word3,
    output wire [ 63:0] be0,
    output wire [  7:0] be_words,
    output wire [ 17:0] seg_addr
);

  `include "nel_defs.vh"
  `include "nel_hdr_fields.vh"

  localparam KIND_U = 2'd0;
  localparam KIND_UE = 2'd1;
  localparam BE_BASE = 9'd384;

  localparam S_IDLE = 6'd0;
  localparam S_FIRST = 6'd1;
  localparam S_NO_OUT = 6'd2;
  localparam S_PPS_ID = 6'd3;
  localparam S_WAIT_GO = 6'd4;
  localparam S_DEP = 6'd5;
  localparam S_ADDR = 6'd6;
  localparam S_EXTRA = 6'd7;
  localparam S_TYPE = 6'd8;
  localparam S_OUT_FLAG = 6'd9;
  localparam S_POC_LSB = 6'd10;
  localparam S_ST_FLAG = 6'd11;
  localparam S_ST_IDX = 6'd12;
  localparam S_RPS_WAIT = 6'd13;
  localparam S_ST_EMIT = 6'd14;
  localparam S_LT_WAIT = 6'd15;
  localparam S_LT_EMIT = 6'd25;
  localparam S_TMVP = 6'd26;
  localparam S_SAO = 6'd27;
  localparam S_TAIL = 6'd16;
  localparam S_END = 6'd53;
  localparam S_POST_RPS = 6'd54;

  // Address of a header that failed before slice_segment_address
  localparam [17:0] ADDR_UNKNOWN = 18'h3FFFF;

  reg [5:0] state_reg, state_next;
  reg first_reg, first_next;
  reg [5:0] pps_id_reg, pps_id_next;
  reg pps_over_reg, pps_over_next;
  reg [5:0] type_nal_reg, type_nal_next;
  reg [2:0] tid_reg, tid_next;
  reg bad_reg, bad_next;
  reg abort_reg, abort_next;
  reg [7:0] err_reg, err_next;
  reg dep_reg, dep_next;
  reg [17:0] addr_reg, addr_next;
  reg [17:0] slice_addr_reg, slice_addr_next;
  reg [1:0] type_reg, type_next;
  reg sao_l_reg, sao_l_next;
  reg sao_c_reg, sao_c_next;
  reg poc_start_comb;
  reg tmvp_reg, tmvp_next;
  reg [8:0] bw_reg, bw_next;
  reg [15:0] lsb_reg, lsb_next;
  reg commit_reg, commit_next;
  reg poc_start_reg;
  reg [5:0] st_bits_reg;
  reg first_au_reg, first_au_next;

  // Parameter-set fields
  wire dep_enabled = pps_fields[`PPSF_DEP];
  wire [2:0] extra_bits = pps_fields[`PPSF_EXTRA];
  wire [4:0] log2_poc = sps_fields[`SPSF_LOG2_POC];
  wire [6:0] num_st = sps_fields[`SPSF_NUM_ST];
  wire lt_present = sps_fields[`SPSF_LT_PRESENT];
  wire idr = (type_nal_reg == 6'd19) || (type_nal_reg == 6'd20);
  wire irap = (type_nal_reg >= 6'd16) && (type_nal_reg <= 6'd23);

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

  assign pps_id = pps_id_reg;
  assign poc_start = poc_start_reg;
  assign first_flag = first_reg;
  assign poc_lsb = lsb_reg;
  assign rps_load = (state_reg == S_ST_IDX) || (state_reg == S_ST_FLAG && el_value[0]);
  assign rps_idx = (state_reg == S_ST_IDX) ? el_value[6:0] : (state_reg == S_ST_FLAG && el_value[0]) ? 7'd0 : num_st;
  assign rps_num = num_st;
  assign tail_dependent = dep_reg;
  assign tail_slice_type = type_reg;
  assign tail_sao_luma = sao_l_reg;
  assign tail_sao_chroma = sao_c_reg;
  assign tail_tmvp = tmvp_reg;
  assign tail_total_curr = pocs_total_curr;
  assign tail_word_start = dep_reg ? bw_reg : pocs_word_next;
  assign bad = bad_reg;
  assign abort = abort_reg;
  assign err = err_reg;
  assign word0 = tail_word0 | {21'd0, sao_c_reg, sao_l_reg, type_reg, dep_reg, addr_reg, 20'd0};
  assign word2 = tail_word2 | {13'd0, tmvp_reg, 50'd0};
  assign word3 = tail_word3 | {46'd0, slice_addr_reg};
  assign be0 = tail_be0 | {39'd0, pocs_counts};
  assign be_words = bw_reg[7:0] - BE_BASE[7:0];
  assign seg_addr = addr_reg;

  assign slice_lsb = lsb_reg;


  // Fail the segment and skip the rest of its header
  task automatic fail;
    input [7:0] code;
    begin
      bad_next   = 1'b1;
      err_next   = code;
      state_next = S_END;
    end
  endtask



  always @(*) begin
    state_next      = state_reg;
    first_next      = first_reg;
    pps_id_next     = pps_id_reg;
    pps_over_next   = pps_over_reg;
    type_nal_next   = type_nal_reg;
    tid_next        = tid_reg;
    bad_next        = bad_reg;
    abort_next      = abort_reg;
    err_next        = err_reg;
    dep_next        = dep_reg;
    addr_next       = addr_reg;
    slice_addr_next = slice_addr_reg;
    type_next       = type_reg;
    sao_l_next      = sao_l_reg;
    sao_c_next      = sao_c_reg;
    tmvp_next       = tmvp_reg;
    bw_next         = bw_reg;
    lsb_next        = lsb_reg;
    commit_next     = poc_start_reg;
    first_au_next   = first_au_reg;
    el_valid        = 1'b0;
    el_kind         = KIND_U;
    el_bits         = 6'd1;
    pps_ready       = 1'b0;
    poc_commit      = commit_reg;
    poc_start_comb  = 1'b0;
    rps_start       = 1'b0;
    tail_start      = 1'b0;
    lt_start        = 1'b0;
    pocs_init       = 1'b0;
    pocs_st_start   = 1'b0;
    pocs_lt_start   = 1'b0;
    pocs_flush      = 1'b0;
    done            = 1'b0;

    case (state_reg)
      S_IDLE: begin
        if (start) begin
          type_nal_next = nal_type;
          first_au_next = first_in_au;
          tid_next      = tid;
          bad_next      = 1'b0;
          abort_next    = 1'b0;
          err_next      = `NEL_ERR_NONE;
          addr_next     = ADDR_UNKNOWN;
          dep_next      = 1'b0;
          state_next    = S_FIRST;
        end
      end

      // Segment identity
      S_FIRST: begin
        el_valid = 1'b1;
        if (el_done) begin
          first_next = el_value[0];
          addr_next  = el_value[0] ? 18'd0 : ADDR_UNKNOWN;
          state_next = irap ? S_NO_OUT : S_PPS_ID;
        end
      end
      S_NO_OUT: begin
        el_valid = 1'b1;
        if (el_done) begin
          state_next = S_PPS_ID;
        end
      end
      S_PPS_ID: begin
        el_valid = 1'b1;
        el_kind  = KIND_UE;
        if (el_done) begin
          pps_over_next = (el_value > 32'd63);
          if (el_value > 32'd63) begin
            pps_id_next = 6'd63;
            state_next  = S_WAIT_GO;
          end else begin
            pps_id_next = el_value[5:0];
            state_next  = S_WAIT_GO;
          end
        end
      end
      S_WAIT_GO: begin
        pps_ready = 1'b1;
        if (go_abort) begin
          abort_next = 1'b1;
          state_next = S_END;
        end else if (go_bad || (go && pps_over_reg)) begin
          // Fail an id above 63 only on the job's answer, so that a second picture is
          // still caught and the job sees the header end where it waits for it
          fail(`NEL_ERR_HDR_SLICE);
        end else if (go) begin
          dep_next   = 1'b0;
          state_next = first_reg ? S_EXTRA : (dep_enabled ? S_DEP : S_ADDR);
          if (first_reg && extra_bits == 3'd0) begin
            state_next = S_TYPE;
          end
        end
      end
      S_DEP: begin
        el_valid = 1'b1;
        if (el_done) begin
          dep_next   = el_value[0];
          state_next = S_ADDR;
        end
      end
      S_ADDR: begin
        el_valid = (addr_bits != 5'd0);
        el_bits  = {1'b0, addr_bits};
        if (!el_valid || el_done) begin
          addr_next = el_valid ? el_value[17:0] : 18'd0;
          if (el_valid && el_value >= {14'd0, pic_size}) begin
            fail(`NEL_ERR_HDR_SLICE);
          end else if (dep_reg) begin
            if (!indep_seen || indep_bad) begin
              fail(`NEL_ERR_HDR_SLICE);
            end else begin
              tail_start = 1'b1;
              state_next = S_TAIL;
            end
          end else begin
            state_next = (extra_bits != 3'd0) ? S_EXTRA : S_TYPE;
          end
        end
      end
      S_EXTRA: begin
        el_valid = 1'b1;
        el_bits  = {3'd0, extra_bits};
        if (el_done) begin
          state_next = S_TYPE;
        end
      end

      // Independent segment fields
      S_TYPE: begin
        el_valid = 1'b1;
        el_kind  = KIND_UE;
        if (el_done) begin
          slice_addr_next = addr_reg;
          pocs_init       = 1'b1;
          bw_next         = BE_BASE;
          tmvp_next       = 1'b0;
          sao_l_next      = 1'b0;
          sao_c_next      = 1'b0;
          if (el_value > 32'd2) begin
            fail(`NEL_ERR_HDR_SLICE);
          end else begin
            type_next  = el_value[1:0];
            state_next = pps_fields[`PPSF_OUT_FLAG] ? S_OUT_FLAG : (idr ? S_SAO : S_POC_LSB);
          end
          if (idr && !pps_fields[`PPSF_OUT_FLAG]) begin
            lsb_next    = 16'd0;
            poc_start_comb = first_au_reg;
          end
        end
      end
      S_OUT_FLAG: begin
        el_valid = 1'b1;
        if (el_done) begin
          state_next = idr ? S_SAO : S_POC_LSB;
          if (idr) begin
            lsb_next    = 16'd0;
            poc_start_comb = first_au_reg;
          end
        end
      end

      // Picture order count and short-term set
      S_POC_LSB: begin
        el_valid = 1'b1;
        el_bits  = {1'b0, log2_poc};
        if (el_done) begin
          lsb_next    = el_value[15:0];
          poc_start_comb = first_au_reg;
          state_next  = S_ST_FLAG;
        end
      end
      S_ST_FLAG: begin
        el_valid = 1'b1;
        if (el_done) begin
          if (el_value[0] && num_st == 7'd0) begin
            fail(`NEL_ERR_HDR_SLICE);
          end else if (el_value[0] && num_st > 7'd1) begin
            state_next = S_ST_IDX;
          end else begin
            rps_start  = 1'b1;
            state_next = S_RPS_WAIT;
          end
        end
      end
      S_ST_IDX: begin
        el_valid = 1'b1;
        el_bits  = st_bits_reg;
        if (el_done) begin
          if (el_value >= {25'd0, num_st}) begin
            fail(`NEL_ERR_HDR_SLICE);
          end else begin
            rps_start  = 1'b1;
            state_next = S_RPS_WAIT;
          end
        end
      end
      S_RPS_WAIT: begin
        if (rps_done) begin
          if (rps_err != `NEL_ERR_NONE) begin
            fail((rps_err == `NEL_ERR_HDR_TRUNC) ? rps_err : `NEL_ERR_HDR_SLICE);
          end else begin
            pocs_st_start = 1'b1;
            state_next    = S_ST_EMIT;
          end
        end
      end
      S_ST_EMIT: begin
        if (pocs_done) begin
          state_next = S_POST_RPS;
        end
      end
      S_POST_RPS: begin
        if (!lt_present) begin
          state_next = sps_fields[`SPSF_TMVP] ? S_TMVP : S_SAO;
        end else begin
          lt_start   = 1'b1;
          state_next = S_LT_WAIT;
        end
      end

      // Long-term pictures
      S_LT_WAIT: begin
        if (lt_done) begin
          if (lt_err != `NEL_ERR_NONE) begin
            fail(lt_err);
          end else begin
            pocs_lt_start = 1'b1;
            state_next    = S_LT_EMIT;
          end
        end
      end
      S_LT_EMIT: begin
        if (pocs_done) begin
          state_next = sps_fields[`SPSF_TMVP] ? S_TMVP : S_SAO;
        end
      end
      S_TMVP: begin
        el_valid = 1'b1;
        if (el_done) begin
          tmvp_next  = el_value[0];
          state_next = S_SAO;
        end
      end

      // SAO and reference indices
      S_SAO: begin
        pocs_flush = 1'b1;
        el_valid = sps_fields[`SPSF_SAO];
        el_bits = 6'd2;
        if (!sps_fields[`SPSF_SAO]) begin
          tail_start = 1'b1;
          state_next = S_TAIL;
        end
        if (el_valid && el_done) begin
          sao_l_next = el_value[1];
          sao_c_next = el_value[0];
          tail_start = 1'b1;
          state_next = S_TAIL;
        end
      end
      S_TAIL: begin
        if (tail_done) begin
          bw_next    = tail_word_end;
          state_next = S_END;
          if (tail_fail) begin
            fail(tail_err);
          end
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
      fail(el_trunc ? `NEL_ERR_HDR_TRUNC : `NEL_ERR_HDR_SLICE);
    end
  end

  // Register the POC start and a field width
  always @(posedge clk) begin
    if (!rst_n) begin
      poc_start_reg <= 1'b0;
      st_bits_reg   <= 6'd0;
    end else begin
      poc_start_reg <= poc_start_comb;
      st_bits_reg   <= ceil_log2(num_st);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg      <= S_IDLE;
      first_reg      <= 1'b0;
      pps_id_reg     <= 6'd0;
      pps_over_reg   <= 1'b0;
      type_nal_reg   <= 6'd0;
      tid_reg        <= 3'd0;
      bad_reg        <= 1'b0;
      abort_reg      <= 1'b0;
      err_reg        <= 8'd0;
      dep_reg        <= 1'b0;
      addr_reg       <= 18'd0;
      slice_addr_reg <= 18'd0;
      type_reg       <= 2'd0;
      sao_l_reg      <= 1'b0;
      sao_c_reg      <= 1'b0;
      tmvp_reg       <= 1'b0;
      bw_reg         <= BE_BASE;
      lsb_reg        <= 16'd0;
      commit_reg     <= 1'b0;
      first_au_reg   <= 1'b0;
    end else begin
      state_reg      <= state_next;
      first_reg      <= first_next;
      pps_id_reg     <= pps_id_next;
      pps_over_reg   <= pps_over_next;
      type_nal_reg   <= type_nal_next;
      tid_reg        <= tid_next;
      bad_reg        <= bad_next;
      abort_reg      <= abort_next;
      err_reg        <= err_next;
      dep_reg        <= dep_next;
      addr_reg       <= addr_next;
      slice_addr_reg <= slice_addr_next;
      type_reg       <= type_next;
      sao_l_reg      <= sao_l_next;
      sao_c_reg      <= sao_c_next;
      tmvp_reg       <= tmvp_next;
      bw_reg         <= bw_next;
      lsb_reg        <= lsb_next;
      commit_reg     <= commit_next;
      first_au_reg   <= first_au_next;
    end
  end

endmodule
