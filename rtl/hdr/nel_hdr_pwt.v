// Prediction weight table parser
module nel_hdr_pwt (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        start,
    input  wire        slice_b,
    input  wire [ 3:0] nref_l0_m1,
    input  wire [ 3:0] nref_l1_m1,
    input  wire [ 8:0] word_addr,
    output wire        busy,
    output reg         done,
    output reg  [ 7:0] err,
    output wire [ 8:0] word_next_addr,
    output wire [ 2:0] luma_denom,
    output wire [ 2:0] chroma_denom,
    output reg         el_valid,
    output reg  [ 1:0] el_kind,
    output reg  [ 5:0] el_bits,
    input  wire        el_done,
    input  wire [31:0] el_value,
    input  wire        el_fail,
    input  wire        el_trunc,
    output reg         rec_en,
    output wire [ 8:0] rec_addr,
    output wire [63:0] rec_wdata
);

  `include "nel_defs.vh"

  localparam KIND_U = 2'd0;
  localparam KIND_UE = 2'd1;
  localparam KIND_SE = 2'd2;

  localparam S_IDLE = 4'd0;
  localparam S_LDENOM = 4'd1;
  localparam S_CDELTA = 4'd2;
  localparam S_LFLAGS = 4'd3;
  localparam S_CFLAGS = 4'd4;
  localparam S_ENTRY = 4'd5;
  localparam S_DLW = 4'd6;
  localparam S_LO = 4'd7;
  localparam S_DCW = 4'd8;
  localparam S_DCO = 4'd9;
  localparam S_WRITE = 4'd10;
  localparam S_DONE = 4'd11;
  localparam S_FAIL = 4'd12;

  reg [3:0] state_reg, state_next;
  reg [8:0] addr_reg, addr_next;
  reg [2:0] ld_reg, ld_next;
  reg [2:0] cd_reg, cd_next;
  reg list_reg, list_next;
  reg [3:0] idx_reg, idx_next;
  reg [14:0] lflags_reg, lflags_next;
  reg [14:0] cflags_reg, cflags_next;
  reg comp_reg, comp_next;
  reg [15:0] lw_reg, lw_next;
  reg [15:0] lo_reg, lo_next;
  reg [7:0] cw0_reg, cw0_next;
  reg [7:0] cw1_reg, cw1_next;
  reg signed [17:0] co0_reg, co0_next;
  reg signed [17:0] co1_reg, co1_next;
  reg [8:0] cw_full_reg, cw_full_next;
  reg [7:0] err_reg, err_next;

  assign busy = (state_reg != S_IDLE);
  assign word_next_addr = addr_reg;
  assign luma_denom = ld_reg;
  assign chroma_denom = cd_reg;
  assign rec_addr = addr_reg;
  assign rec_wdata = {offset_clip(co1_reg), offset_clip(co0_reg), cw1_reg, cw0_reg, lo_reg, lw_reg};

  wire signed [31:0] sval = el_value;
  wire [3:0] nref_m1 = list_reg ? nref_l1_m1 : nref_l0_m1;
  wire [5:0] flag_bits = {2'd0, nref_m1} + 6'd1;
  wire [15:0] lflags_pad = {lflags_reg, 1'b0};
  wire [15:0] cflags_pad = {cflags_reg, 1'b0};
  wire [3:0] flag_bit = 4'd15 - idx_reg;
  wire lflag = lflags_pad[flag_bit];
  wire cflag = cflags_pad[flag_bit];
  wire [8:0] cw_default = 9'd1 << cd_reg;
  wire [15:0] lw_default = 16'd1 << ld_reg;
  wire [3:0] cd_sum = {1'b0, ld_reg} + el_value[3:0];

  // Chroma offset of ITU-T H.265 7.4.7.3 for 8-bit offset precision
  wire signed [17:0] cw_scaled = $signed({{9{cw_full_reg[8]}}, cw_full_reg}) <<< (3'd7 - cd_reg);
  wire signed [17:0] co_raw = 18'sd128 + $signed(el_value[17:0]) - cw_scaled;

  // Clip the chroma offsets on their way to the table, because a clip after the element's sum
  // does not fit the element decode cycle
  function [7:0] offset_clip;
    input signed [17:0] raw;
    begin
      offset_clip = (raw < -18'sd128) ? 8'h80 : (raw > 18'sd127) ? 8'h7F : raw[7:0];
    end
  endfunction

  always @(*) begin
    state_next   = state_reg;
    addr_next    = addr_reg;
    ld_next      = ld_reg;
    cd_next      = cd_reg;
    list_next    = list_reg;
    idx_next     = idx_reg;
    lflags_next  = lflags_reg;
    cflags_next  = cflags_reg;
    comp_next    = comp_reg;
    lw_next      = lw_reg;
    lo_next      = lo_reg;
    cw0_next     = cw0_reg;
    cw1_next     = cw1_reg;
    co0_next     = co0_reg;
    co1_next     = co1_reg;
    cw_full_next = cw_full_reg;
    err_next     = err_reg;
    el_valid     = 1'b0;
    el_kind      = KIND_SE;
    el_bits      = 6'd1;
    rec_en       = 1'b0;
    done         = 1'b0;
    err          = err_reg;

    case (state_reg)
      S_IDLE: begin
        if (start) begin
          addr_next  = word_addr;
          list_next  = 1'b0;
          err_next   = `NEL_ERR_NONE;
          state_next = S_LDENOM;
        end
      end
      S_LDENOM: begin
        el_valid = 1'b1;
        el_kind  = KIND_UE;
        if (el_done) begin
          if (el_value > 32'd7) begin
            state_next = S_FAIL;
          end else begin
            ld_next    = el_value[2:0];
            state_next = S_CDELTA;
          end
        end
      end
      S_CDELTA: begin
        el_valid = 1'b1;
        if (el_done) begin
          if (sval < -32'sd7 || sval > 32'sd7 || cd_sum[3]) begin
            state_next = S_FAIL;
          end else begin
            cd_next    = cd_sum[2:0];
            state_next = S_LFLAGS;
          end
        end
      end

      // Flags of every reference index, one element per list
      S_LFLAGS, S_CFLAGS: begin
        el_valid = 1'b1;
        el_kind  = KIND_U;
        el_bits  = flag_bits;
        if (el_done) begin
          if (state_reg == S_LFLAGS) begin
            lflags_next = el_value[14:0] << (6'd15 - flag_bits);
            state_next  = S_CFLAGS;
          end else begin
            cflags_next = el_value[14:0] << (6'd15 - flag_bits);
            idx_next    = 4'd0;
            state_next  = S_ENTRY;
          end
        end
      end

      // Weights and offsets of one reference index
      S_ENTRY: begin
        lw_next   = lw_default;
        lo_next   = 16'd0;
        cw0_next  = cw_default[7:0];
        cw1_next  = cw_default[7:0];
        co0_next  = 18'sd0;
        co1_next  = 18'sd0;
        comp_next = 1'b0;
        if (lflag) begin
          state_next = S_DLW;
        end else if (cflag) begin
          state_next = S_DCW;
        end else begin
          state_next = S_WRITE;
        end
      end
      S_DLW: begin
        el_valid = 1'b1;
        if (el_done) begin
          if (sval < -32'sd128 || sval > 32'sd127) begin
            state_next = S_FAIL;
          end else begin
            lw_next    = lw_default + el_value[15:0];
            state_next = S_LO;
          end
        end
      end
      S_LO: begin
        el_valid = 1'b1;
        if (el_done) begin
          if (sval < -32'sd128 || sval > 32'sd127) begin
            state_next = S_FAIL;
          end else begin
            lo_next    = el_value[15:0];
            state_next = cflag ? S_DCW : S_WRITE;
          end
        end
      end
      S_DCW: begin
        el_valid = 1'b1;
        if (el_done) begin
          if (sval < -32'sd128 || sval > 32'sd127) begin
            state_next = S_FAIL;
          end else begin
            cw_full_next = cw_default + el_value[8:0];
            if (comp_reg) begin
              cw1_next = cw_default[7:0] + el_value[7:0];
            end else begin
              cw0_next = cw_default[7:0] + el_value[7:0];
            end
            state_next = S_DCO;
          end
        end
      end
      S_DCO: begin
        el_valid = 1'b1;
        if (el_done) begin
          if (sval < -32'sd512 || sval > 32'sd511) begin
            state_next = S_FAIL;
          end else begin
            if (comp_reg) begin
              co1_next   = co_raw;
              state_next = S_WRITE;
            end else begin
              co0_next   = co_raw;
              comp_next  = 1'b1;
              state_next = S_DCW;
            end
          end
        end
      end
      S_WRITE: begin
        rec_en    = 1'b1;
        addr_next = addr_reg + 9'd1;
        idx_next  = idx_reg + 4'd1;
        if (idx_reg == nref_m1) begin
          if (slice_b && !list_reg) begin
            list_next  = 1'b1;
            state_next = S_LFLAGS;
          end else begin
            state_next = S_DONE;
          end
        end else begin
          state_next = S_ENTRY;
        end
      end
      S_DONE: begin
        done       = 1'b1;
        state_next = S_IDLE;
      end
      S_FAIL: begin
        done       = 1'b1;
        err        = (err_reg == `NEL_ERR_NONE) ? `NEL_ERR_HDR_SLICE : err_reg;
        state_next = S_IDLE;
      end
      default: state_next = S_IDLE;
    endcase

    // Stop on a bit reader failure
    if (el_valid && (el_fail || el_trunc)) begin
      err_next   = el_trunc ? `NEL_ERR_HDR_TRUNC : `NEL_ERR_HDR_SLICE;
      state_next = S_FAIL;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg   <= S_IDLE;
      addr_reg    <= 9'd0;
      ld_reg      <= 3'd0;
      cd_reg      <= 3'd0;
      list_reg    <= 1'b0;
      idx_reg     <= 4'd0;
      lflags_reg  <= 15'd0;
      cflags_reg  <= 15'd0;
      comp_reg    <= 1'b0;
      lw_reg      <= 16'd0;
      lo_reg      <= 16'd0;
      cw0_reg     <= 8'd0;
      cw1_reg     <= 8'd0;
      co0_reg     <= 18'sd0;
      co1_reg     <= 18'sd0;
      cw_full_reg <= 9'd0;
      err_reg     <= 8'd0;
    end else begin
      state_reg   <= state_next;
      addr_reg    <= addr_next;
      ld_reg      <= ld_next;
      cd_reg      <= cd_next;
      list_reg    <= list_next;
      idx_reg     <= idx_next;
      lflags_reg  <= lflags_next;
      cflags_reg  <= cflags_next;
      comp_reg    <= comp_next;
      lw_reg      <= lw_next;
      lo_reg      <= lo_next;
      cw0_reg     <= cw0_next;
      cw1_reg     <= cw1_next;
      co0_reg     <= co0_next;
      co1_reg     <= co1_next;
      cw_full_reg <= cw_full_next;
      err_reg     <= err_next;
    end
  end

endmodule
