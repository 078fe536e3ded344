// Residual bypass group FSM
`include "nel_defs.vh"

module nel_res_byp (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        clr,
    input  wire        block_start,
    input  wire [ 1:0] group_kind,
    input  wire        s2_fire,
    input  wire [ 3:0] s2_byp_bits,
    input  wire [ 2:0] s2_byp_n,
    input  wire        count_load,
    input  wire [ 5:0] count_value,
    input  wire        remaining_load,
    input  wire [15:0] remaining_need,
    input  wire [15:0] remaining_need_up,
    input  wire        remaining_up,
    input  wire [ 3:0] remaining_greater1_rank,
    input  wire        remaining_greater1_any,
    input  wire        rice_persist,
    input  wire [ 3:0] start_rice,
    input  wire [14:0] start_rice_hot,
    output wire [ 2:0] byp_used,
    output wire        byp_done,
    output wire        risky,
    output wire        level_valid,
    output wire [ 3:0] level_rank,
    output wire [ 5:0] level_prefix,
    output wire [ 3:0] level_rice,
    output wire [15:0] level_suffix,
    output wire [ 1:0] level_base,
    output wire        level2_valid,
    output wire [ 3:0] level2_rank,
    output wire [ 5:0] level2_value,
    output wire        prefix_error
);

  localparam [1:0] GROUP_COUNT = 2'd1;
  localparam [1:0] GROUP_REM = 2'd2;
  localparam RICE_VALUES = 15;
  localparam [3:0] RICE_MAX = 4'd4;
  localparam [3:0] RICE_MAX_PERSIST = 4'd14;
  localparam SIGN_FLAGS = 8;

  `include "nel_res_rice.vh"

  // Flag a block once a code ends with a prefix that can give a level outside
  // 16 bits. The prefix is 13 up to Rice parameter 4, as in version 1, and
  // shorter above it.
  localparam LEVEL_MAX = 32767;
  localparam RISKY_MAX = 13;
  localparam [6*RICE_VALUES-1:0] RISKY_ONES = risky_ones_table(LEVEL_MAX, RISKY_MAX);

  // Group state
  reg [5:0] count_reg, count_next;
  reg [4:0] signs_reg, signs_next;
  reg [3:0] sign_bins_reg, sign_bins_next;
  reg suffix_reg, suffix_next;
  reg [5:0] prefix_reg, prefix_next;
  reg [5:0] suffix_left_reg, suffix_left_next;
  // A code that passes the prefix limit check has at most 14 suffix bits
  reg [15:0] accumulator_reg, accumulator_next;
  reg [3:0] rice_reg, rice_next;
  reg [RICE_VALUES-1:0] rice_hot_reg, rice_hot_next;
  reg upper_ones_reg, upper_ones_next;
  reg risky_reg, risky_next;
  reg error_reg, error_next;

  // Rice parameters after one or two raises, capped at 4 without persistent
  // Rice adaptation. With it no code that passes the prefix limit raises 14.
  wire [3:0] rice_cap = rice_persist ? RICE_MAX_PERSIST : RICE_MAX;
  wire [3:0] rice_up = (rice_reg < rice_cap) ? rice_reg + 4'd1 : rice_reg;
  wire [3:0] rice_up2 = (rice_up < rice_cap) ? rice_up + 4'd1 : rice_up;
  function [RICE_VALUES-1:0] raise_hot;
    input [RICE_VALUES-1:0] hot;
    input uncapped;
    raise_hot = {
      hot[14] | hot[13], hot[12:5], hot[4] & uncapped, hot[3] | (hot[4] & !uncapped), hot[2:0], 1'b0
    };
  endfunction
  wire [RICE_VALUES-1:0] rice_up_hot = raise_hot(rice_hot_reg, rice_persist);
  wire [RICE_VALUES-1:0] rice_up2_hot = raise_hot(rice_up_hot, rice_persist);

  // Allow a raise by a code with two prefix ones above Rice parameter 4 only
  // when its suffix bits before the last four are all ones
  wire suffix_upper = upper_ones_reg || !((prefix_reg == 6'd2) && (rice_hot_reg[14:5] != 10'd0));

  // Flag the prefixes of the current code that can overflow a level, at the
  // cycle start and for each count of prefix ones that ends it in the cycle
  reg risky_now;
  reg [4:0] risky_at;
  integer l, e;
  always @(*) begin
    risky_now = 1'b0;
    risky_at  = 5'd0;
    for (l = 0; l < RICE_VALUES; l = l + 1) begin
      risky_now = risky_now || (rice_hot_reg[l] && (prefix_reg + 6'd3 >= RISKY_ONES[6*l+:6]));
      for (e = 0; e < 5; e = e + 1) begin
        risky_at[e] = risky_at[e] || (rice_hot_reg[l] &&
            (prefix_reg + e[5:0] >= RISKY_ONES[6*l+:6]));
      end
    end
  end

  wire count_fit = (count_reg <= {3'd0, s2_byp_n});
  wire advance = s2_fire && (group_kind == GROUP_REM) && !error_reg;

  // List heads and tables prepared at the previous edge
  wire first_last;
  wire second_last;
  wire [1:0] first_base;
  wire [1:0] second_base;
  wire [1:0] third_base;
  wire [1:0] load_base;
  wire [23:0] suffix_lengths;
  wire [63:0] raises;

  // Node reached after the valid bins
  wire [4:0] leaf_signs;
  wire leaf_suffix;
  wire [5:0] leaf_prefix;
  wire [5:0] leaf_suffix_left;
  wire leaf_error;
  wire [2:0] leaf_count;
  wire [3:0] leaf_bits;
  wire leaf_closed;
  wire [2:0] leaf_ones;
  wire first_end;
  wire [5:0] first_prefix;
  wire [2:0] first_count;
  wire [3:0] first_bits;
  wire first_raise;
  wire second_end;
  wire [1:0] second_prefix;
  wire [3:0] second_suffix;
  wire second_raise;

  nel_res_byp_walk u_walk (
      .group_kind      (group_kind),
      .s2_byp_bits     (s2_byp_bits),
      .s2_byp_n        (s2_byp_n),
      .count           (count_reg[2:0]),
      .count_fit       (count_fit),
      .signs           (signs_reg),
      .sign_bins       (sign_bins_reg),
      .suffix          (suffix_reg),
      .prefix          (prefix_reg),
      .group_error     (error_reg),
      .suffix_left     (suffix_left_reg),
      .suffix_low      (accumulator_reg[3:0]),
      .suffix_upper    (suffix_upper),
      .rice            (rice_reg),
      .rice_cap        (rice_cap),
      .rice_hot        (rice_hot_reg),
      .rice_up_hot     (rice_up_hot),
      .first_last      (first_last),
      .second_last     (second_last),
      .second_base     (second_base),
      .suffix_lengths  (suffix_lengths),
      .raises          (raises),
      .byp_used        (byp_used),
      .byp_done        (byp_done),
      .leaf_signs      (leaf_signs),
      .leaf_suffix     (leaf_suffix),
      .leaf_prefix     (leaf_prefix),
      .leaf_suffix_left(leaf_suffix_left),
      .leaf_error      (leaf_error),
      .leaf_count      (leaf_count),
      .leaf_bits       (leaf_bits),
      .leaf_closed     (leaf_closed),
      .leaf_ones       (leaf_ones),
      .first_end       (first_end),
      .first_prefix    (first_prefix),
      .first_count     (first_count),
      .first_bits      (first_bits),
      .first_raise     (first_raise),
      .second_end      (second_end),
      .second_prefix   (second_prefix),
      .second_suffix   (second_suffix),
      .second_raise    (second_raise)
  );

  // Group the codes closed in this cycle by the raises they made, which give
  // the Rice parameter and the raise table row of the next code
  localparam [1:0] RICE_CLASS_KEEP = 2'd0;
  localparam [1:0] RICE_CLASS_UP = 2'd1;
  localparam [1:0] RICE_CLASS_UP2 = 2'd2;
  wire [2:0] new_key = {second_end, first_raise, second_raise};
  reg [2:0] new_row;
  reg [1:0] rice_class;
  reg [3:0] rice_class_value;
  reg [RICE_VALUES-1:0] rice_class_hot;
  always @(*) begin
    case (new_key)
      3'b010: new_row = 3'd1;
      3'b100: new_row = 3'd2;
      3'b110, 3'b101: new_row = 3'd3;
      3'b111: new_row = 3'd4;
      default: new_row = 3'd0;
    endcase
    case (new_key)
      3'b010, 3'b110, 3'b101: rice_class = RICE_CLASS_UP;
      3'b111: rice_class = RICE_CLASS_UP2;
      default: rice_class = RICE_CLASS_KEEP;
    endcase
    case (rice_class)
      RICE_CLASS_UP: begin
        rice_class_value = rice_up;
        rice_class_hot   = rice_up_hot;
      end
      RICE_CLASS_UP2: begin
        rice_class_value = rice_up2;
        rice_class_hot   = rice_up2_hot;
      end
      default: begin
        rice_class_value = rice_reg;
        rice_class_hot   = rice_hot_reg;
      end
    endcase
  end

  nel_res_byp_suffix u_suffix (
      .clk           (clk),
      .prefix        (prefix_reg),
      .rice          (rice_reg),
      .rice_hot      (rice_hot_reg),
      .rice_up       (rice_up),
      .rice_up2      (rice_up2),
      .rice_up_hot   (rice_up_hot),
      .rice_up2_hot  (rice_up2_hot),
      .start_rice    (start_rice),
      .start_rice_hot(start_rice_hot),
      .first_base    (first_base),
      .second_base   (second_base),
      .third_base    (third_base),
      .load_base     (load_base),
      .advance       (advance),
      .remaining_load(remaining_load),
      .leaf_closed   (leaf_closed),
      .leaf_prefix   (leaf_prefix[1:0]),
      .leaf_ones     (leaf_ones),
      .rice_class    (rice_class),
      .new_row       (new_row),
      .suffix_lengths(suffix_lengths),
      .raises        (raises)
  );

  nel_res_byp_level u_level (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .clr                    (clr),
      .remaining_load         (remaining_load),
      .remaining_need         (remaining_need),
      .remaining_need_up      (remaining_need_up),
      .remaining_up           (remaining_up),
      .remaining_greater1_rank(remaining_greater1_rank),
      .remaining_greater1_any (remaining_greater1_any),
      .advance                (advance),
      .first_end              (first_end),
      .first_prefix           (first_prefix),
      .first_count            (first_count),
      .first_bits             (first_bits),
      .first_raise            (first_raise),
      .second_end             (second_end),
      .second_prefix          (second_prefix),
      .second_suffix          (second_suffix),
      .accumulator            (accumulator_reg),
      .rice                   (rice_reg),
      .rice_up                (rice_up),
      .first_base             (first_base),
      .second_base            (second_base),
      .third_base             (third_base),
      .load_base              (load_base),
      .first_last             (first_last),
      .second_last            (second_last),
      .level_valid            (level_valid),
      .level_rank             (level_rank),
      .level_prefix           (level_prefix),
      .level_rice             (level_rice),
      .level_suffix           (level_suffix),
      .level_base             (level_base),
      .level2_valid           (level2_valid),
      .level2_rank            (level2_rank),
      .level2_value           (level2_value)
  );

  // Mask the suffix bits of the cycle after the last close
  function [3:0] count_mask;
    input [2:0] count;
    count_mask = (count >= 3'd4) ? 4'hf : ((4'd1 << count) - 4'd1);
  endfunction

  // Flag the sign bins of the next cycle for every count of bins taken, so
  // the walk starts from flops
  reg [SIGN_FLAGS-1:0] sign_greater;
  reg [3:0] sign_greater_load;
  reg [2:0] walk_n;
  integer h;
  always @(*) begin
    for (h = 0; h < SIGN_FLAGS; h = h + 1) begin
      sign_greater[h] = (signs_reg > h[4:0]);
    end
    for (h = 0; h < 4; h = h + 1) begin
      sign_greater_load[h] = (count_value[4:0] > h[4:0]);
    end
    case (s2_byp_n)
      3'd1, 3'd2, 3'd3: walk_n = s2_byp_n;
      default: walk_n = 3'd4;
    endcase
  end

  // Advance the group state
  always @(*) begin
    count_next = count_reg;
    signs_next = signs_reg;
    sign_bins_next = sign_bins_reg;
    suffix_next = suffix_reg;
    prefix_next = prefix_reg;
    suffix_left_next = suffix_left_reg;
    accumulator_next = accumulator_reg;
    rice_next = rice_reg;
    rice_hot_next = rice_hot_reg;
    upper_ones_next = upper_ones_reg;
    risky_next = risky_reg;
    error_next = error_reg;
    if (block_start) risky_next = 1'b0;
    if (count_load) count_next = count_value;
    if (remaining_load) begin
      signs_next = count_value[4:0];
      sign_bins_next = sign_greater_load;
      suffix_next = 1'b0;
      prefix_next = 6'd0;
      accumulator_next = 16'd0;
      rice_next = start_rice;
      rice_hot_next = start_rice_hot;
      upper_ones_next = 1'b1;
    end
    if (s2_fire && (group_kind == GROUP_COUNT)) begin
      count_next = count_fit ? 6'd0 : count_reg - {3'd0, s2_byp_n};
    end
    if (advance) begin
      signs_next = leaf_signs;
      for (h = 0; h < 4; h = h + 1) begin
        sign_bins_next[h] = sign_greater[h[2:0]+walk_n];
      end
      suffix_next = leaf_suffix;
      prefix_next = leaf_prefix;
      suffix_left_next = leaf_suffix_left;
      rice_next = rice_class_value;
      rice_hot_next = rice_class_hot;
      error_next = leaf_error;
      accumulator_next = ((leaf_closed ? 16'd0 : accumulator_reg) << leaf_count) |
          {12'd0, leaf_bits};
      upper_ones_next = (upper_ones_reg || leaf_closed) &&
          ((leaf_bits | ~count_mask(leaf_count)) == 4'hf);
      if (first_end) risky_next = risky_next || risky_at[leaf_ones];
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clr) begin
      count_reg <= 6'd0;
      signs_reg <= 5'd0;
      sign_bins_reg <= 4'd0;
      suffix_reg <= 1'b0;
      prefix_reg <= 6'd0;
      suffix_left_reg <= 6'd0;
      accumulator_reg <= 16'd0;
      rice_reg <= 4'd0;
      rice_hot_reg <= 15'd1;
      upper_ones_reg <= 1'b1;
      risky_reg <= 1'b0;
      error_reg <= 1'b0;
    end else begin
      count_reg <= count_next;
      signs_reg <= signs_next;
      sign_bins_reg <= sign_bins_next;
      suffix_reg <= suffix_next;
      prefix_reg <= prefix_next;
      suffix_left_reg <= suffix_left_next;
      accumulator_reg <= accumulator_next;
      rice_reg <= rice_next;
      rice_hot_reg <= rice_hot_next;
      upper_ones_reg <= upper_ones_next;
      risky_reg <= risky_next;
      error_reg <= error_next;
    end
  end

  assign risky = risky_reg || risky_now;
  assign prefix_error = error_reg;

endmodule
