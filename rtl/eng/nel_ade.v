// Arithmetic decoder
`include "nel_defs.vh"

module nel_ade (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  abort,
    input  wire [ `NEL_OP_W-1:0] op,
    input  wire [`NEL_CTX_W-1:0] op_ctx,
    input  wire [           2:0] op_n,
    input  wire [           6:0] op_state,
    input  wire                  op_align,
    input  wire                  cand_align,
    input  wire                  hold,
    input  wire                  stop,
    input  wire [           2:0] byp_used,
    input  wire [          31:0] fd_win,
    input  wire [           5:0] fd_bits,
    input  wire [           5:0] fd_left,
    input  wire [           2:0] fd_off,
    input  wire                  fd_seg,
    input  wire                  fd_prev,
    output wire [           4:0] fd_take,
    output wire                  fd_cross,
    output wire                  fire,
    output wire                  fault_bin,
    output wire                  bin,
    output wire [           3:0] byp_bits,
    output wire [           2:0] byp_n,
    output wire [          15:0] raw,
    output wire [           6:0] st_new,
    output wire                  wait_bits,
    output wire                  err,
    output wire [           7:0] err_code
);

  localparam RANGE_W = 9;
  localparam MULT_W = 13;
  localparam NUM_MULT = 16;
  localparam [RANGE_W-1:0] RANGE_INIT = 9'd510;
  localparam [RANGE_W-1:0] RANGE_ALIGN = 9'd256;
  localparam [5:0] REG_NEED = 6'd6;
  localparam [5:0] INIT_NEED = 6'd9;
  localparam [4:0] DRAIN_MAX = 5'd16;

  reg     [RANGE_W-1:0] range_reg;
  reg     [RANGE_W-1:0] range_next;
  reg     [RANGE_W-1:0] offset_reg;
  reg     [RANGE_W-1:0] offset_next;
  reg     [ MULT_W-1:0] mult_reg      [1:NUM_MULT-1];
  reg                   mult_ok_reg;
  reg                   mult_ok_next;
  reg                   armed_reg;
  reg                   armed_next;
  reg                   err_reg;
  reg                   drain_reg;
  reg                   drain_next;
  reg                   err_next;
  reg     [        7:0] err_code_reg;
  reg     [        7:0] err_code_next;

  reg                   go;
  reg                   wait_now;
  reg                   drain;
  reg                   fault;
  reg     [        7:0] fault_code;
  reg     [        4:0] take;
  reg                   cross_now;
  reg                   range_change;
  integer               m;

  // Derive both next states
  function [5:0] trans_lps;
    input [5:0] p;
    begin
      // Transitions from ITU-T H.265 (04/2013), Table 9-47
      case (p)
        6'd0: trans_lps = 6'd0;
        6'd1: trans_lps = 6'd0;
        6'd2: trans_lps = 6'd1;
        6'd3: trans_lps = 6'd2;
        6'd4: trans_lps = 6'd2;
        6'd5: trans_lps = 6'd4;
        6'd6: trans_lps = 6'd4;
        6'd7: trans_lps = 6'd5;
        6'd8: trans_lps = 6'd6;
        6'd9: trans_lps = 6'd7;
        6'd10: trans_lps = 6'd8;
        6'd11: trans_lps = 6'd9;
        6'd12: trans_lps = 6'd9;
        6'd13: trans_lps = 6'd11;
        6'd14: trans_lps = 6'd11;
        6'd15: trans_lps = 6'd12;
        6'd16: trans_lps = 6'd13;
        6'd17: trans_lps = 6'd13;
        6'd18: trans_lps = 6'd15;
        6'd19: trans_lps = 6'd15;
        6'd20: trans_lps = 6'd16;
        6'd21: trans_lps = 6'd16;
        6'd22: trans_lps = 6'd18;
        6'd23: trans_lps = 6'd18;
        6'd24: trans_lps = 6'd19;
        6'd25: trans_lps = 6'd19;
        6'd26: trans_lps = 6'd21;
        6'd27: trans_lps = 6'd21;
        6'd28: trans_lps = 6'd22;
        6'd29: trans_lps = 6'd22;
        6'd30: trans_lps = 6'd23;
        6'd31: trans_lps = 6'd24;
        6'd32: trans_lps = 6'd24;
        6'd33: trans_lps = 6'd25;
        6'd34: trans_lps = 6'd26;
        6'd35: trans_lps = 6'd26;
        6'd36: trans_lps = 6'd27;
        6'd37: trans_lps = 6'd27;
        6'd38: trans_lps = 6'd28;
        6'd39: trans_lps = 6'd29;
        6'd40: trans_lps = 6'd29;
        6'd41: trans_lps = 6'd30;
        6'd42: trans_lps = 6'd30;
        6'd43: trans_lps = 6'd30;
        6'd44: trans_lps = 6'd31;
        6'd45: trans_lps = 6'd32;
        6'd46: trans_lps = 6'd32;
        6'd47: trans_lps = 6'd33;
        6'd48: trans_lps = 6'd33;
        6'd49: trans_lps = 6'd33;
        6'd50: trans_lps = 6'd34;
        6'd51: trans_lps = 6'd34;
        6'd52: trans_lps = 6'd35;
        6'd53: trans_lps = 6'd35;
        6'd54: trans_lps = 6'd35;
        6'd55: trans_lps = 6'd36;
        6'd56: trans_lps = 6'd36;
        6'd57: trans_lps = 6'd36;
        6'd58: trans_lps = 6'd37;
        6'd59: trans_lps = 6'd37;
        6'd60: trans_lps = 6'd37;
        6'd61: trans_lps = 6'd38;
        6'd62: trans_lps = 6'd38;
        default: trans_lps = 6'd63;
      endcase
    end
  endfunction

  wire [ 5:0] pstate = op_state[5:0];
  wire        val_mps = op_state[6];

  wire [ 6:0] st_mps = {val_mps, (pstate < 6'd62) ? pstate + 6'd1 : pstate};
  wire [ 6:0] st_lps = {(pstate == 6'd0) ? !val_mps : val_mps, trans_lps(pstate)};

  // Look up the LPS row of the registered state
  wire [31:0] op_row;

  nel_ade_lps u_row (
      .pstate(pstate),
      .row   (op_row)
  );

  // Decode a regular bin
  localparam NUM_QUARTER = 4;
  localparam SUM_W = RANGE_W + 1;

  reg [7:0] rlps;
  reg [2:0] lps_shift;
  reg [RANGE_W-1:0] rmps;
  reg reg_lps;
  reg [RANGE_W-1:0] quarter_rmps[0:NUM_QUARTER-1];
  reg [NUM_QUARTER-1:0] quarter_lps;
  reg [RANGE_W-1:0] quarter_base[0:NUM_QUARTER-1];
  reg [RANGE_W-1:0] lps_base;
  reg [SUM_W-1:0] cmp_add;
  reg [SUM_W-1:0] cmp_sub;
  reg [SUM_W-1:0] cmp_row;
  reg [SUM_W-1:0] cmp_half;
  // The carry out of the sign bit is dropped
  /* verilator lint_off UNUSEDSIGNAL */
  reg [SUM_W-1:0] cmp_major;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [SUM_W-1:0] cmp_carry;
  reg [SUM_W-1:0] cmp_sum;
  integer q;

  // Resolve all four quarters before the range selects one
  always @* begin
    for (q = 0; q < NUM_QUARTER; q = q + 1) begin
      quarter_rmps[q] = range_reg - {1'b0, op_row[8*q+:8]};

      // Test offset + rLPS - range for sign with one carry-save level and one carry chain
      cmp_add = {1'b0, offset_reg};
      cmp_sub = ~{1'b0, range_reg};
      cmp_row = {2'b00, op_row[8*q+:8]};
      cmp_half = cmp_add ^ cmp_sub ^ cmp_row;
      cmp_major = (cmp_add & cmp_sub) | (cmp_add & cmp_row) | (cmp_sub & cmp_row);
      cmp_carry = {cmp_major[SUM_W-2:0], 1'b1};
      cmp_sum = cmp_half + cmp_carry;
      quarter_lps[q] = !cmp_sum[SUM_W-1];
      quarter_base[q] = cmp_sum[RANGE_W-1:0];
    end
  end

  always @* begin
    rlps    = op_row[8*range_reg[7:6]+:8];
    rmps    = quarter_rmps[range_reg[7:6]];
    reg_lps = quarter_lps[range_reg[7:6]];
    lps_base = quarter_base[range_reg[7:6]];
    if (rlps[7]) lps_shift = 3'd1;
    else if (rlps[6]) lps_shift = 3'd2;
    else if (rlps[5]) lps_shift = 3'd3;
    else if (rlps[4]) lps_shift = 3'd4;
    else if (rlps[3]) lps_shift = 3'd5;
    else lps_shift = 3'd6;
  end

  wire               mps_shift = !rmps[8];
  wire [RANGE_W-1:0] lps_fill = {3'b000, fd_win[31:26]} >> (3'd6 - lps_shift);
  wire [RANGE_W-1:0] lps_range = {1'b0, rlps} << lps_shift;
  wire [RANGE_W-1:0] lps_offset = (lps_base << lps_shift) | lps_fill;
  wire [RANGE_W-1:0] mps_range = mps_shift ? {rmps[7:0], 1'b0} : rmps;
  wire [RANGE_W-1:0] mps_offset = mps_shift ? {offset_reg[7:0], fd_win[31]} : offset_reg;
  wire [        2:0] reg_shift = reg_lps ? lps_shift : {2'b00, mps_shift};
  wire               reg_bin = reg_lps ? !val_mps : val_mps;

  assign st_new = reg_lps ? st_lps : st_mps;

  // Decode a terminate bin
  wire [RANGE_W-1:0] trm_range = range_reg - 9'd2;
  wire trm_bin = (offset_reg >= trm_range);
  wire trm_shift = !trm_range[8];
  wire [RANGE_W-1:0] trm_range_norm = trm_shift ? {trm_range[7:0], 1'b0} : trm_range;
  wire [RANGE_W-1:0] trm_offset_norm = trm_shift ? {offset_reg[7:0], fd_win[31]} : offset_reg;

  // Compare against range multiples for up to four bypass bins. Each comparison is split
  // at the four window bits, so the register part settles while the window is selected.
  localparam NIBBLE_W = MULT_W - RANGE_W;

  wire [  MULT_W-1:0] byp_value = {offset_reg, fd_win[31:28]};
  wire [NIBBLE_W-1:0] byp_nibble = fd_win[31:28];
  reg  [  MULT_W-1:0] byp_diff                                [0:NUM_MULT-1];
  reg  [NUM_MULT-1:1] byp_ge;
  reg  [NUM_MULT-1:1] high_gt;
  reg  [NUM_MULT-1:1] high_eq;
  reg  [NUM_MULT-1:1] low_ge;
  reg  [ RANGE_W-1:0] high_rem                                [1:NUM_MULT-1];
  reg  [ RANGE_W-1:0] high_rem_borrow                         [1:NUM_MULT-1];
  reg  [NIBBLE_W-1:0] low_rem                                 [1:NUM_MULT-1];

  always @* begin
    byp_diff[0] = byp_value;
    for (m = 1; m < NUM_MULT; m = m + 1) begin
      high_gt[m] = (offset_reg > mult_reg[m][MULT_W-1:NIBBLE_W]);
      high_eq[m] = (offset_reg == mult_reg[m][MULT_W-1:NIBBLE_W]);
      high_rem[m] = offset_reg - mult_reg[m][MULT_W-1:NIBBLE_W];
      high_rem_borrow[m] = offset_reg + ~mult_reg[m][MULT_W-1:NIBBLE_W];
      low_ge[m] = (byp_nibble >= mult_reg[m][NIBBLE_W-1:0]);
      low_rem[m] = byp_nibble - mult_reg[m][NIBBLE_W-1:0];
      byp_ge[m] = high_gt[m] || (high_eq[m] && low_ge[m]);
      byp_diff[m] = {low_ge[m] ? high_rem[m] : high_rem_borrow[m], low_rem[m]};
    end
  end

  // Decode the search q3..q0 as one-hot codes of its first two, three and four steps.
  // Each code is a product of the comparisons on its own search path, so no step waits
  // for the one before.
  localparam NUM_HOT2 = 4;
  localparam NUM_HOT3 = 8;

  reg     [NUM_HOT2-1:0] byp_hot2;
  reg     [NUM_HOT3-1:0] byp_hot3;
  reg     [NUM_MULT-1:0] byp_hot4;
  reg                    step3;
  reg                    step2;
  reg                    step1;
  reg                    step0;
  integer                k;

  always @* begin
    for (k = 0; k < NUM_MULT; k = k + 1) begin
      step3 = (byp_ge[8] == k[3]);
      step2 = (byp_ge[{k[3], 3'b100}] == k[2]);
      step1 = (byp_ge[{k[3:2], 2'b10}] == k[1]);
      step0 = (byp_ge[{k[3:1], 1'b1}] == k[0]);
      byp_hot2[k[3:2]] = step3 && step2;
      byp_hot3[k[3:1]] = step3 && step2 && step1;
      byp_hot4[k] = step3 && step2 && step1 && step0;
    end
  end

  wire q3 = byp_ge[8];
  wire q2 = byp_hot2[1] || byp_hot2[3];
  wire q1 = |(byp_hot3 & 8'hAA);
  wire q0 = |(byp_hot4 & 16'hAAAA);

  // Only the remainder bits below range are kept from each selection
  /* verilator lint_off UNUSEDSIGNAL */
  reg [MULT_W-1:0] rem_sel1;
  reg [MULT_W-1:0] rem_sel2;
  reg [MULT_W-1:0] rem_sel3;
  reg [MULT_W-1:0] rem_sel4;
  /* verilator lint_on UNUSEDSIGNAL */
  integer j;

  always @* begin
    rem_sel1 = q3 ? byp_diff[8] : byp_diff[0];
    rem_sel2 = {MULT_W{1'b0}};
    rem_sel3 = {MULT_W{1'b0}};
    rem_sel4 = {MULT_W{1'b0}};
    for (j = 0; j < NUM_HOT2; j = j + 1) begin
      rem_sel2 = rem_sel2 | ({MULT_W{byp_hot2[j]}} & byp_diff[4*j]);
    end
    for (j = 0; j < NUM_HOT3; j = j + 1) begin
      rem_sel3 = rem_sel3 | ({MULT_W{byp_hot3[j]}} & byp_diff[2*j]);
    end
    for (j = 0; j < NUM_MULT; j = j + 1) begin
      rem_sel4 = rem_sel4 | ({MULT_W{byp_hot4[j]}} & byp_diff[j]);
    end
  end

  // Mark an aligned bypass operation and the edges that load the multiples of 256
  wire align_byp = op_align && (op == `NEL_OP_BYP);
  wire mult_align = cand_align || align_byp;
  wire range_align = (range_reg == RANGE_ALIGN);
  wire byp_wide = mult_ok_reg || align_byp;

  // Take one bypass bin while the multiples catch up with a new range, for both values
  // of the window bit, which arrives late
  function [RANGE_W:0] one_step;
    input [RANGE_W:0] value;
    input [RANGE_W-1:0] range;
    reg ge;
    begin
      ge = (value >= {1'b0, range});
      one_step = {ge, ge ? value[RANGE_W-1:0] - range : value[RANGE_W-1:0]};
    end
  endfunction

  wire [RANGE_W:0] one_zero = one_step({offset_reg, 1'b0}, range_reg);
  wire [RANGE_W:0] one_one = one_step({offset_reg, 1'b1}, range_reg);
  wire [RANGE_W:0] one_pick = fd_win[31] ? one_one : one_zero;
  wire one_bin = one_pick[RANGE_W];
  wire [RANGE_W-1:0] one_rem = one_pick[RANGE_W-1:0];

  reg [2:0] byp_avail;
  reg [RANGE_W-1:0] byp_offset[1:4];

  always @* begin
    byp_avail = byp_wide ? 3'd4 : 3'd1;
    if (op_n < byp_avail) byp_avail = op_n;
    if (fd_bits < {3'b000, byp_avail}) byp_avail = fd_bits[2:0];
    if (!byp_wide) begin
      byp_offset[1] = one_rem;
      byp_offset[2] = one_rem;
      byp_offset[3] = one_rem;
      byp_offset[4] = one_rem;
    end else begin
      byp_offset[1] = rem_sel1[11:3];
      byp_offset[2] = rem_sel2[10:2];
      byp_offset[3] = rem_sel3[9:1];
      byp_offset[4] = rem_sel4[RANGE_W-1:0];
    end
  end

  assign byp_bits = byp_wide ? {q3, q2, q1, q0} : {one_bin, 3'b000};
  assign byp_n = byp_avail;

  // Read raw bits right aligned
  wire [4:0] raw_bits = {1'b0, op_ctx[3:0]} + 5'd1;
  assign raw = fd_win[31:16] >> (5'd16 - raw_bits);

  // Check the landing after a terminate bin of 1
  wire [ 2:0] pad = 3'd0 - fd_off;
  wire [ 7:0] pad_mask = ~(8'hFF >> pad);
  wire        pad_zero = ((fd_win[31:24] & pad_mask) == 8'h00);
  wire        stop_one = fd_prev;
  wire        left_is_pad = (fd_left == {3'b000, pad});
  wire [ 4:0] drain_bits = (fd_bits >= {1'b0, DRAIN_MAX}) ? DRAIN_MAX : fd_bits[4:0];
  wire [31:0] drain_mask = ~(32'hFFFFFFFF >> drain_bits);
  wire        drain_zero = ((fd_win & drain_mask) == 32'h0);

  // Check the shift of both outcomes against the bits left
  wire        lps_over = ({3'b000, lps_shift} > fd_left);
  wire        mps_over = ({5'b00000, mps_shift} > fd_left);
  wire        reg_over = reg_lps ? lps_over : mps_over;

  // Decide whether the operation completes
  always @* begin
    go           = 1'b0;
    wait_now     = 1'b0;
    drain        = 1'b0;
    fault        = 1'b0;
    fault_code   = `NEL_ERR_NONE;
    take         = 5'd0;
    cross_now    = 1'b0;
    range_change = 1'b0;
    case (op)
      `NEL_OP_REG: begin
        take = {2'b00, reg_shift};
        range_change = 1'b1;
        if (fd_left < REG_NEED) begin
          if (reg_over) begin
            fault      = 1'b1;
            fault_code = `NEL_ERR_OVERRUN;
          end else begin
            go = 1'b1;
          end
        end else if (fd_bits < REG_NEED) begin
          wait_now = 1'b1;
        end else begin
          go = 1'b1;
        end
      end
      `NEL_OP_BYP: begin
        if (align_byp && offset_reg[RANGE_W-1]) begin
          fault      = 1'b1;
          fault_code = `NEL_ERR_ALIGN_OFFSET;
        end else if (fd_bits == 6'd0) begin
          if (fd_left == 6'd0) begin
            fault      = 1'b1;
            fault_code = `NEL_ERR_OVERRUN;
          end else begin
            wait_now = 1'b1;
          end
        end else begin
          go = 1'b1;
        end
      end
      `NEL_OP_TRM: begin
        if (!trm_bin) begin
          take = {4'b0000, trm_shift};
          range_change = 1'b1;
          if (trm_shift && (fd_bits == 6'd0)) begin
            if (fd_left == 6'd0) begin
              fault      = 1'b1;
              fault_code = `NEL_ERR_OVERRUN;
            end else begin
              wait_now = 1'b1;
            end
          end else begin
            go = 1'b1;
          end
        end else if (op_ctx == `NEL_TRM_PCM) begin
          take = {2'b00, pad};
          if (stop_one && pad_zero) begin
            go = 1'b1;
          end else begin
            fault      = 1'b1;
            fault_code = `NEL_ERR_PCM_ALIGN;
          end
        end else if (op_ctx == `NEL_TRM_SUBSET) begin
          take = {2'b00, pad};
          cross_now = 1'b1;
          if (stop_one && pad_zero && left_is_pad && !fd_seg) begin
            go = 1'b1;
          end else begin
            fault      = 1'b1;
            fault_code = `NEL_ERR_EARLY_END;
          end
        end else begin
          // End of segment: only zero bytes may follow up to the segment end
          if (!stop_one && !drain_reg) begin
            fault      = 1'b1;
            fault_code = `NEL_ERR_EARLY_END;
          end else if (left_is_pad) begin
            take = {2'b00, pad};
            cross_now = 1'b1;
            if (pad_zero && fd_seg) begin
              go = 1'b1;
            end else begin
              fault      = 1'b1;
              fault_code = `NEL_ERR_EARLY_END;
            end
          end else if (fd_bits == 6'd0) begin
            wait_now = 1'b1;
          end else if (drain_zero) begin
            take  = drain_bits;
            drain = 1'b1;
          end else begin
            fault      = 1'b1;
            fault_code = `NEL_ERR_EARLY_END;
          end
        end
      end
      `NEL_OP_RAW: begin
        take = raw_bits;
        if (fd_left < {1'b0, raw_bits}) begin
          fault      = 1'b1;
          fault_code = `NEL_ERR_OVERRUN;
        end else if (fd_bits < {1'b0, raw_bits}) begin
          wait_now = 1'b1;
        end else begin
          go = 1'b1;
        end
      end
      `NEL_OP_INIT, `NEL_OP_AINIT: begin
        take = INIT_NEED[4:0];
        range_change = 1'b1;
        if (fd_left < INIT_NEED) begin
          fault      = 1'b1;
          fault_code = `NEL_ERR_OVERRUN;
        end else if (fd_bits < INIT_NEED) begin
          wait_now = 1'b1;
        end else begin
          go = !hold;
        end
      end
      default: begin
        go = !hold;
      end
    endcase
  end

  // Fire only NONE operations while the sequencer stops the bins
  assign fire = go && !err_reg && !(stop && (op != `NEL_OP_NONE));

  // Add the bypass count last, because it arrives from the owners after the decision.
  // The take of the case is zero for a bypass operation.
  wire       byp_fire = fire && (op == `NEL_OP_BYP);
  wire [4:0] fixed_take = (fire || (drain && !err_reg)) ? take : 5'd0;

  assign fd_take = fixed_take | {2'b00, byp_used & {3{byp_fire}}};
  assign fd_cross = fire && cross_now;

  // Flag a terminate bin of 1 that fails its landing or alignment check. Its value was
  // decoded, so it is counted, unlike a bin that needs bits past the substream.
  assign fault_bin = fault && !err_reg && (op == `NEL_OP_TRM) && trm_bin;
  assign bin = (op == `NEL_OP_TRM) ? trm_bin : reg_bin;
  assign wait_bits = (wait_now || drain) && !err_reg;
  assign err = err_reg;
  assign err_code = err_code_reg;

  // Keep the multiples valid only where they match the next range. Near an aligned
  // operation they hold 256, which matches a range that stays at 256 or one that the
  // aligned operation sets.
  wire mult_ok_fire = mult_align ? (align_byp || (range_align && !range_change)) : !range_change;
  wire mult_ok_hold = !mult_align || range_align;

  // Update range, offset and errors
  reg [RANGE_W-1:0] offset_fixed;
  reg [RANGE_W-1:0] offset_used[1:4];

  always @* begin
    range_next    = range_reg;
    offset_fixed  = offset_reg;
    armed_next    = armed_reg;
    err_next      = err_reg;
    err_code_next = err_code_reg;
    mult_ok_next  = fire ? mult_ok_fire : mult_ok_hold;
    drain_next    = (drain_reg || drain) && !fire;
    if (fire) begin
      case (op)
        `NEL_OP_REG: begin
          range_next   = reg_lps ? lps_range : mps_range;
          offset_fixed = reg_lps ? lps_offset : mps_offset;
        end
        `NEL_OP_BYP: begin
          if (align_byp) range_next = RANGE_ALIGN;
        end
        `NEL_OP_TRM: begin
          if (!trm_bin) begin
            range_next   = trm_range_norm;
            offset_fixed = trm_offset_norm;
          end
        end
        `NEL_OP_INIT, `NEL_OP_AINIT: begin
          range_next   = RANGE_INIT;
          offset_fixed = fd_win[31:23];
          armed_next   = 1'b1;
        end
        default: begin
        end
      endcase
    end
    if (fault && !err_reg) begin
      err_next      = 1'b1;
      err_code_next = fault_code;
    end
    if (abort) begin
      drain_next    = 1'b0;
      armed_next    = 1'b0;
      err_next      = 1'b0;
      err_code_next = `NEL_ERR_NONE;
    end
  end

  // Select the bypass remainder by the used count last
  always @* begin
    offset_used[1] = byp_fire ? byp_offset[1] : offset_fixed;
    offset_used[2] = byp_fire ? byp_offset[2] : offset_fixed;
    offset_used[3] = byp_fire ? byp_offset[3] : offset_fixed;
    offset_used[4] = byp_fire ? byp_offset[4] : offset_fixed;
    case (byp_used)
      3'd1: offset_next = offset_used[1];
      3'd2: offset_next = offset_used[2];
      3'd3: offset_next = offset_used[3];
      default: offset_next = offset_used[4];
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      range_reg    <= RANGE_INIT;
      offset_reg   <= {RANGE_W{1'b0}};
      mult_ok_reg  <= 1'b0;
      drain_reg    <= 1'b0;
      armed_reg    <= 1'b0;
      err_reg      <= 1'b0;
      err_code_reg <= `NEL_ERR_NONE;
    end else begin
      range_reg    <= range_next;
      offset_reg   <= offset_next;
      mult_ok_reg  <= mult_ok_next;
      drain_reg    <= drain_next;
      armed_reg    <= armed_next;
      err_reg      <= err_next;
      err_code_reg <= err_code_next;
    end
  end

  // Prepare range multiples one cycle behind the range, or those of 256 for an aligned operation
  always @(posedge clk) begin
    for (m = 1; m < NUM_MULT; m = m + 1) begin
      mult_reg[m] <= mult_align ? {1'b0, m[3:0], 8'h00} : range_reg * m[3:0];
    end
  end

endmodule
