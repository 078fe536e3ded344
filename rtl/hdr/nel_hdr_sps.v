// Sequence parameter set parser
module nel_hdr_sps #(
    parameter MAX_PIC_WIDTH  = 8192,
    parameter MAX_PIC_HEIGHT = 4320,
    parameter NUM_SPS        = 16,
    parameter RAM_AW         = 12
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              start,
    output wire              busy,
    output reg               done,
    output reg  [       7:0] status,
    output wire              id_valid,
    output wire [       3:0] id,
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
    output wire [RAM_AW-1:0] sps_base,
    output reg               scl_start,
    output wire              scl_defaults,
    input  wire              scl_done,
    input  wire [       7:0] scl_err,
    output reg               rps_start,
    output wire [       6:0] rps_idx,
    output wire [       6:0] rps_num,
    input  wire              rps_done,
    input  wire [       7:0] rps_err,
    output reg               lt_start,
    output wire [       4:0] log2_poc,
    input  wire              lt_done,
    input  wire [       7:0] lt_err,
    input  wire [       5:0] lt_num,
    output reg               ptl_start,
    output wire [       2:0] ptl_sub_layers_m1,
    input  wire              ptl_done,
    input  wire [       7:0] ptl_err,
    output reg               vui_start,
    output wire [       2:0] vui_sub_layers_m1,
    input  wire              vui_done,
    input  wire [       7:0] vui_err
);

  `include "nel_defs.vh"
  `include "nel_hdr_fields.vh"

  localparam KIND_U = 2'd0;
  localparam KIND_UE = 2'd1;

  // SPS range extension flags within their 9-bit element
  localparam RANGE_ROTATION = 8;
  localparam RANGE_CONTEXT = 7;
  localparam RANGE_IMPLICIT = 6;
  localparam RANGE_EXPLICIT = 5;
  localparam RANGE_EXTENDED = 4;
  localparam RANGE_SMOOTHING = 3;
  localparam RANGE_HIGH_OFFSETS = 2;
  localparam RANGE_RICE = 1;
  localparam RANGE_ALIGNMENT = 0;

  localparam S_IDLE = 6'd0;
  localparam S_HEAD = 6'd1;
  localparam S_PTL_WAIT = 6'd2;
  localparam S_SEPARATE = 6'd3;
  localparam S_RANGE = 6'd4;
  localparam S_ID = 6'd6;
  localparam S_CHROMA = 6'd7;
  localparam S_WIDTH = 6'd8;
  localparam S_HEIGHT = 6'd9;
  localparam S_CONF = 6'd10;
  localparam S_CONF_OFF = 6'd11;
  localparam S_BD_Y = 6'd12;
  localparam S_BD_C = 6'd13;
  localparam S_POC = 6'd14;
  localparam S_ORDER_FLAG = 6'd15;
  localparam S_ORDER = 6'd16;
  localparam S_MIN_CB = 6'd17;
  localparam S_DIFF_CB = 6'd18;
  localparam S_MIN_TB = 6'd19;
  localparam S_DIFF_TB = 6'd20;
  localparam S_DEPTH_INTER = 6'd21;
  localparam S_DEPTH_INTRA = 6'd22;
  localparam S_CHECK = 6'd23;
  localparam S_SCL_EN = 6'd24;
  localparam S_SCL_DATA = 6'd25;
  localparam S_SCL_WAIT = 6'd26;
  localparam S_TOOLS = 6'd27;
  localparam S_PCM_BD = 6'd28;
  localparam S_PCM_MIN = 6'd29;
  localparam S_PCM_DIFF = 6'd30;
  localparam S_PCM_LF = 6'd31;
  localparam S_NUM_ST = 6'd32;
  localparam S_RPS_WAIT = 6'd33;
  localparam S_LT_FLAG = 6'd34;
  localparam S_LT_WAIT = 6'd35;
  localparam S_TMVP = 6'd39;
  localparam S_VUI_FLAG = 6'd40;
  localparam S_VUI_WAIT = 6'd41;
  localparam S_EXT_FLAG = 6'd42;
  localparam S_EXT = 6'd43;
  localparam S_WRITE = 6'd44;
  localparam S_END = 6'd45;
  localparam S_RPS_START = 6'd46;

  reg [5:0] state_reg, state_next;
  reg [127:0] fields_reg, fields_next;
  reg [7:0] status_reg, status_next;
  reg id_valid_reg, id_valid_next;
  reg slot_clear_reg, slot_clear_next;
  reg [3:0] id_reg, id_next;
  reg [2:0] sub_reg, sub_next;
  reg [2:0] cnt_reg, cnt_next;
  reg [1:0] part_reg, part_next;
  reg [6:0] loop_reg, loop_next;
  reg [31:0] width_reg, width_next;
  reg [31:0] height_reg, height_next;

  assign busy = (state_reg != S_IDLE);
  assign id_valid = id_valid_reg;
  // Clear the slot a cycle after its id is decoded, once id holds the new id and not the previous set's
  assign slot_clear = slot_clear_reg;
  assign id = id_reg;
  assign sps_base = ({{(RAM_AW - 4) {1'b0}}, id_reg} << 7) + ({{(RAM_AW - 4) {1'b0}}, id_reg} << 6) +
      ({{(RAM_AW - 4) {1'b0}}, id_reg} << 4) + ({{(RAM_AW - 4) {1'b0}}, id_reg} << 3);
  assign scl_defaults = !el_value[0];
  assign rps_idx = loop_reg;
  assign rps_num = fields_reg[`SPSF_NUM_ST];
  assign vui_sub_layers_m1 = sub_reg;
  assign ptl_sub_layers_m1 = el_value[3:1];
  assign log2_poc = fields_reg[`SPSF_LOG2_POC];

  // Derived sizes
  wire [ 2:0] min_cb = fields_reg[`SPSF_LOG2_MIN_CB];
  wire [ 2:0] ctb = fields_reg[`SPSF_LOG2_CTB];
  wire [ 2:0] min_tb = fields_reg[`SPSF_LOG2_MIN_TB];
  wire [ 2:0] ctb_cap = (ctb > 3'd5) ? 3'd5 : ctb;
  wire [31:0] cb_mask = (32'd1 << min_cb) - 32'd1;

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
    status_next     = status_reg;
    id_valid_next   = id_valid_reg;
    id_next         = id_reg;
    sub_next        = sub_reg;
    cnt_next        = cnt_reg;
    part_next       = part_reg;
    loop_next       = loop_reg;
    width_next      = width_reg;
    height_next     = height_reg;
    el_valid        = 1'b0;
    el_kind         = KIND_U;
    el_bits         = 6'd1;
    ram_en          = 1'b0;
    ram_we          = 1'b0;
    ram_addr        = sps_base;
    ram_wdata       = fields_reg;
    done            = 1'b0;
    status          = status_reg;
    slot_clear_next = 1'b0;
    scl_start       = 1'b0;
    rps_start       = 1'b0;
    vui_start       = 1'b0;
    ptl_start       = 1'b0;
    lt_start        = 1'b0;

    case (state_reg)
      S_IDLE: begin
        if (start) begin
          fields_next   = 128'd0;
          status_next   = `NEL_ERR_NONE;
          id_valid_next = 1'b0;
          state_next    = S_HEAD;
        end
      end

      // Profile, tier and level
      S_HEAD: begin
        el_valid = 1'b1;
        el_bits  = 6'd8;
        if (el_done) begin
          sub_next = el_value[3:1];
          if (el_value[3:1] == 3'd7) begin
            fail(`NEL_ERR_HDR_PARAM);
          end else begin
            ptl_start  = 1'b1;
            state_next = S_PTL_WAIT;
          end
        end
      end
      S_PTL_WAIT: begin
        if (ptl_done) begin
          if (ptl_err != `NEL_ERR_NONE) begin
            fail(ptl_err);
          end else begin
            state_next = S_ID;
          end
        end
      end

      // Identity, format and size
      S_ID: begin
        el_valid = 1'b1;
        el_kind  = KIND_UE;
        if (el_done) begin
          if (el_value >= NUM_SPS) begin
            fail(`NEL_ERR_HDR_PARAM);
          end else begin
            id_next         = el_value[3:0];
            id_valid_next   = 1'b1;
            slot_clear_next = 1'b1;
            state_next      = S_CHROMA;
          end
        end
      end
      S_CHROMA: begin
        el_valid = 1'b1;
        el_kind  = KIND_UE;
        if (el_done) begin
          if (el_value > 32'd3) begin
            fail(`NEL_ERR_HDR_PARAM);
          end else if (el_value == 32'd0) begin
            fail(`NEL_ERR_HDR_UNSUP);
          end else begin
            fields_next[`SPSF_CHROMA] = el_value[1:0];
            state_next = (el_value == 32'd3) ? S_SEPARATE : S_WIDTH;
          end
        end
      end
      S_SEPARATE: begin
        el_valid = 1'b1;
        if (el_done) begin
          if (el_value[0]) begin
            fail(`NEL_ERR_HDR_UNSUP);
          end else begin
            state_next = S_WIDTH;
          end
        end
      end
      S_WIDTH: begin
        el_valid = 1'b1;
        el_kind  = KIND_UE;
        if (el_done) begin
          width_next = el_value;
          if (el_value == 32'd0) begin
            fail(`NEL_ERR_HDR_PARAM);
          end else if (el_value > MAX_PIC_WIDTH) begin
            fail(`NEL_ERR_HDR_SIZE);
          end else begin
            fields_next[`SPSF_PIC_W] = el_value[13:0];
            state_next = S_HEIGHT;
          end
        end
      end
      S_HEIGHT: begin
        el_valid = 1'b1;
        el_kind  = KIND_UE;
        if (el_done) begin
          height_next = el_value;
          if (el_value == 32'd0) begin
            fail(`NEL_ERR_HDR_PARAM);
          end else if (el_value > MAX_PIC_HEIGHT) begin
            fail(`NEL_ERR_HDR_SIZE);
          end else begin
            fields_next[`SPSF_PIC_H] = el_value[12:0];
            state_next = S_CONF;
          end
        end
      end
      S_CONF: begin
        el_valid = 1'b1;
        if (el_done) begin
          cnt_next   = 3'd4;
          state_next = el_value[0] ? S_CONF_OFF : S_BD_Y;
        end
      end
      S_CONF_OFF: begin
        el_valid = 1'b1;
        el_kind  = KIND_UE;
        if (el_done) begin
          cnt_next = cnt_reg - 3'd1;
          if (cnt_reg == 3'd1) begin
            state_next = S_BD_Y;
          end
        end
      end
      S_BD_Y, S_BD_C: begin
        el_valid = 1'b1;
        el_kind  = KIND_UE;
        if (el_done) begin
          if (el_value > 32'd4) begin
            fail((el_value > 32'd8) ? `NEL_ERR_HDR_PARAM : `NEL_ERR_HDR_UNSUP);
          end else if (state_reg == S_BD_Y) begin
            fields_next[`SPSF_BD_Y] = el_value[3:0] + 4'd8;
            state_next = S_BD_C;
          end else begin
            fields_next[`SPSF_BD_C] = el_value[3:0] + 4'd8;
            state_next = S_POC;
          end
        end
      end
      S_POC: begin
        el_valid = 1'b1;
        el_kind  = KIND_UE;
        if (el_done) begin
          if (el_value > 32'd12) begin
            fail(`NEL_ERR_HDR_PARAM);
          end else begin
            fields_next[`SPSF_LOG2_POC] = el_value[4:0] + 5'd4;
            state_next = S_ORDER_FLAG;
          end
        end
      end

      // Sub-layer ordering, three ue(v) per sub-layer
      S_ORDER_FLAG: begin
        el_valid = 1'b1;
        if (el_done) begin
          loop_next  = el_value[0] ? 7'd0 : {4'd0, sub_reg};
          part_next  = 2'd0;
          state_next = S_ORDER;
        end
      end
      S_ORDER: begin
        el_valid = 1'b1;
        el_kind  = KIND_UE;
        if (el_done) begin
          part_next = part_reg + 2'd1;
          if (part_reg == 2'd2) begin
            part_next = 2'd0;
            loop_next = loop_reg + 7'd1;
            if (loop_reg[2:0] == sub_reg) begin
              state_next = S_MIN_CB;
            end
          end
        end
      end

      // Block sizes
      S_MIN_CB: begin
        el_valid = 1'b1;
        el_kind  = KIND_UE;
        if (el_done) begin
          if (el_value > 32'd3) begin
            fail(`NEL_ERR_HDR_PARAM);
          end else begin
            fields_next[`SPSF_LOG2_MIN_CB] = el_value[2:0] + 3'd3;
            state_next = S_DIFF_CB;
          end
        end
      end
      S_DIFF_CB: begin
        el_valid = 1'b1;
        el_kind  = KIND_UE;
        if (el_done) begin
          if (el_value > 32'd3 || (el_value[2:0] + min_cb) > 3'd6) begin
            fail(`NEL_ERR_HDR_PARAM);
          end else begin
            fields_next[`SPSF_LOG2_CTB] = el_value[2:0] + min_cb;
            state_next = S_MIN_TB;
          end
        end
      end
      S_MIN_TB: begin
        el_valid = 1'b1;
        el_kind  = KIND_UE;
        if (el_done) begin
          if (el_value > 32'd3 || (el_value[2:0] + 3'd2) >= min_cb) begin
            fail(`NEL_ERR_HDR_PARAM);
          end else begin
            fields_next[`SPSF_LOG2_MIN_TB] = el_value[2:0] + 3'd2;
            state_next = S_DIFF_TB;
          end
        end
      end
      S_DIFF_TB: begin
        el_valid = 1'b1;
        el_kind  = KIND_UE;
        if (el_done) begin
          if (el_value > 32'd3 || (el_value[2:0] + min_tb) > ctb_cap) begin
            fail(`NEL_ERR_HDR_PARAM);
          end else begin
            fields_next[`SPSF_LOG2_MAX_TB] = el_value[2:0] + min_tb;
            state_next = S_DEPTH_INTER;
          end
        end
      end
      S_DEPTH_INTER, S_DEPTH_INTRA: begin
        el_valid = 1'b1;
        el_kind  = KIND_UE;
        if (el_done) begin
          if (el_value > {29'd0, ctb - min_tb}) begin
            fail(`NEL_ERR_HDR_PARAM);
          end else if (state_reg == S_DEPTH_INTER) begin
            fields_next[`SPSF_DEPTH_INTER] = el_value[2:0];
            state_next = S_DEPTH_INTRA;
          end else begin
            fields_next[`SPSF_DEPTH_INTRA] = el_value[2:0];
            state_next = S_CHECK;
          end
        end
      end
      S_CHECK: begin
        if (((width_reg | height_reg) & cb_mask) != 32'd0) begin
          fail(`NEL_ERR_HDR_PARAM);
        end else if (ctb < 3'd4) begin
          fail(`NEL_ERR_HDR_UNSUP);
        end else begin
          state_next = S_SCL_EN;
        end
      end

      // Scaling lists
      S_SCL_EN: begin
        el_valid = 1'b1;
        if (el_done) begin
          fields_next[`SPSF_SCL_EN] = el_value[0];
          state_next = el_value[0] ? S_SCL_DATA : S_TOOLS;
        end
      end
      S_SCL_DATA: begin
        el_valid = 1'b1;
        if (el_done) begin
          scl_start  = 1'b1;
          state_next = S_SCL_WAIT;
        end
      end
      S_SCL_WAIT: begin
        if (scl_done) begin
          if (scl_err != `NEL_ERR_NONE) begin
            fail(scl_err);
          end else begin
            state_next = S_TOOLS;
          end
        end
      end

      // AMP, SAO and PCM
      S_TOOLS: begin
        el_valid = 1'b1;
        el_bits  = 6'd3;
        if (el_done) begin
          fields_next[`SPSF_AMP] = el_value[2];
          fields_next[`SPSF_SAO] = el_value[1];
          fields_next[`SPSF_PCM] = el_value[0];
          state_next = el_value[0] ? S_PCM_BD : S_NUM_ST;
        end
      end
      S_PCM_BD: begin
        el_valid = 1'b1;
        el_bits  = 6'd8;
        if (el_done) begin
          if ((el_value[7:4] + 4'd1) > fields_reg[`SPSF_BD_Y] || (el_value[3:0] + 4'd1) > fields_reg[`SPSF_BD_C]) begin
            fail(`NEL_ERR_HDR_PARAM);
          end else begin
            fields_next[`SPSF_PCM_BD_Y] = el_value[7:4] + 4'd1;
            fields_next[`SPSF_PCM_BD_C] = el_value[3:0] + 4'd1;
            state_next = S_PCM_MIN;
          end
        end
      end
      S_PCM_MIN: begin
        el_valid = 1'b1;
        el_kind  = KIND_UE;
        if (el_done) begin
          if (el_value > 32'd2 || (el_value[2:0] + 3'd3) > ctb_cap) begin
            fail(`NEL_ERR_HDR_PARAM);
          end else begin
            fields_next[`SPSF_LOG2_MIN_PCM] = el_value[2:0] + 3'd3;
            state_next = S_PCM_DIFF;
          end
        end
      end
      S_PCM_DIFF: begin
        el_valid = 1'b1;
        el_kind  = KIND_UE;
        if (el_done) begin
          if (el_value > 32'd2 || (el_value[2:0] + fields_reg[`SPSF_LOG2_MIN_PCM]) > ctb_cap) begin
            fail(`NEL_ERR_HDR_PARAM);
          end else begin
            fields_next[`SPSF_LOG2_MAX_PCM] = el_value[2:0] + fields_reg[`SPSF_LOG2_MIN_PCM];
            state_next = S_PCM_LF;
          end
        end
      end
      S_PCM_LF: begin
        el_valid = 1'b1;
        if (el_done) begin
          fields_next[`SPSF_PCM_LF_DIS] = el_value[0];
          state_next = S_NUM_ST;
        end
      end

      // Short-term reference picture sets
      S_NUM_ST: begin
        el_valid = 1'b1;
        el_kind  = KIND_UE;
        if (el_done) begin
          if (el_value > 32'd64) begin
            fail(`NEL_ERR_HDR_PARAM);
          end else begin
            fields_next[`SPSF_NUM_ST] = el_value[6:0];
            loop_next = 7'd0;
            state_next = (el_value == 32'd0) ? S_LT_FLAG : S_RPS_START;
          end
        end
      end
      S_RPS_WAIT: begin
        if (rps_done) begin
          if (rps_err != `NEL_ERR_NONE) begin
            fail(rps_err);
          end else if (loop_reg + 7'd1 == fields_reg[`SPSF_NUM_ST]) begin
            state_next = S_LT_FLAG;
          end else begin
            loop_next  = loop_reg + 7'd1;
            state_next = S_RPS_START;
          end
        end
      end
      S_RPS_START: begin
        rps_start  = 1'b1;
        state_next = S_RPS_WAIT;
      end

      // Long-term reference pictures
      S_LT_FLAG: begin
        el_valid = 1'b1;
        if (el_done) begin
          fields_next[`SPSF_LT_PRESENT] = el_value[0];
          lt_start = el_value[0];
          state_next = el_value[0] ? S_LT_WAIT : S_TMVP;
        end
      end
      S_LT_WAIT: begin
        if (lt_done) begin
          if (lt_err != `NEL_ERR_NONE) begin
            fail(lt_err);
          end else begin
            fields_next[`SPSF_NUM_LT] = lt_num;
            state_next = S_TMVP;
          end
        end
      end

      S_TMVP: begin
        el_valid = 1'b1;
        el_bits  = 6'd2;
        if (el_done) begin
          fields_next[`SPSF_TMVP] = el_value[1];
          fields_next[`SPSF_STRONG] = el_value[0];
          state_next = S_VUI_FLAG;
        end
      end
      S_VUI_FLAG: begin
        el_valid = 1'b1;
        if (el_done) begin
          if (el_value[0]) begin
            vui_start  = 1'b1;
            state_next = S_VUI_WAIT;
          end else begin
            state_next = S_EXT_FLAG;
          end
        end
      end
      S_VUI_WAIT: begin
        if (vui_done) begin
          if (vui_err != `NEL_ERR_NONE) begin
            fail(vui_err);
          end else begin
            state_next = S_EXT_FLAG;
          end
        end
      end

      // Extensions; only the range extension is parsed
      S_EXT_FLAG: begin
        el_valid = 1'b1;
        if (el_done) begin
          state_next = el_value[0] ? S_EXT : S_WRITE;
        end
      end
      S_EXT: begin
        el_valid = 1'b1;
        el_bits  = 6'd8;
        if (el_done) begin
          if (el_value[4]) begin
            fail(`NEL_ERR_HDR_UNSUP);
          end else begin
            state_next = el_value[7] ? S_RANGE : S_WRITE;
          end
        end
      end

      // Keep the transform-skip tools, persistent Rice adaptation and bypass
      // alignment, and refuse the other range extension tools
      S_RANGE: begin
        el_valid = 1'b1;
        el_bits  = 6'd9;
        if (el_done) begin
          if (el_value[RANGE_EXTENDED] || el_value[RANGE_HIGH_OFFSETS]) begin
            fail(`NEL_ERR_HDR_UNSUP);
          end else begin
            fields_next[`SPSF_TS_ROTATION] = el_value[RANGE_ROTATION];
            fields_next[`SPSF_TS_CONTEXT] = el_value[RANGE_CONTEXT];
            fields_next[`SPSF_IMPLICIT] = el_value[RANGE_IMPLICIT];
            fields_next[`SPSF_EXPLICIT] = el_value[RANGE_EXPLICIT];
            fields_next[`SPSF_SMOOTHING] = el_value[RANGE_SMOOTHING];
            fields_next[`SPSF_RICE] = el_value[RANGE_RICE];
            fields_next[`SPSF_ALIGN] = el_value[RANGE_ALIGNMENT];
            state_next = S_WRITE;
          end
        end
      end

      S_WRITE: begin
        ram_en     = 1'b1;
        ram_we     = 1'b1;
        ram_addr   = sps_base + `SPS_OFF_FIELDS;
        ram_wdata  = fields_reg;
        state_next = S_END;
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
      status_reg     <= 8'd0;
      id_valid_reg   <= 1'b0;
      slot_clear_reg <= 1'b0;
      id_reg         <= 4'd0;
      sub_reg        <= 3'd0;
      cnt_reg        <= 3'd0;
      part_reg       <= 2'd0;
      loop_reg       <= 7'd0;
      width_reg      <= 32'd0;
      height_reg     <= 32'd0;
    end else begin
      state_reg      <= state_next;
      fields_reg     <= fields_next;
      status_reg     <= status_next;
      id_valid_reg   <= id_valid_next;
      slot_clear_reg <= slot_clear_next;
      id_reg         <= id_next;
      sub_reg        <= sub_next;
      cnt_reg        <= cnt_next;
      part_reg       <= part_next;
      loop_reg       <= loop_next;
      width_reg      <= width_next;
      height_reg     <= height_next;
    end
  end

endmodule
