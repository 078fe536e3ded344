// Picture parameter set parser
module nel_hdr_pps #(
    parameter NUM_PPS = 64,
    parameter NUM_SPS = 16,
    parameter RAM_AW  = 13
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              start,
    output wire              busy,
    output reg               done,
    output reg  [       7:0] status,
    output wire              id_valid,
    output wire [       5:0] id,
    output wire              slot_clear,
    output reg               el_valid,
    output reg  [       1:0] el_kind,
    output reg  [       5:0] el_bits,
    input  wire              el_done,
    input  wire [      31:0] el_value,
    input  wire              el_fail,
    input  wire              el_trunc,
    output reg               ram_en,
    output reg               ram_we,
    output reg  [RAM_AW-1:0] ram_addr,
    output reg  [     127:0] ram_wdata,
    output wire [RAM_AW-1:0] pps_base,
    output reg               scl_start,
    input  wire              scl_done,
    input  wire [       7:0] scl_err
);

  `include "nel_defs.vh"
  `include "nel_hdr_fields.vh"

  localparam KIND_U = 2'd0;
  localparam KIND_UE = 2'd1;
  localparam KIND_SE = 2'd2;
  localparam MAX_COLS_M1 = 32'd19;
  localparam MAX_ROWS_M1 = 32'd21;
  localparam ROW_BASE = 180;

  localparam S_IDLE = 6'd0;
  localparam S_ID = 6'd1;
  localparam S_SPS_ID = 6'd2;
  localparam S_FLAGS0 = 6'd3;
  localparam S_REF_L0 = 6'd4;
  localparam S_REF_L1 = 6'd5;
  localparam S_INIT_QP = 6'd6;
  localparam S_FLAGS1 = 6'd7;
  localparam S_CUQPD_DEPTH = 6'd8;
  localparam S_CB = 6'd9;
  localparam S_CR = 6'd10;
  localparam S_FLAGS2 = 6'd11;
  localparam S_COLS = 6'd12;
  localparam S_ROWS = 6'd13;
  localparam S_UNIFORM = 6'd14;
  localparam S_COL_W = 6'd15;
  localparam S_ROW_H = 6'd16;
  localparam S_LF_TILES = 6'd17;
  localparam S_FLAGS3 = 6'd18;
  localparam S_DBK = 6'd19;
  localparam S_BETA = 6'd20;
  localparam S_TC = 6'd21;
  localparam S_SCL = 6'd22;
  localparam S_SCL_WAIT = 6'd23;
  localparam S_LISTS_MOD = 6'd24;
  localparam S_PML = 6'd25;
  localparam S_TAIL = 6'd26;
  localparam S_EXT = 6'd27;
  localparam S_WRITE = 6'd28;
  localparam S_END = 6'd29;
  localparam S_RANGE_TS = 6'd30;
  localparam S_RANGE_FLAGS = 6'd31;
  localparam S_RANGE_SAO = 6'd32;

  reg [5:0] state_reg, state_next;
  reg [127:0] fields_reg, fields_next;
  reg [383:0] tiles_reg, tiles_next;
  reg [7:0] status_reg, status_next;
  reg id_valid_reg, id_valid_next;
  reg slot_clear_reg, slot_clear_next;
  reg [5:0] id_reg, id_next;
  reg [4:0] loop_reg, loop_next;
  reg [1:0] word_reg, word_next;

  assign busy = (state_reg != S_IDLE);
  assign id_valid = id_valid_reg;
  // Clear the slot a cycle after its id is decoded, once id holds the new id and not the previous set's
  assign slot_clear = slot_clear_reg;
  assign id = id_reg;
  assign pps_base = ({{(RAM_AW - 6) {1'b0}}, id_reg} << 6) + ({{(RAM_AW - 6) {1'b0}}, id_reg} << 2);

  wire signed [31:0] sval = el_value;

  // Fail with a slot status
  task automatic fail;
    input [7:0] code;
    begin
      status_next = code;
      state_next  = S_END;
    end
  endtask

  always @(*) begin
    state_next      = state_reg;
    fields_next     = fields_reg;
    tiles_next      = tiles_reg;
    status_next     = status_reg;
    id_valid_next   = id_valid_reg;
    id_next         = id_reg;
    loop_next       = loop_reg;
    word_next       = word_reg;
    el_valid        = 1'b0;
    el_kind         = KIND_U;
    el_bits         = 6'd1;
    ram_en          = 1'b0;
    ram_we          = 1'b0;
    ram_addr        = pps_base;
    ram_wdata       = fields_reg;
    done            = 1'b0;
    status          = status_reg;
    slot_clear_next = 1'b0;
    scl_start       = 1'b0;

    case (state_reg)
      S_IDLE: begin
        if (start) begin
          fields_next   = 128'd0;
          tiles_next    = 384'd0;
          status_next   = `NEL_ERR_NONE;
          id_valid_next = 1'b0;
          state_next    = S_ID;
        end
      end

      S_ID: begin
        el_valid = 1'b1;
        el_kind  = KIND_UE;
        if (el_done) begin
          if (el_value >= NUM_PPS) begin
            fail(`NEL_ERR_HDR_PARAM);
          end else begin
            id_next         = el_value[5:0];
            id_valid_next   = 1'b1;
            slot_clear_next = 1'b1;
            state_next      = S_SPS_ID;
          end
        end
      end
      S_SPS_ID: begin
        el_valid = 1'b1;
        el_kind  = KIND_UE;
        if (el_done) begin
          if (el_value >= NUM_SPS) begin
            fail(`NEL_ERR_HDR_PARAM);
          end else begin
            fields_next[`PPSF_SPS_ID] = el_value[3:0];
            state_next = S_FLAGS0;
          end
        end
      end
      S_FLAGS0: begin
        el_valid = 1'b1;
        el_bits  = 6'd7;
        if (el_done) begin
          fields_next[`PPSF_DEP]        = el_value[6];
          fields_next[`PPSF_OUT_FLAG]   = el_value[5];
          fields_next[`PPSF_EXTRA]      = el_value[4:2];
          fields_next[`PPSF_SDH]        = el_value[1];
          fields_next[`PPSF_CABAC_INIT] = el_value[0];
          state_next                    = S_REF_L0;
        end
      end
      S_REF_L0, S_REF_L1: begin
        el_valid = 1'b1;
        el_kind  = KIND_UE;
        if (el_done) begin
          if (el_value > 32'd14) begin
            fail(`NEL_ERR_HDR_PARAM);
          end else if (state_reg == S_REF_L0) begin
            fields_next[`PPSF_REF_L0] = el_value[3:0];
            state_next = S_REF_L1;
          end else begin
            fields_next[`PPSF_REF_L1] = el_value[3:0];
            state_next = S_INIT_QP;
          end
        end
      end
      S_INIT_QP: begin
        el_valid = 1'b1;
        el_kind  = KIND_SE;
        if (el_done) begin
          if (sval < -32'sd50 || sval > 32'sd25) begin
            fail(`NEL_ERR_HDR_PARAM);
          end else begin
            fields_next[`PPSF_INIT_QP] = el_value[6:0] + 7'd26;
            state_next = S_FLAGS1;
          end
        end
      end
      S_FLAGS1: begin
        el_valid = 1'b1;
        el_bits  = 6'd3;
        if (el_done) begin
          fields_next[`PPSF_CIP]   = el_value[2];
          fields_next[`PPSF_TS]    = el_value[1];
          fields_next[`PPSF_CUQPD] = el_value[0];
          state_next = el_value[0] ? S_CUQPD_DEPTH : S_CB;
        end
      end
      S_CUQPD_DEPTH: begin
        el_valid = 1'b1;
        el_kind  = KIND_UE;
        if (el_done) begin
          if (el_value > 32'd3) begin
            fail(`NEL_ERR_HDR_PARAM);
          end else begin
            fields_next[`PPSF_CUQPD_DEPTH] = el_value[1:0];
            state_next = S_CB;
          end
        end
      end
      S_CB, S_CR: begin
        el_valid = 1'b1;
        el_kind  = KIND_SE;
        if (el_done) begin
          if (sval < -32'sd12 || sval > 32'sd12) begin
            fail(`NEL_ERR_HDR_PARAM);
          end else if (state_reg == S_CB) begin
            fields_next[`PPSF_CB] = el_value[4:0];
            state_next = S_CR;
          end else begin
            fields_next[`PPSF_CR] = el_value[4:0];
            state_next = S_FLAGS2;
          end
        end
      end
      S_FLAGS2: begin
        el_valid = 1'b1;
        el_bits  = 6'd6;
        if (el_done) begin
          fields_next[`PPSF_CHROMA_OFF] = el_value[5];
          fields_next[`PPSF_WP]         = el_value[4];
          fields_next[`PPSF_WBP]        = el_value[3];
          fields_next[`PPSF_TQB]        = el_value[2];
          fields_next[`PPSF_TILES]      = el_value[1];
          fields_next[`PPSF_SYNC]       = el_value[0];
          fields_next[`PPSF_UNIFORM]    = 1'b1;
          fields_next[`PPSF_LF_TILES]   = 1'b1;
          state_next                    = el_value[1] ? S_COLS : S_FLAGS3;

          // Main and Main 10 never enable tiles together with wavefronts
          if (el_value[1] && el_value[0]) begin
            fail(`NEL_ERR_HDR_UNSUP);
          end
        end
      end

      // Tiles
      S_COLS, S_ROWS: begin
        el_valid = 1'b1;
        el_kind  = KIND_UE;
        if (el_done) begin
          if (el_value > ((state_reg == S_COLS) ? MAX_COLS_M1 : MAX_ROWS_M1)) begin
            fail(`NEL_ERR_HDR_UNSUP);
          end else if (state_reg == S_COLS) begin
            fields_next[`PPSF_COLS] = el_value[4:0];
            state_next = S_ROWS;
          end else begin
            fields_next[`PPSF_ROWS] = el_value[4:0];
            state_next = S_UNIFORM;
          end
        end
      end
      S_UNIFORM: begin
        el_valid = 1'b1;
        if (el_done) begin
          fields_next[`PPSF_UNIFORM] = el_value[0];
          loop_next = 5'd0;
          if (el_value[0]) begin
            state_next = S_LF_TILES;
          end else if (fields_reg[`PPSF_COLS] != 5'd0) begin
            state_next = S_COL_W;
          end else if (fields_reg[`PPSF_ROWS] != 5'd0) begin
            state_next = S_ROW_H;
          end else begin
            state_next = S_LF_TILES;
          end
        end
      end
      S_COL_W, S_ROW_H: begin
        el_valid = 1'b1;
        el_kind  = KIND_UE;
        if (el_done) begin
          if (el_value > 32'd511) begin
            fail(`NEL_ERR_HDR_PARAM);
          end else begin
            loop_next = loop_reg + 5'd1;
            if (state_reg == S_COL_W) begin
              tiles_next[9*loop_reg+:9] = el_value[8:0];
              if (loop_reg + 5'd1 == fields_reg[`PPSF_COLS]) begin
                loop_next  = 5'd0;
                state_next = (fields_reg[`PPSF_ROWS] != 5'd0) ? S_ROW_H : S_LF_TILES;
              end
            end else begin
              tiles_next[ROW_BASE+9*loop_reg+:9] = el_value[8:0];
              if (loop_reg + 5'd1 == fields_reg[`PPSF_ROWS]) begin
                state_next = S_LF_TILES;
              end
            end
          end
        end
      end
      S_LF_TILES: begin
        el_valid = 1'b1;
        if (el_done) begin
          fields_next[`PPSF_LF_TILES] = el_value[0];
          state_next = S_FLAGS3;
        end
      end

      // Deblocking control
      S_FLAGS3: begin
        el_valid = 1'b1;
        el_bits  = 6'd2;
        if (el_done) begin
          fields_next[`PPSF_LF_SLICES] = el_value[1];
          state_next = el_value[0] ? S_DBK : S_SCL;
        end
      end
      S_DBK: begin
        el_valid = 1'b1;
        el_bits  = 6'd2;
        if (el_done) begin
          fields_next[`PPSF_DBK_OVERRIDE] = el_value[1];
          fields_next[`PPSF_DBK_DIS]      = el_value[0];
          state_next                      = el_value[0] ? S_SCL : S_BETA;
        end
      end
      S_BETA, S_TC: begin
        el_valid = 1'b1;
        el_kind  = KIND_SE;
        if (el_done) begin
          if (sval < -32'sd6 || sval > 32'sd6) begin
            fail(`NEL_ERR_HDR_PARAM);
          end else if (state_reg == S_BETA) begin
            fields_next[`PPSF_BETA] = el_value[3:0];
            state_next = S_TC;
          end else begin
            fields_next[`PPSF_TC] = el_value[3:0];
            state_next = S_SCL;
          end
        end
      end

      // Scaling lists
      S_SCL: begin
        el_valid = 1'b1;
        if (el_done) begin
          fields_next[`PPSF_SCL_DATA] = el_value[0];
          if (el_value[0]) begin
            scl_start  = 1'b1;
            state_next = S_SCL_WAIT;
          end else begin
            state_next = S_LISTS_MOD;
          end
        end
      end
      S_SCL_WAIT: begin
        if (scl_done) begin
          if (scl_err != `NEL_ERR_NONE) begin
            fail(scl_err);
          end else begin
            state_next = S_LISTS_MOD;
          end
        end
      end

      S_LISTS_MOD: begin
        el_valid = 1'b1;
        if (el_done) begin
          fields_next[`PPSF_LISTS_MOD] = el_value[0];
          state_next = S_PML;
        end
      end
      S_PML: begin
        el_valid = 1'b1;
        el_kind  = KIND_UE;
        if (el_done) begin
          if (el_value > 32'd4) begin
            fail(`NEL_ERR_HDR_PARAM);
          end else begin
            fields_next[`PPSF_PML] = el_value[2:0];
            state_next = S_TAIL;
          end
        end
      end
      S_TAIL: begin
        el_valid = 1'b1;
        el_bits  = 6'd2;
        if (el_done) begin
          fields_next[`PPSF_HDR_EXT] = el_value[1];
          state_next = el_value[0] ? S_EXT : S_WRITE;
          word_next = 2'd0;
        end
      end

      // Extensions; only the range extension is parsed
      S_EXT: begin
        el_valid = 1'b1;
        el_bits  = 6'd8;
        if (el_done) begin
          if (el_value[4]) begin
            fail(`NEL_ERR_HDR_UNSUP);
          end else if (!el_value[7]) begin
            state_next = S_WRITE;
          end else begin
            state_next = fields_reg[`PPSF_TS] ? S_RANGE_TS : S_RANGE_FLAGS;
          end
          word_next = 2'd0;
        end
      end

      // Keep the transform skip size and refuse the other range extension tools
      S_RANGE_TS: begin
        el_valid = 1'b1;
        el_kind  = KIND_UE;
        if (el_done) begin
          if (el_value > 32'd3) begin
            fail(`NEL_ERR_HDR_PARAM);
          end else begin
            fields_next[`PPSF_TS_MAX] = el_value[1:0];
            state_next = S_RANGE_FLAGS;
          end
        end
      end
      S_RANGE_FLAGS: begin
        el_valid = 1'b1;
        el_bits  = 6'd2;
        if (el_done) begin
          if (el_value[1:0] != 2'd0) begin
            fail(`NEL_ERR_HDR_UNSUP);
          end else begin
            loop_next  = 5'd0;
            state_next = S_RANGE_SAO;
          end
        end
      end
      S_RANGE_SAO: begin
        el_valid = 1'b1;
        el_kind  = KIND_UE;
        if (el_done) begin
          loop_next = loop_reg + 5'd1;
          if (el_value != 32'd0) begin
            fail(`NEL_ERR_HDR_UNSUP);
          end else if (loop_reg[0]) begin
            state_next = S_WRITE;
          end
        end
      end

      // Store the field word and the tile sizes
      S_WRITE: begin
        ram_en   = 1'b1;
        ram_we   = 1'b1;
        ram_addr = pps_base + {{(RAM_AW - 2) {1'b0}}, word_reg};
        case (word_reg)
          2'd0: ram_wdata = fields_reg;
          2'd1: ram_wdata = tiles_reg[127:0];
          2'd2: ram_wdata = tiles_reg[255:128];
          default: ram_wdata = tiles_reg[383:256];
        endcase
        word_next = word_reg + 2'd1;
        if (word_reg == 2'd3) begin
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
      fail(el_trunc ? `NEL_ERR_HDR_TRUNC : `NEL_ERR_HDR_PARAM);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg      <= S_IDLE;
      fields_reg     <= 128'd0;
      tiles_reg      <= 384'd0;
      status_reg     <= 8'd0;
      id_valid_reg   <= 1'b0;
      slot_clear_reg <= 1'b0;
      id_reg         <= 6'd0;
      loop_reg       <= 5'd0;
      word_reg       <= 2'd0;
    end else begin
      state_reg      <= state_next;
      fields_reg     <= fields_next;
      tiles_reg      <= tiles_next;
      status_reg     <= status_next;
      id_valid_reg   <= id_valid_next;
      slot_clear_reg <= slot_clear_next;
      id_reg         <= id_next;
      loop_reg       <= loop_next;
      word_reg       <= word_next;
    end
  end

endmodule
