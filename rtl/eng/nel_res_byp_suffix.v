// Residual bypass suffix preparation
`include "nel_defs.vh"

module nel_res_byp_suffix (
    input  wire        clk,
    input  wire [ 5:0] prefix,
    input  wire [ 3:0] rice,
    input  wire [14:0] rice_hot,
    input  wire [ 3:0] rice_up,
    input  wire [ 3:0] rice_up2,
    input  wire [14:0] rice_up_hot,
    input  wire [14:0] rice_up2_hot,
    input  wire [ 3:0] start_rice,
    input  wire [14:0] start_rice_hot,
    input  wire [ 1:0] first_base,
    input  wire [ 1:0] second_base,
    input  wire [ 1:0] third_base,
    input  wire [ 1:0] load_base,
    input  wire        advance,
    input  wire        remaining_load,
    input  wire        leaf_closed,
    input  wire [ 1:0] leaf_prefix,
    input  wire [ 2:0] leaf_ones,
    input  wire [ 1:0] rice_class,
    input  wire [ 2:0] new_row,
    output wire [23:0] suffix_lengths,
    output wire [63:0] raises
);

  localparam RICE_VALUES = 15;
  localparam [1:0] RICE_CLASS_UP = 2'd1;
  localparam [1:0] RICE_CLASS_UP2 = 2'd2;
  localparam LENGTH_W = 6;
  localparam RAISE_W = 16;

  `include "nel_res_rice.vh"

  // Prepare suffix lengths and raise tables for the code that is current at
  // the edge. Tables for the code that goes on and for a new code are built
  // from registers, for every Rice parameter and prefix count it can have, so
  // the late walk only selects them. A code that starts in this cycle has at
  // most three prefix ones, which keeps its tables small.
  localparam NEW_PREFIXES = 8;
  reg [15:0] raise_new[0:14];
  reg [5:0] length_keep[0:7];
  reg [15:0] raise_keep[0:7];
  reg [5:0] length_new_keep[0:NEW_PREFIXES-1];
  reg [5:0] length_new_up[0:NEW_PREFIXES-1];
  reg [5:0] length_new_up2[0:NEW_PREFIXES-1];
  reg [5:0] length_start[0:3];
  reg [5:0] length_at_next[0:3];
  reg [2:0] length_ones;

  // Build the tables apart from the late inputs below. The simulator
  // evaluates a block again whenever any of its inputs changes, and the late
  // inputs change several times in a cycle.
  integer k;
  always @(*) begin
    for (k = 0; k < 4; k = k + 1) begin
      length_start[k] = suffix_length_of(k[5:0], start_rice);
    end
    for (k = 0; k < 8; k = k + 1) begin
      length_keep[k] = suffix_length_of(prefix + k[5:0], rice);
      raise_keep[k]  = raise_table_hot(prefix + k[5:0], rice_hot, first_base);
    end
    for (k = 0; k < NEW_PREFIXES; k = k + 1) begin
      length_new_keep[k] = suffix_length_of(k[5:0], rice);
      length_new_up[k]   = suffix_length_of(k[5:0], rice_up);
      length_new_up2[k]  = suffix_length_of(k[5:0], rice_up2);
    end
    // Index the tables of a new code by list advance, raises and prefix ones
    for (k = 0; k < 3; k = k + 1) begin
      raise_new[k]    = raise_table_hot(k[5:0], rice_hot, second_base);
      raise_new[3+k]  = raise_table_hot(k[5:0], rice_up_hot, second_base);
      raise_new[6+k]  = raise_table_hot(k[5:0], rice_hot, third_base);
      raise_new[9+k]  = raise_table_hot(k[5:0], rice_up_hot, third_base);
      raise_new[12+k] = raise_table_hot(k[5:0], rice_up2_hot, third_base);
    end
  end

  // Pick the suffix lengths of the next cycle
  integer m;
  always @(*) begin
    for (m = 0; m < 4; m = m + 1) begin
      length_ones = {1'b0, leaf_prefix} + m[2:0];
      if (advance && leaf_closed) begin
        case (rice_class)
          RICE_CLASS_UP: length_at_next[m] = length_new_up[length_ones];
          RICE_CLASS_UP2: length_at_next[m] = length_new_up2[length_ones];
          default: length_at_next[m] = length_new_keep[length_ones];
        endcase
      end else if (advance) begin
        length_at_next[m] = length_keep[leaf_ones+m[2:0]];
      end else if (remaining_load) begin
        length_at_next[m] = length_start[m];
      end else begin
        length_at_next[m] = length_keep[m];
      end
    end
  end

  // Register the raise tables with a one-hot choice of row for each count
  // of prefix ones, and pick the rows after the edge. The choice depends on
  // the late bins, which can't also steer 64 table bits in the same cycle.
  localparam ROW_KEEP = 15;
  localparam ROW_LOAD = 23;
  localparam ROW_FULL = 24;
  localparam ROWS = 25;
  localparam NEW_ONES = 3;
  localparam NEW_ROWS = 5;
  reg [5:0] length_at[0:3];
  reg [15:0] raise_new_reg[0:14];
  reg [15:0] raise_keep_reg[0:7];
  reg [1:0] load_base_reg;
  reg [RICE_VALUES-1:0] load_rice_hot_reg;
  reg [ROWS-1:0] pick_next[0:3];
  reg [ROWS-1:0] pick_reg[0:3];
  reg [2:0] new_ones;
  reg [2:0] pick_keep;
  wire pick_code = advance && leaf_closed;
  wire pick_load = !advance && remaining_load;
  integer y, o;
  always @(*) begin
    for (k = 0; k < 4; k = k + 1) begin
      new_ones  = {1'b0, leaf_prefix} + k[2:0];
      pick_keep = advance ? leaf_ones + k[2:0] : k[2:0];
      for (y = 0; y < NEW_ROWS; y = y + 1) begin
        for (o = 0; o < NEW_ONES; o = o + 1) begin
          pick_next[k][y*NEW_ONES+o] = pick_code && (new_row == y[2:0]) && (new_ones == o[2:0]);
        end
      end
      for (y = 0; y < 8; y = y + 1) begin
        pick_next[k][ROW_KEEP+y] = !pick_code && !pick_load && (pick_keep == y[2:0]);
      end
      pick_next[k][ROW_LOAD] = pick_load;
      pick_next[k][ROW_FULL] = pick_code && (new_ones >= 3'd3);
    end
  end

  always @(posedge clk) begin
    for (k = 0; k < 4; k = k + 1) begin
      length_at[k] <= length_at_next[k];
      pick_reg[k]  <= pick_next[k];
    end
    for (k = 0; k < 15; k = k + 1) begin
      raise_new_reg[k] <= raise_new[k];
    end
    for (k = 0; k < 8; k = k + 1) begin
      raise_keep_reg[k] <= raise_keep[k];
    end
    load_base_reg <= load_base;
    load_rice_hot_reg <= start_rice_hot;
  end

  // Pick the raise rows of the current code
  reg [15:0] raise_at[0:3];
  integer c, w;
  always @(*) begin
    for (c = 0; c < 4; c = c + 1) begin
      raise_at[c] = {16{pick_reg[c][ROW_FULL]}} |
          ({16{pick_reg[c][ROW_LOAD]}} & raise_table_hot(c[5:0], load_rice_hot_reg, load_base_reg));
      for (w = 0; w < ROW_KEEP; w = w + 1) begin
        raise_at[c] = raise_at[c] | ({16{pick_reg[c][w]}} & raise_new_reg[w]);
      end
      for (w = 0; w < 8; w = w + 1) begin
        raise_at[c] = raise_at[c] | ({16{pick_reg[c][ROW_KEEP+w]}} & raise_keep_reg[w]);
      end
    end
  end

  // Pack the tables for the walk
  genvar n;
  generate
    for (n = 0; n < 4; n = n + 1) begin : g_pack
      assign suffix_lengths[n*LENGTH_W+:LENGTH_W] = length_at[n];
      assign raises[n*RAISE_W+:RAISE_W] = raise_at[n];
    end
  endgenerate

endmodule
