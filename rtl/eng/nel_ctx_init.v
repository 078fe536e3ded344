// Context initialization engine
`include "nel_defs.vh"

module nel_ctx_init (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        abort,
    input  wire        start,
    input  wire [ 6:0] qp,
    input  wire [ 1:0] init_type,
    output wire        wr_en,
    output wire [ 4:0] wr_grp,
    output wire [55:0] wr_states,
    output wire        done
);

  localparam LANES = 8;
  localparam GRP_W = 5;
  localparam STATE_W = 7;
  localparam [GRP_W-1:0] LAST_GRP = 5'd20;
  localparam [5:0] QP_MAX = 6'd51;

  reg                         run_reg;
  reg                         run_next;
  reg     [        GRP_W-1:0] grp_reg;
  reg     [        GRP_W-1:0] grp_next;
  reg                         val_valid_reg;
  reg                         val_valid_next;
  reg     [        GRP_W-1:0] val_grp_reg;
  reg     [        GRP_W-1:0] val_grp_next;
  reg     [      8*LANES-1:0] val_reg;
  reg     [      8*LANES-1:0] val_next;
  reg     [              5:0] qp_reg;
  reg     [              5:0] qp_next;
  reg     [              1:0] type_reg;
  reg     [              1:0] type_next;
  reg     [STATE_W*LANES-1:0] states;
  integer                     j;

  // Look up the init value of one context for all three init types
  // Values from ITU-T H.265, Tables 9-5 to 9-37, mapped to the NEL_CTX_* layout.
  // Packed as {initType 2, initType 1, initType 0}; contexts a slice type never
  // uses hold 154. The range-extension contexts follow the version 1 contexts: the fifth
  // cbf_cb and cbf_cr context, used only by 4x4 chroma blocks of 4:4:4, then the
  // transform-skip sig_coeff_flag contexts and the explicit RDPCM flags. The RDPCM flags
  // have no initType 0 context and hold 139 there, which an I slice never reads.
  function [23:0] init_value;
    input [7:0] idx;
    begin
      case (idx)
        // sao_merge_left_flag and sao_merge_up_flag
        8'd0: init_value = {8'd153, 8'd153, 8'd153};
        // sao_type_idx_luma and sao_type_idx_chroma
        8'd1: init_value = {8'd160, 8'd185, 8'd200};
        // split_cu_flag
        8'd2: init_value = {8'd107, 8'd107, 8'd139};
        8'd3: init_value = {8'd139, 8'd139, 8'd141};
        8'd4: init_value = {8'd126, 8'd126, 8'd157};
        // cu_transquant_bypass_flag
        8'd5: init_value = {8'd154, 8'd154, 8'd154};
        // cu_skip_flag
        8'd6: init_value = {8'd197, 8'd197, 8'd154};
        8'd7: init_value = {8'd185, 8'd185, 8'd154};
        8'd8: init_value = {8'd201, 8'd201, 8'd154};
        // pred_mode_flag
        8'd9: init_value = {8'd134, 8'd149, 8'd154};
        // part_mode
        8'd10: init_value = {8'd154, 8'd154, 8'd184};
        8'd11: init_value = {8'd139, 8'd139, 8'd154};
        8'd12: init_value = {8'd154, 8'd154, 8'd154};
        8'd13: init_value = {8'd154, 8'd154, 8'd154};
        // prev_intra_luma_pred_flag
        8'd14: init_value = {8'd183, 8'd154, 8'd184};
        // intra_chroma_pred_mode
        8'd15: init_value = {8'd152, 8'd152, 8'd63};
        // rqt_root_cbf
        8'd16: init_value = {8'd79, 8'd79, 8'd154};
        // merge_flag
        8'd17: init_value = {8'd154, 8'd110, 8'd154};
        // merge_idx
        8'd18: init_value = {8'd137, 8'd122, 8'd154};
        // inter_pred_idc
        8'd19: init_value = {8'd95, 8'd95, 8'd154};
        8'd20: init_value = {8'd79, 8'd79, 8'd154};
        8'd21: init_value = {8'd63, 8'd63, 8'd154};
        8'd22: init_value = {8'd31, 8'd31, 8'd154};
        8'd23: init_value = {8'd31, 8'd31, 8'd154};
        // ref_idx_l0 and ref_idx_l1
        8'd24: init_value = {8'd153, 8'd153, 8'd154};
        8'd25: init_value = {8'd153, 8'd153, 8'd154};
        // mvp_l0_flag and mvp_l1_flag
        8'd26: init_value = {8'd168, 8'd168, 8'd154};
        // split_transform_flag
        8'd27: init_value = {8'd224, 8'd124, 8'd153};
        8'd28: init_value = {8'd167, 8'd138, 8'd138};
        8'd29: init_value = {8'd122, 8'd94, 8'd138};
        // cbf_luma
        8'd30: init_value = {8'd153, 8'd153, 8'd111};
        8'd31: init_value = {8'd111, 8'd111, 8'd141};
        // cbf_cb and cbf_cr
        8'd32: init_value = {8'd149, 8'd149, 8'd94};
        8'd33: init_value = {8'd92, 8'd107, 8'd138};
        8'd34: init_value = {8'd167, 8'd167, 8'd182};
        8'd35: init_value = {8'd154, 8'd154, 8'd154};
        // abs_mvd_greater0_flag
        8'd36: init_value = {8'd169, 8'd140, 8'd154};
        // abs_mvd_greater1_flag
        8'd37: init_value = {8'd198, 8'd198, 8'd154};
        // cu_qp_delta_abs
        8'd38: init_value = {8'd154, 8'd154, 8'd154};
        8'd39: init_value = {8'd154, 8'd154, 8'd154};
        // transform_skip_flag
        8'd40: init_value = {8'd139, 8'd139, 8'd139};
        8'd41: init_value = {8'd139, 8'd139, 8'd139};
        // last_sig_coeff_x_prefix
        8'd42: init_value = {8'd125, 8'd125, 8'd110};
        8'd43: init_value = {8'd110, 8'd110, 8'd110};
        8'd44: init_value = {8'd124, 8'd94, 8'd124};
        8'd45: init_value = {8'd110, 8'd110, 8'd125};
        8'd46: init_value = {8'd95, 8'd95, 8'd140};
        8'd47: init_value = {8'd94, 8'd79, 8'd153};
        8'd48: init_value = {8'd125, 8'd125, 8'd125};
        8'd49: init_value = {8'd111, 8'd111, 8'd127};
        8'd50: init_value = {8'd111, 8'd110, 8'd140};
        8'd51: init_value = {8'd79, 8'd78, 8'd109};
        8'd52: init_value = {8'd125, 8'd110, 8'd111};
        8'd53: init_value = {8'd126, 8'd111, 8'd143};
        8'd54: init_value = {8'd111, 8'd111, 8'd127};
        8'd55: init_value = {8'd111, 8'd95, 8'd111};
        8'd56: init_value = {8'd79, 8'd94, 8'd79};
        8'd57: init_value = {8'd108, 8'd108, 8'd108};
        8'd58: init_value = {8'd123, 8'd123, 8'd123};
        8'd59: init_value = {8'd93, 8'd108, 8'd63};
        // last_sig_coeff_y_prefix
        8'd60: init_value = {8'd125, 8'd125, 8'd110};
        8'd61: init_value = {8'd110, 8'd110, 8'd110};
        8'd62: init_value = {8'd124, 8'd94, 8'd124};
        8'd63: init_value = {8'd110, 8'd110, 8'd125};
        8'd64: init_value = {8'd95, 8'd95, 8'd140};
        8'd65: init_value = {8'd94, 8'd79, 8'd153};
        8'd66: init_value = {8'd125, 8'd125, 8'd125};
        8'd67: init_value = {8'd111, 8'd111, 8'd127};
        8'd68: init_value = {8'd111, 8'd110, 8'd140};
        8'd69: init_value = {8'd79, 8'd78, 8'd109};
        8'd70: init_value = {8'd125, 8'd110, 8'd111};
        8'd71: init_value = {8'd126, 8'd111, 8'd143};
        8'd72: init_value = {8'd111, 8'd111, 8'd127};
        8'd73: init_value = {8'd111, 8'd95, 8'd111};
        8'd74: init_value = {8'd79, 8'd94, 8'd79};
        8'd75: init_value = {8'd108, 8'd108, 8'd108};
        8'd76: init_value = {8'd123, 8'd123, 8'd123};
        8'd77: init_value = {8'd93, 8'd108, 8'd63};
        // coded_sub_block_flag
        8'd78: init_value = {8'd121, 8'd121, 8'd91};
        8'd79: init_value = {8'd140, 8'd140, 8'd171};
        8'd80: init_value = {8'd61, 8'd61, 8'd134};
        8'd81: init_value = {8'd154, 8'd154, 8'd141};
        // sig_coeff_flag
        8'd82: init_value = {8'd170, 8'd155, 8'd111};
        8'd83: init_value = {8'd154, 8'd154, 8'd111};
        8'd84: init_value = {8'd139, 8'd139, 8'd125};
        8'd85: init_value = {8'd153, 8'd153, 8'd110};
        8'd86: init_value = {8'd139, 8'd139, 8'd110};
        8'd87: init_value = {8'd123, 8'd123, 8'd94};
        8'd88: init_value = {8'd123, 8'd123, 8'd124};
        8'd89: init_value = {8'd63, 8'd63, 8'd108};
        8'd90: init_value = {8'd124, 8'd153, 8'd124};
        8'd91: init_value = {8'd166, 8'd166, 8'd107};
        8'd92: init_value = {8'd183, 8'd183, 8'd125};
        8'd93: init_value = {8'd140, 8'd140, 8'd141};
        8'd94: init_value = {8'd136, 8'd136, 8'd179};
        8'd95: init_value = {8'd153, 8'd153, 8'd153};
        8'd96: init_value = {8'd154, 8'd154, 8'd125};
        8'd97: init_value = {8'd166, 8'd166, 8'd107};
        8'd98: init_value = {8'd183, 8'd183, 8'd125};
        8'd99: init_value = {8'd140, 8'd140, 8'd141};
        8'd100: init_value = {8'd136, 8'd136, 8'd179};
        8'd101: init_value = {8'd153, 8'd153, 8'd153};
        8'd102: init_value = {8'd154, 8'd154, 8'd125};
        8'd103: init_value = {8'd166, 8'd166, 8'd107};
        8'd104: init_value = {8'd183, 8'd183, 8'd125};
        8'd105: init_value = {8'd140, 8'd140, 8'd141};
        8'd106: init_value = {8'd136, 8'd136, 8'd179};
        8'd107: init_value = {8'd153, 8'd153, 8'd153};
        8'd108: init_value = {8'd154, 8'd154, 8'd125};
        8'd109: init_value = {8'd170, 8'd170, 8'd140};
        8'd110: init_value = {8'd153, 8'd153, 8'd139};
        8'd111: init_value = {8'd138, 8'd123, 8'd182};
        8'd112: init_value = {8'd138, 8'd123, 8'd182};
        8'd113: init_value = {8'd122, 8'd107, 8'd152};
        8'd114: init_value = {8'd121, 8'd121, 8'd136};
        8'd115: init_value = {8'd122, 8'd107, 8'd152};
        8'd116: init_value = {8'd121, 8'd121, 8'd136};
        8'd117: init_value = {8'd167, 8'd167, 8'd153};
        8'd118: init_value = {8'd151, 8'd151, 8'd136};
        8'd119: init_value = {8'd183, 8'd183, 8'd139};
        8'd120: init_value = {8'd140, 8'd140, 8'd111};
        8'd121: init_value = {8'd151, 8'd151, 8'd136};
        8'd122: init_value = {8'd183, 8'd183, 8'd139};
        8'd123: init_value = {8'd140, 8'd140, 8'd111};
        // coeff_abs_level_greater1_flag
        8'd124: init_value = {8'd154, 8'd154, 8'd140};
        8'd125: init_value = {8'd196, 8'd196, 8'd92};
        8'd126: init_value = {8'd167, 8'd196, 8'd137};
        8'd127: init_value = {8'd167, 8'd167, 8'd138};
        8'd128: init_value = {8'd154, 8'd154, 8'd140};
        8'd129: init_value = {8'd152, 8'd152, 8'd152};
        8'd130: init_value = {8'd167, 8'd167, 8'd138};
        8'd131: init_value = {8'd182, 8'd182, 8'd139};
        8'd132: init_value = {8'd182, 8'd182, 8'd153};
        8'd133: init_value = {8'd134, 8'd134, 8'd74};
        8'd134: init_value = {8'd149, 8'd149, 8'd149};
        8'd135: init_value = {8'd136, 8'd136, 8'd92};
        8'd136: init_value = {8'd153, 8'd153, 8'd139};
        8'd137: init_value = {8'd121, 8'd121, 8'd107};
        8'd138: init_value = {8'd136, 8'd136, 8'd122};
        8'd139: init_value = {8'd122, 8'd137, 8'd152};
        8'd140: init_value = {8'd169, 8'd169, 8'd140};
        8'd141: init_value = {8'd208, 8'd194, 8'd179};
        8'd142: init_value = {8'd166, 8'd166, 8'd166};
        8'd143: init_value = {8'd167, 8'd167, 8'd182};
        8'd144: init_value = {8'd154, 8'd154, 8'd140};
        8'd145: init_value = {8'd152, 8'd167, 8'd227};
        8'd146: init_value = {8'd167, 8'd137, 8'd122};
        8'd147: init_value = {8'd182, 8'd182, 8'd197};
        // coeff_abs_level_greater2_flag
        8'd148: init_value = {8'd107, 8'd107, 8'd138};
        8'd149: init_value = {8'd167, 8'd167, 8'd153};
        8'd150: init_value = {8'd91, 8'd91, 8'd136};
        8'd151: init_value = {8'd107, 8'd122, 8'd167};
        8'd152: init_value = {8'd107, 8'd107, 8'd152};
        8'd153: init_value = {8'd167, 8'd167, 8'd152};
        // cbf_cb and cbf_cr, ctxInc 4
        8'd154: init_value = {8'd154, 8'd154, 8'd154};
        // sig_coeff_flag, ctxIdxInc 42 and 43 (Table 9-29, ctxIdx 126 to 131)
        8'd155: init_value = {8'd140, 8'd140, 8'd141};
        8'd156: init_value = {8'd140, 8'd140, 8'd111};
        // explicit_rdpcm_flag (Table 9-32)
        8'd157: init_value = {8'd139, 8'd139, 8'd139};
        8'd158: init_value = {8'd139, 8'd139, 8'd139};
        // explicit_rdpcm_dir_flag (Table 9-33)
        8'd159: init_value = {8'd139, 8'd139, 8'd139};
        8'd160: init_value = {8'd139, 8'd139, 8'd139};
        default: init_value = {8'd154, 8'd154, 8'd154};
      endcase
    end
  endfunction

  // Pick the value for the slice's init type
  function [7:0] pick_value;
    input [23:0] values;
    input [1:0] sel;
    begin
      case (sel)
        2'd1: pick_value = values[15:8];
        2'd2: pick_value = values[23:16];
        default: pick_value = values[7:0];
      endcase
    end
  endfunction

  // Derive pStateIdx and valMps as in ITU-T H.265, 9.3.2.2
  function [STATE_W-1:0] ctx_state;
    input [7:0] value;
    input [5:0] qp_clipped;
    reg signed [7:0] slope_term;
    reg signed [7:0] offset_term;
    reg signed [7:0] qp_term;
    reg signed [15:0] product;
    reg signed [15:0] pre;
    reg [6:0] pre_clipped;
    begin
      slope_term  = $signed({4'b0000, value[7:4]}) * 8'sd5 - 8'sd45;
      offset_term = $signed({1'b0, value[3:0], 3'b000}) - 8'sd16;
      qp_term     = $signed({2'b00, qp_clipped});
      product     = slope_term * qp_term;
      pre         = (product >>> 4) + $signed({{8{offset_term[7]}}, offset_term});
      if (pre < 16'sd1) begin
        pre_clipped = 7'd1;
      end else if (pre > 16'sd126) begin
        pre_clipped = 7'd126;
      end else begin
        pre_clipped = pre[6:0];
      end
      if (pre_clipped <= 7'd63) begin
        ctx_state = {1'b0, 6'd63 - pre_clipped[5:0]};
      end else begin
        ctx_state = {1'b1, pre_clipped[5:0]};
      end
    end
  endfunction

  // Step through the groups of eight contexts
  always @* begin
    run_next       = run_reg;
    grp_next       = grp_reg;
    qp_next        = qp_reg;
    type_next      = type_reg;
    val_valid_next = run_reg;
    val_grp_next   = grp_reg;
    for (j = 0; j < LANES; j = j + 1) begin
      val_next[8*j+:8] = pick_value(init_value({grp_reg, j[2:0]}), type_reg);
    end
    if (run_reg) begin
      grp_next = grp_reg + 5'd1;
      if (grp_reg == LAST_GRP) begin
        run_next = 1'b0;
      end
    end
    if (start) begin
      run_next  = 1'b1;
      grp_next  = {GRP_W{1'b0}};
      type_next = init_type;
      if (qp[6]) begin
        qp_next = 6'd0;
      end else if (qp[5:0] > QP_MAX) begin
        qp_next = QP_MAX;
      end else begin
        qp_next = qp[5:0];
      end
    end
    if (abort) begin
      run_next       = 1'b0;
      val_valid_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      run_reg       <= 1'b0;
      grp_reg       <= {GRP_W{1'b0}};
      val_valid_reg <= 1'b0;
      val_grp_reg   <= {GRP_W{1'b0}};
      qp_reg        <= 6'd0;
      type_reg      <= 2'd0;
    end else begin
      run_reg       <= run_next;
      grp_reg       <= grp_next;
      val_valid_reg <= val_valid_next;
      val_grp_reg   <= val_grp_next;
      qp_reg        <= qp_next;
      type_reg      <= type_next;
    end
  end

  always @(posedge clk) begin
    val_reg <= val_next;
  end

  // Compute the states of the group looked up last cycle
  always @* begin
    for (j = 0; j < LANES; j = j + 1) begin
      states[STATE_W*j+:STATE_W] = ctx_state(val_reg[8*j+:8], qp_reg);
    end
  end

  assign wr_en = val_valid_reg;
  assign wr_grp = val_grp_reg;
  assign wr_states = states;
  assign done = val_valid_reg && (val_grp_reg == LAST_GRP);

endmodule
