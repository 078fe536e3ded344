// SAO syntax
`include "nel_defs.vh"

module nel_ctu_sao (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  abort,
    input  wire                  sao_luma,
    input  wire                  sao_chroma,
    input  wire [           3:0] bit_depth_y,
    input  wire [           3:0] bit_depth_c,
    input  wire                  left_ok,
    input  wire                  up_ok,
    input  wire                  ctu_start,
    input  wire                  active,
    input  wire                  s2_fire,
    input  wire                  s2_bin,
    input  wire [           3:0] s2_byp_bits,
    input  wire [           2:0] s2_byp_n,
    output reg  [ `NEL_OP_W-1:0] first_op,
    output reg  [`NEL_CTX_W-1:0] first_ctx,
    output reg  [           2:0] first_n,
    output reg  [ `NEL_OP_W-1:0] c0_op,
    output reg  [`NEL_CTX_W-1:0] c0_ctx,
    output reg  [           2:0] c0_n,
    output reg                   c0_exit,
    output reg  [ `NEL_OP_W-1:0] c1_op,
    output reg  [`NEL_CTX_W-1:0] c1_ctx,
    output reg  [           2:0] c1_n,
    output reg                   c1_exit,
    output wire [           2:0] byp_used,
    output wire                  byp_done,
    output wire [          63:0] rec_word0_fields,
    output wire [           2:0] rec_comp_present,
    output wire [         191:0] rec_comp_words
);

  localparam EL_ML = 3'd0;
  localparam EL_MU = 3'd1;
  localparam EL_T0 = 3'd2;
  localparam EL_T1 = 3'd3;
  localparam EL_ABS = 3'd4;
  localparam EL_SIGN = 3'd5;
  localparam EL_BAND = 3'd6;
  localparam EL_EO = 3'd7;

  localparam [1:0] TYPE_NONE = 2'd0;
  localparam [1:0] TYPE_BAND = 2'd1;
  localparam [1:0] TYPE_EDGE = 2'd2;

  reg  [2:0] elem_reg;
  reg  [2:0] elem_next;
  reg  [1:0] cidx_reg;
  reg  [1:0] cidx_next;
  reg  [1:0] idx_reg;
  reg  [1:0] idx_next;
  reg  [5:0] remaining_reg;
  reg  [5:0] remaining_next;
  reg  [4:0] value_reg;
  reg  [4:0] value_next;
  reg        merge_left_reg;
  reg        merge_up_reg;
  reg  [1:0] type_y_reg;
  reg  [1:0] type_y_next;
  reg  [1:0] type_c_reg;
  reg  [1:0] type_c_next;
  reg  [4:0] abs_reg                                                    [0:11];
  reg  [3:0] sign_reg                                                   [ 0:2];
  reg  [2:0] sign_count_reg                                             [ 0:2];
  reg  [4:0] band_reg                                                   [ 0:2];
  reg  [1:0] eo_y_reg;
  reg  [1:0] eo_c_reg;

  // Writes of the previous edge, which reach storage one cycle late
  reg        late_ml_reg;
  reg        late_mu_reg;
  reg        late_abs_reg;
  reg        late_sign_reg;
  reg        late_count_reg;
  reg        late_band_reg;
  reg        late_eo_reg;
  reg        late_bin_reg;
  reg        late_start_reg;
  reg  [3:0] late_slot_reg;
  reg  [4:0] late_value_reg;
  reg  [2:0] late_count_value_reg;

  // Stored values with the late write applied
  reg  [4:0] abs_view                                                   [0:11];
  reg  [3:0] sign_view                                                  [ 0:2];
  reg  [2:0] sign_count_view                                            [ 0:2];
  reg  [4:0] band_view                                                  [ 0:2];
  reg  [1:0] eo_y_view;
  reg  [1:0] eo_c_view;

  // Offset range per component
  wire [3:0] depth_cur = (cidx_reg == 2'd0) ? bit_depth_y : bit_depth_c;
  wire [3:0] depth_clip = (depth_cur > 4'd10) ? 4'd10 : depth_cur;
  wire [5:0] abs_cmax = (6'd1 << (depth_clip - 4'd5)) - 6'd1;
  wire [1:0] type_cur = (cidx_reg == 2'd0) ? type_y_reg : type_c_reg;
  wire       is_byp = (elem_reg == EL_T1) || (elem_reg >= EL_ABS);
  wire       is_unary = elem_reg == EL_ABS;

  // Bypass group
  wire [2:0] used;
  wire       group_done;
  wire [2:0] ones;
  wire [3:0] take;
  nel_ctu_byp u_byp (
      .unary    (is_unary),
      .remaining(remaining_reg),
      .bits     (s2_byp_bits),
      .avail    (s2_byp_n),
      .used     (used),
      .done     (group_done),
      .ones     (ones),
      .take     (take)
  );
  assign byp_used = used;
  assign byp_done = group_done;

  // Nonzero offsets of the current component, the last one late
  wire [4:0] abs_last = value_reg + {2'd0, ones};
  wire [1:0] base_idx = (cidx_reg == 2'd0) ? 2'd0 : (cidx_reg == 2'd1) ? 2'd1 : 2'd2;
  wire [3:0] abs_base = {base_idx, 2'b00};
  wire [2:0] nonzero_count = {2'd0, abs_view[abs_base] != 5'd0} +
                             {2'd0, abs_view[abs_base+4'd1] != 5'd0} +
                             {2'd0, abs_view[abs_base+4'd2] != 5'd0} +
                             {2'd0, abs_last != 5'd0};

  // Operation helpers
  task automatic op_reg;
    input [7:0] ctx;
    output [`NEL_OP_W-1:0] op;
    output [`NEL_CTX_W-1:0] ctx_out;
    output [2:0] n;
    begin
      op      = `NEL_OP_REG;
      ctx_out = ctx;
      n       = 3'd0;
    end
  endtask

  // First element and component starts
  always @(*) begin
    first_ctx = `NEL_CTX_SAO_MERGE;
    first_n   = 3'd0;
    if (left_ok || up_ok) begin
      first_op = `NEL_OP_REG;
    end else if (sao_luma || sao_chroma) begin
      first_op  = `NEL_OP_REG;
      first_ctx = `NEL_CTX_SAO_TYPE;
    end else begin
      first_op = `NEL_OP_NONE;
    end
  end

  // Candidates for both values of the bin in S2
  always @(*) begin
    c0_op   = `NEL_OP_NONE;
    c0_ctx  = 8'd0;
    c0_n    = 3'd0;
    c0_exit = 1'b0;
    c1_op   = `NEL_OP_NONE;
    c1_ctx  = 8'd0;
    c1_n    = 3'd0;
    c1_exit = 1'b0;
    case (elem_reg)
      EL_ML: begin
        c1_exit = 1'b1;
        if (up_ok) begin
          op_reg(`NEL_CTX_SAO_MERGE, c0_op, c0_ctx, c0_n);
        end else if (sao_luma || sao_chroma) begin
          op_reg(`NEL_CTX_SAO_TYPE, c0_op, c0_ctx, c0_n);
        end else begin
          c0_exit = 1'b1;
        end
      end
      EL_MU: begin
        c1_exit = 1'b1;
        if (sao_luma || sao_chroma) begin
          op_reg(`NEL_CTX_SAO_TYPE, c0_op, c0_ctx, c0_n);
        end else begin
          c0_exit = 1'b1;
        end
      end
      EL_T0: begin
        c1_op = `NEL_OP_BYP;
        c1_n  = 3'd1;
        if (cidx_reg == 2'd0 && sao_chroma) begin
          op_reg(`NEL_CTX_SAO_TYPE, c0_op, c0_ctx, c0_n);
        end else begin
          c0_exit = 1'b1;
        end
      end
      EL_T1: begin
        c0_op = `NEL_OP_BYP;
        c0_n  = 3'd1;
        c1_op = `NEL_OP_BYP;
        c1_n  = 3'd4;
      end
      EL_ABS: begin
        c0_op = `NEL_OP_BYP;
        c0_n  = 3'd4;
        c1_op = `NEL_OP_BYP;
        c1_n  = 3'd4;
        if (idx_reg == 2'd3 && type_cur == TYPE_EDGE) begin
          if (cidx_reg == 2'd2) begin
            c1_op   = `NEL_OP_NONE;
            c1_exit = 1'b1;
          end else begin
            c1_n = 3'd2;
          end
        end
      end
      EL_SIGN: begin
        c0_op = `NEL_OP_BYP;
        c0_n  = 3'd4;
        c1_op = `NEL_OP_BYP;
        c1_n  = 3'd4;
      end
      default: begin
        c0_op = `NEL_OP_BYP;
        c0_n  = 3'd4;
        if (cidx_reg == 2'd0) begin
          if (sao_chroma) begin
            op_reg(`NEL_CTX_SAO_TYPE, c1_op, c1_ctx, c1_n);
          end else begin
            c1_exit = 1'b1;
          end
        end else if (cidx_reg == 2'd1) begin
          c1_op = `NEL_OP_BYP;
          c1_n  = 3'd4;
        end else begin
          c1_exit = 1'b1;
        end
      end
    endcase
  end

  // Fixed-length value including the bins of this cycle
  wire [4:0] value_fl = (value_reg << used) | {1'b0, take};

  // State update at the edge where the bin resolves
  wire step = active && s2_fire;

  always @(*) begin
    elem_next      = elem_reg;
    cidx_next      = cidx_reg;
    idx_next       = idx_reg;
    remaining_next = remaining_reg;
    value_next     = value_reg;
    type_y_next    = type_y_reg;
    type_c_next    = type_c_reg;
    if (step) begin
      if (is_byp) begin
        remaining_next = remaining_reg - {3'd0, used};
        if (is_unary) begin
          value_next = value_reg + {2'd0, ones};
        end else begin
          value_next = value_fl;
        end
      end
      case (elem_reg)
        EL_ML: begin
          if (!s2_bin) begin
            elem_next = up_ok ? EL_MU : EL_T0;
            cidx_next = sao_luma ? 2'd0 : 2'd1;
          end
        end
        EL_MU: begin
          elem_next = EL_T0;
          cidx_next = sao_luma ? 2'd0 : 2'd1;
        end
        EL_T0: begin
          if (s2_bin) begin
            elem_next      = EL_T1;
            remaining_next = 6'd1;
            value_next     = 5'd0;
          end else begin
            cidx_next = 2'd1;
          end
        end
        EL_T1: begin
          if (cidx_reg == 2'd0) begin
            type_y_next = take[0] ? TYPE_EDGE : TYPE_BAND;
          end else begin
            type_c_next = take[0] ? TYPE_EDGE : TYPE_BAND;
          end
          elem_next      = EL_ABS;
          idx_next       = 2'd0;
          remaining_next = abs_cmax;
          value_next     = 5'd0;
        end
        EL_ABS: begin
          if (group_done) begin
            value_next     = 5'd0;
            idx_next       = idx_reg + 2'd1;
            remaining_next = abs_cmax;
            if (idx_reg == 2'd3) begin
              if (type_cur == TYPE_BAND) begin
                if (nonzero_count != 3'd0) begin
                  elem_next      = EL_SIGN;
                  remaining_next = {3'd0, nonzero_count};
                end else begin
                  elem_next      = EL_BAND;
                  remaining_next = 6'd5;
                end
              end else begin
                elem_next      = EL_EO;
                remaining_next = 6'd2;
              end
            end
          end
        end
        EL_SIGN: begin
          if (group_done) begin
            elem_next      = EL_BAND;
            remaining_next = 6'd5;
            value_next     = 5'd0;
          end
        end
        default: begin
          if (group_done) begin
            value_next     = 5'd0;
            idx_next       = 2'd0;
            remaining_next = abs_cmax;
            if (cidx_reg == 2'd0) begin
              elem_next = EL_T0;
              cidx_next = 2'd1;
            end else begin
              elem_next = EL_ABS;
              cidx_next = 2'd2;
            end
          end
        end
      endcase
    end
    if (ctu_start) begin
      type_y_next    = TYPE_NONE;
      type_c_next    = TYPE_NONE;
      idx_next       = 2'd0;
      value_next     = 5'd0;
      remaining_next = 6'd0;
      if (left_ok) begin
        elem_next = EL_ML;
      end else if (up_ok) begin
        elem_next = EL_MU;
      end else begin
        elem_next = EL_T0;
      end
      cidx_next = sao_luma ? 2'd0 : 2'd1;
    end
    if (abort) begin
      elem_next = EL_ML;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      elem_reg      <= EL_ML;
      cidx_reg      <= 2'd0;
      idx_reg       <= 2'd0;
      remaining_reg <= 6'd0;
      value_reg     <= 5'd0;
      type_y_reg    <= TYPE_NONE;
      type_c_reg    <= TYPE_NONE;
    end else begin
      elem_reg      <= elem_next;
      cidx_reg      <= cidx_next;
      idx_reg       <= idx_next;
      remaining_reg <= remaining_next;
      value_reg     <= value_next;
      type_y_reg    <= type_y_next;
      type_c_reg    <= type_c_next;
    end
  end

  // Capture the values decided at this edge. Only these few registers take the bin in its
  // cycle, and the wide storage below takes them one cycle later.
  always @(posedge clk) begin
    if (!rst_n) begin
      late_start_reg <= 1'b0;
      late_ml_reg    <= 1'b0;
      late_mu_reg    <= 1'b0;
      late_abs_reg   <= 1'b0;
      late_sign_reg  <= 1'b0;
      late_count_reg <= 1'b0;
      late_band_reg  <= 1'b0;
      late_eo_reg    <= 1'b0;
    end else begin
      late_start_reg <= ctu_start;
      late_ml_reg    <= step && (elem_reg == EL_ML);
      late_mu_reg    <= step && (elem_reg == EL_MU);
      late_abs_reg   <= step && (elem_reg == EL_ABS) && group_done;
      late_sign_reg  <= step && (elem_reg == EL_SIGN) && group_done;
      late_count_reg <= step && (elem_reg == EL_ABS) && group_done && (idx_reg == 2'd3);
      late_band_reg  <= step && (elem_reg == EL_BAND) && group_done;
      late_eo_reg    <= step && (elem_reg == EL_EO) && group_done;
    end
  end
  always @(posedge clk) begin
    late_bin_reg         <= s2_bin;
    late_slot_reg        <= {base_idx, idx_reg};
    late_value_reg       <= (elem_reg == EL_ABS) ? abs_last : value_fl;
    late_count_value_reg <= (type_cur == TYPE_BAND) ? nonzero_count : 3'd0;
  end

  // Apply the late write to the readers of this cycle
  integer v;
  always @(*) begin
    for (v = 0; v < 12; v = v + 1) begin
      abs_view[v] = abs_reg[v];
      if (late_abs_reg && (late_slot_reg == v[3:0])) begin
        abs_view[v] = late_value_reg;
      end
    end
    for (v = 0; v < 3; v = v + 1) begin
      sign_view[v]       = sign_reg[v];
      sign_count_view[v] = sign_count_reg[v];
      band_view[v]       = band_reg[v];
      if (late_slot_reg[3:2] == v[1:0]) begin
        if (late_sign_reg) begin
          sign_view[v] = late_value_reg[3:0];
        end
        if (late_count_reg) begin
          sign_count_view[v] = late_count_value_reg;
        end
        if (late_band_reg) begin
          band_view[v] = late_value_reg;
        end
      end
    end
    eo_y_view = eo_y_reg;
    eo_c_view = eo_c_reg;
    if (late_eo_reg) begin
      if (late_slot_reg[3:2] == 2'd0) begin
        eo_y_view = late_value_reg[1:0];
      end else begin
        eo_c_view = late_value_reg[1:0];
      end
    end
  end

  // Offset, sign, band and class values
  always @(posedge clk) begin
    if (late_abs_reg) begin
      abs_reg[late_slot_reg] <= late_value_reg;
    end
    if (late_sign_reg) begin
      sign_reg[late_slot_reg[3:2]] <= late_value_reg[3:0];
    end
    if (late_count_reg) begin
      sign_count_reg[late_slot_reg[3:2]] <= late_count_value_reg;
    end
    if (late_band_reg) begin
      band_reg[late_slot_reg[3:2]] <= late_value_reg;
    end
    if (late_eo_reg) begin
      if (late_slot_reg[3:2] == 2'd0) begin
        eo_y_reg <= late_value_reg[1:0];
      end else begin
        eo_c_reg <= late_value_reg[1:0];
      end
    end
  end

  // Merge flags, cleared one cycle after each CTU start
  wire merge_left_view = late_ml_reg ? late_bin_reg : !late_start_reg && merge_left_reg;
  wire merge_up_view = late_mu_reg ? late_bin_reg : !late_start_reg && merge_up_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      merge_left_reg <= 1'b0;
      merge_up_reg   <= 1'b0;
    end else if (late_start_reg) begin
      merge_left_reg <= 1'b0;
      merge_up_reg   <= 1'b0;
    end else begin
      if (late_ml_reg) begin
        merge_left_reg <= late_bin_reg;
      end
      if (late_mu_reg) begin
        merge_up_reg <= late_bin_reg;
      end
    end
  end

  // Component words of the CTU record
  reg     [63:0] comp_word    [0:2];
  reg     [ 2:0] comp_present;
  reg     [ 2:0] sign_pos;
  reg     [ 7:0] offset_val;
  reg     [ 1:0] comp_type;
  reg     [ 4:0] offset_abs;
  reg            offset_neg;
  integer        c;
  integer        k;
  always @(*) begin
    for (c = 0; c < 3; c = c + 1) begin
      comp_type         = (c == 0) ? type_y_reg : type_c_reg;
      comp_present[c]   = comp_type != TYPE_NONE;
      comp_word[c]      = 64'd0;
      comp_word[c][1:0] = c[1:0];
      if (comp_type == TYPE_BAND) begin
        comp_word[c][6:2] = band_view[c];
      end else begin
        comp_word[c][8:7] = (c == 0) ? eo_y_view : eo_c_view;
      end
      sign_pos = sign_count_view[c];
      for (k = 0; k < 4; k = k + 1) begin
        offset_abs = abs_view[c*4+k];
        if (comp_type == TYPE_BAND) begin
          offset_neg = 1'b0;
          if (offset_abs != 5'd0) begin
            sign_pos   = sign_pos - 3'd1;
            offset_neg = sign_view[c][sign_pos[1:0]];
          end
        end else begin
          offset_neg = k >= 2;
        end
        offset_val = offset_neg ? (8'd0 - {3'd0, offset_abs}) : {3'd0, offset_abs};
        comp_word[c][16+k*8+:8] = offset_val;
      end
    end
  end

  assign rec_word0_fields = {10'd0, type_c_reg, type_y_reg, merge_up_view, merge_left_view, 48'd0};
  assign rec_comp_present = comp_present;
  assign rec_comp_words   = {comp_word[2], comp_word[1], comp_word[0]};

endmodule
