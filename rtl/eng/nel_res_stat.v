// Residual StatCoeff counters
`include "nel_defs.vh"

module nel_res_stat (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     clr,
    input  wire                     block_load,
    input  wire                     rice_persist,
    input  wire [4*`NEL_STAT_W-1:0] stat_coeff,
    input  wire [              1:0] sb_type,
    input  wire                     subblock_load,
    input  wire                     level_valid,
    input  wire [              5:0] level_prefix,
    input  wire [             15:0] level_suffix,
    output wire                     persist,
    output wire [              3:0] start_rice,
    output reg  [             14:0] start_rice_hot,
    output wire                     stat_wr_en,
    output wire [              1:0] stat_wr_idx,
    output wire [  `NEL_STAT_W-1:0] stat_wr_value
);

  localparam STAT_W = `NEL_STAT_W;
  localparam TYPES = 4;

  // Block copy of the counters and the first code of the sub-block
  reg persist_reg;
  reg [STAT_W-1:0] counter_reg[0:TYPES-1];
  reg first_reg;

  // Start the sub-block at a quarter of its counter
  wire [STAT_W-1:0] current = counter_reg[sb_type];
  wire [3:0] quarter = current[STAT_W-1:2];
  assign persist = persist_reg;
  assign start_rice = persist_reg ? quarter : 4'd0;
  integer r;
  always @(*) begin
    for (r = 0; r < 15; r = r + 1) begin
      start_rice_hot[r] = (start_rice == r[3:0]);
    end
  end

  // Update the counter from the first code. A prefix of three ones or more
  // means a value of at least 3 x 2^rice, and a prefix of none with a clear
  // top suffix bit a value below 2^(rice - 1), where rice is the quarter.
  wire top_suffix = (quarter != 4'd0) && level_suffix[quarter-4'd1];
  wire step_up = (level_prefix >= 6'd3);
  wire step_down = (level_prefix == 6'd0) && !top_suffix && (current != {STAT_W{1'b0}});
  assign stat_wr_en = persist_reg && first_reg && level_valid && !clr && (step_up || step_down);
  assign stat_wr_idx = sb_type;
  assign stat_wr_value = step_up ? current + 1'b1 : current - 1'b1;

  // Copy the counters at the handoff. The last write of the previous block can
  // land in the same cycle, so it is taken ahead of the counters.
  integer t;
  always @(posedge clk) begin
    if (!rst_n) begin
      persist_reg <= 1'b0;
      first_reg   <= 1'b0;
      for (t = 0; t < TYPES; t = t + 1) counter_reg[t] <= {STAT_W{1'b0}};
    end else begin
      if (block_load) begin
        persist_reg <= rice_persist;
        for (t = 0; t < TYPES; t = t + 1) begin
          counter_reg[t] <= (stat_wr_en && (stat_wr_idx == t[1:0])) ? stat_wr_value :
              stat_coeff[t*STAT_W+:STAT_W];
        end
      end else if (stat_wr_en) begin
        counter_reg[stat_wr_idx] <= stat_wr_value;
      end
      if (clr || block_load) first_reg <= 1'b0;
      else if (subblock_load) first_reg <= 1'b1;
      else if (level_valid) first_reg <= 1'b0;
    end
  end

endmodule
