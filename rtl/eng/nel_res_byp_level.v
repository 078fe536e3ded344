// Residual bypass level list and finished levels
`include "nel_defs.vh"

module nel_res_byp_level (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        clr,
    input  wire        remaining_load,
    input  wire [15:0] remaining_need,
    input  wire [15:0] remaining_need_up,
    input  wire        remaining_up,
    input  wire [ 3:0] remaining_greater1_rank,
    input  wire        remaining_greater1_any,
    input  wire        advance,
    input  wire        first_end,
    input  wire [ 5:0] first_prefix,
    input  wire [ 2:0] first_count,
    input  wire [ 3:0] first_bits,
    input  wire        first_raise,
    input  wire        second_end,
    input  wire [ 1:0] second_prefix,
    input  wire [ 3:0] second_suffix,
    input  wire [15:0] accumulator,
    input  wire [ 3:0] rice,
    input  wire [ 3:0] rice_up,
    output reg  [ 1:0] first_base,
    output reg  [ 1:0] second_base,
    output reg  [ 1:0] third_base,
    output wire [ 1:0] load_base,
    output reg         first_last,
    output reg         second_last,
    output wire        level_valid,
    output wire [ 3:0] level_rank,
    output wire [ 5:0] level_prefix,
    output wire [ 3:0] level_rice,
    output wire [15:0] level_suffix,
    output wire [ 1:0] level_base,
    output wire        level2_valid,
    output wire [ 3:0] level2_rank,
    output wire [ 5:0] level2_value
);

  // Pick the next coefficients that need a remaining level
  function [3:0] lowest;
    input [15:0] bits;
    integer b;
    begin
      lowest = 4'd0;
      for (b = 15; b >= 0; b = b - 1) begin
        if (bits[b]) lowest = b[3:0];
      end
    end
  endfunction

  function [1:0] base_of;
    input [3:0] rank;
    input greater1_any;
    input [3:0] greater1_rank;
    base_of = (rank >= 4'd8) ? 2'd1 : (greater1_any && (rank == greater1_rank)) ? 2'd3 : 2'd2;
  endfunction

  // Coefficient list
  reg [15:0] need_reg, need_next;
  reg [3:0] greater1_rank_reg, greater1_rank_next;
  reg greater1_any_reg, greater1_any_next;

  // Finished levels, written into the bank in the next cycle
  reg level_valid_reg, level_valid_next;
  reg [3:0] level_rank_reg, level_rank_next;
  reg [5:0] level_prefix_reg, level_prefix_next;
  reg [3:0] level_rice_reg, level_rice_next;
  reg [15:0] level_suffix_reg, level_suffix_next;
  reg [1:0] level_base_reg, level_base_next;
  reg level2_valid_reg, level2_valid_next;
  reg [3:0] level2_rank_reg, level2_rank_next;
  reg [1:0] level2_prefix_reg, level2_prefix_next;
  reg [3:0] level2_rice_reg, level2_rice_next;
  reg [3:0] level2_suffix_reg, level2_suffix_next;
  reg [1:0] level2_base_reg, level2_base_next;

  // Keep the head of the list registered, so the pattern walk starts from flops
  wire [15:0] need_rest = need_reg & (need_reg - 16'd1);
  wire [15:0] need_rest2 = need_rest & (need_rest - 16'd1);
  reg [3:0] first_rank, second_rank;

  // Take finished codes off the list
  always @(*) begin
    need_next = need_reg;
    greater1_rank_next = greater1_rank_reg;
    greater1_any_next = greater1_any_reg;
    level_valid_next = 1'b0;
    level_rank_next = level_rank_reg;
    level_prefix_next = level_prefix_reg;
    level_rice_next = level_rice_reg;
    level_suffix_next = level_suffix_reg;
    level_base_next = level_base_reg;
    level2_valid_next = 1'b0;
    level2_rank_next = level2_rank_reg;
    level2_prefix_next = level2_prefix_reg;
    level2_rice_next = level2_rice_reg;
    level2_suffix_next = level2_suffix_reg;
    level2_base_next = level2_base_reg;
    if (remaining_load) begin
      need_next = remaining_up ? remaining_need_up : remaining_need;
      greater1_rank_next = remaining_greater1_rank;
      greater1_any_next = remaining_greater1_any;
    end
    if (advance && first_end) begin
      level_valid_next = 1'b1;
      level_rank_next = first_rank;
      level_prefix_next = first_prefix;
      level_rice_next = rice;
      level_suffix_next = (accumulator << first_count) | {12'd0, first_bits};
      level_base_next = first_base;
      need_next = need_rest;
    end
    if (advance && second_end) begin
      level2_valid_next = 1'b1;
      level2_rank_next = second_rank;
      level2_prefix_next = second_prefix;
      level2_rice_next = first_raise ? rice_up : rice;
      level2_suffix_next = second_suffix;
      level2_base_next = second_base;
      need_next = need_rest2;
    end
  end

  // Look up the list heads for every way the list can advance, from
  // registers, and pick one with the late advance
  wire [15:0] need_rest3 = need_rest2 & (need_rest2 - 16'd1);
  wire [15:0] need_rest4 = need_rest3 & (need_rest3 - 16'd1);
  wire [15:0] plain_rest = remaining_need & (remaining_need - 16'd1);
  wire [15:0] plain_rest2 = plain_rest & (plain_rest - 16'd1);
  wire [15:0] up_rest = remaining_need_up & (remaining_need_up - 16'd1);
  wire [15:0] up_rest2 = up_rest & (up_rest - 16'd1);

  // Resolve both loads ahead of the late greater2 bin
  wire [3:0] load_rank = remaining_up ? lowest(remaining_need_up) : lowest(remaining_need);
  wire [3:0] load_rank2 = remaining_up ? lowest(up_rest) : lowest(plain_rest);
  wire [3:0] load_rank3 = remaining_up ? lowest(up_rest2) : lowest(plain_rest2);
  wire load_last = remaining_up ? (up_rest == 16'd0) : (plain_rest == 16'd0);
  wire load_last2 = remaining_up ? (up_rest2 == 16'd0) : (plain_rest2 == 16'd0);
  wire advance_one = advance && first_end;
  wire advance_two = advance && second_end;
  reg [3:0] first_rank_next, second_rank_next;
  reg first_last_next, second_last_next;
  always @(*) begin
    if (advance_two) begin
      first_rank_next  = lowest(need_rest2);
      second_rank_next = lowest(need_rest3);
      first_last_next  = (need_rest3 == 16'd0);
      second_last_next = (need_rest4 == 16'd0);
    end else if (advance_one) begin
      first_rank_next  = lowest(need_rest);
      second_rank_next = lowest(need_rest2);
      first_last_next  = (need_rest2 == 16'd0);
      second_last_next = (need_rest3 == 16'd0);
    end else if (remaining_load) begin
      first_rank_next  = load_rank;
      second_rank_next = load_rank2;
      first_last_next  = load_last;
      second_last_next = load_last2;
    end else begin
      first_rank_next  = lowest(need_reg);
      second_rank_next = lowest(need_rest);
      first_last_next  = (need_rest == 16'd0);
      second_last_next = (need_rest2 == 16'd0);
    end
  end

  // Find the base levels of the first three list entries for every way the
  // list can advance, ahead of the late advance. The third one serves the
  // tables of a code that starts after two codes end.
  reg [1:0] base_step[0:4];
  reg [1:0] base_load_step[0:2];
  reg [1:0] first_base_next, second_base_next, third_base_next;
  always @(*) begin
    base_step[0] = base_of(lowest(need_reg), greater1_any_next, greater1_rank_next);
    base_step[1] = base_of(lowest(need_rest), greater1_any_next, greater1_rank_next);
    base_step[2] = base_of(lowest(need_rest2), greater1_any_next, greater1_rank_next);
    base_step[3] = base_of(lowest(need_rest3), greater1_any_next, greater1_rank_next);
    base_step[4] = base_of(lowest(need_rest4), greater1_any_next, greater1_rank_next);
    base_load_step[0] = base_of(load_rank, remaining_greater1_any, remaining_greater1_rank);
    base_load_step[1] = base_of(load_rank2, remaining_greater1_any, remaining_greater1_rank);
    base_load_step[2] = base_of(load_rank3, remaining_greater1_any, remaining_greater1_rank);
    if (advance_two) begin
      first_base_next  = base_step[2];
      second_base_next = base_step[3];
      third_base_next  = base_step[4];
    end else if (advance_one) begin
      first_base_next  = base_step[1];
      second_base_next = base_step[2];
      third_base_next  = base_step[3];
    end else if (remaining_load) begin
      first_base_next  = base_load_step[0];
      second_base_next = base_load_step[1];
      third_base_next  = base_load_step[2];
    end else begin
      first_base_next  = base_step[0];
      second_base_next = base_step[1];
      third_base_next  = base_step[2];
    end
  end

  always @(posedge clk) begin
    first_rank  <= first_rank_next;
    second_rank <= second_rank_next;
    first_base  <= first_base_next;
    second_base <= second_base_next;
    third_base  <= third_base_next;
    first_last  <= first_last_next;
    second_last <= second_last_next;
  end

  assign load_base = base_of(load_rank, remaining_greater1_any, remaining_greater1_rank);

  always @(posedge clk) begin
    if (!rst_n || clr) begin
      need_reg <= 16'd0;
      greater1_rank_reg <= 4'd0;
      greater1_any_reg <= 1'b0;
      level_valid_reg <= 1'b0;
      level2_valid_reg <= 1'b0;
    end else begin
      need_reg <= need_next;
      greater1_rank_reg <= greater1_rank_next;
      greater1_any_reg <= greater1_any_next;
      level_valid_reg <= level_valid_next;
      level2_valid_reg <= level2_valid_next;
    end
  end

  // Level fields are written before their valid bits rise, so they need no reset
  always @(posedge clk) begin
    level_rank_reg <= level_rank_next;
    level_prefix_reg <= level_prefix_next;
    level_rice_reg <= level_rice_next;
    level_suffix_reg <= level_suffix_next;
    level_base_reg <= level_base_next;
    level2_rank_reg <= level2_rank_next;
    level2_prefix_reg <= level2_prefix_next;
    level2_rice_reg <= level2_rice_next;
    level2_suffix_reg <= level2_suffix_next;
    level2_base_reg <= level2_base_next;
  end

  assign level_valid = level_valid_reg;
  assign level_rank = level_rank_reg;
  assign level_prefix = level_prefix_reg;
  assign level_rice = level_rice_reg;
  assign level_suffix = level_suffix_reg;
  assign level_base = level_base_reg;
  assign level2_valid = level2_valid_reg;
  assign level2_rank = level2_rank_reg;
  assign level2_value = ({4'd0, level2_prefix_reg} << level2_rice_reg) + {2'd0, level2_suffix_reg} +
      {4'd0, level2_base_reg};

endmodule
