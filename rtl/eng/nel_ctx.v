// Context store
`include "nel_defs.vh"

module nel_ctx (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     abort,
    input  wire [   `NEL_CTX_W-1:0] rd0_idx,
    output wire [              6:0] rd0_state,
    output wire                     rd0_hit,
    input  wire [   `NEL_CTX_W-1:0] rd1_idx,
    output wire [              6:0] rd1_state,
    output wire                     rd1_hit,
    input  wire                     wr_pend,
    input  wire                     wr_en,
    input  wire [   `NEL_CTX_W-1:0] wr_idx,
    input  wire [              6:0] wr_state,
    input  wire                     init_start,
    input  wire [              6:0] init_qp,
    input  wire [              1:0] init_type,
    output wire                     init_done,
    input  wire                     copy_en,
    input  wire [    `NEL_OP_W-1:0] copy_op,
    output wire [4*`NEL_STAT_W-1:0] stat_coeff,
    input  wire                     stat_wr_en,
    input  wire [              1:0] stat_wr_idx,
    input  wire [  `NEL_STAT_W-1:0] stat_wr_value
);

  localparam NUM_CTX = `NEL_CTX_COUNT;
  localparam STATE_W = 7;
  localparam NUM_STAT = 4;
  localparam STAT_W = `NEL_STAT_W;

  reg     [  STATE_W-1:0] ctx_reg       [ 0:NUM_CTX-1];
  reg     [  STATE_W-1:0] ctx_next      [ 0:NUM_CTX-1];
  reg     [  STATE_W-1:0] wpp_reg       [ 0:NUM_CTX-1];
  reg     [  STATE_W-1:0] wpp_next      [ 0:NUM_CTX-1];
  reg     [  STATE_W-1:0] dep_reg       [ 0:NUM_CTX-1];
  reg     [  STATE_W-1:0] dep_next      [ 0:NUM_CTX-1];

  // StatCoeff counters of the three sets
  reg     [   STAT_W-1:0] stat_reg      [0:NUM_STAT-1];
  reg     [   STAT_W-1:0] stat_next     [0:NUM_STAT-1];
  reg     [   STAT_W-1:0] stat_wpp_reg  [0:NUM_STAT-1];
  reg     [   STAT_W-1:0] stat_wpp_next [0:NUM_STAT-1];
  reg     [   STAT_W-1:0] stat_dep_reg  [0:NUM_STAT-1];
  reg     [   STAT_W-1:0] stat_dep_next [0:NUM_STAT-1];

  wire                    ini_wr_en;
  wire    [          4:0] ini_wr_grp;
  wire    [8*STATE_W-1:0] ini_wr_states;
  integer                 i;

  nel_ctx_init u_init (
      .clk      (clk),
      .rst_n    (rst_n),
      .abort    (abort),
      .start    (init_start),
      .qp       (init_qp),
      .init_type(init_type),
      .wr_en    (ini_wr_en),
      .wr_grp   (ini_wr_grp),
      .wr_states(ini_wr_states),
      .done     (init_done)
  );

  // Read both ports and flag a pending write of the same context
  assign rd0_state = (rd0_idx < NUM_CTX) ? ctx_reg[rd0_idx] : {STATE_W{1'b0}};
  assign rd1_state = (rd1_idx < NUM_CTX) ? ctx_reg[rd1_idx] : {STATE_W{1'b0}};
  assign rd0_hit   = wr_pend && (wr_idx == rd0_idx);
  assign rd1_hit   = wr_pend && (wr_idx == rd1_idx);

  // Apply copies, initialization groups and the write port
  always @* begin
    for (i = 0; i < NUM_CTX; i = i + 1) begin
      ctx_next[i] = ctx_reg[i];
      wpp_next[i] = wpp_reg[i];
      dep_next[i] = dep_reg[i];
      if (copy_en) begin
        case (copy_op)
          `NEL_OP_WPP_SAVE: wpp_next[i] = ctx_reg[i];
          `NEL_OP_WPP_LOAD: ctx_next[i] = wpp_reg[i];
          `NEL_OP_DEP_SAVE: dep_next[i] = ctx_reg[i];
          `NEL_OP_DEP_LOAD: ctx_next[i] = dep_reg[i];
          default: begin
          end
        endcase
      end
      if (ini_wr_en && (ini_wr_grp == i[7:3])) begin
        ctx_next[i] = ini_wr_states[STATE_W*i[2:0]+:STATE_W];
      end
      if (wr_en && (wr_idx == i[7:0])) begin
        ctx_next[i] = wr_state;
      end
    end
  end

  // Copy, clear and write the counters like the contexts
  always @* begin
    for (i = 0; i < NUM_STAT; i = i + 1) begin
      stat_next[i]     = stat_reg[i];
      stat_wpp_next[i] = stat_wpp_reg[i];
      stat_dep_next[i] = stat_dep_reg[i];
      if (copy_en) begin
        case (copy_op)
          `NEL_OP_WPP_SAVE: stat_wpp_next[i] = stat_reg[i];
          `NEL_OP_WPP_LOAD: stat_next[i] = stat_wpp_reg[i];
          `NEL_OP_DEP_SAVE: stat_dep_next[i] = stat_reg[i];
          `NEL_OP_DEP_LOAD: stat_next[i] = stat_dep_reg[i];
          default: begin
          end
        endcase
      end
      if (init_start) begin
        stat_next[i] = {STAT_W{1'b0}};
      end
      if (stat_wr_en && (stat_wr_idx == i[1:0])) begin
        stat_next[i] = stat_wr_value;
      end
    end
  end

  assign stat_coeff = {stat_reg[3], stat_reg[2], stat_reg[1], stat_reg[0]};

  // Store the working set without reset, since INIT sets it before any read
  always @(posedge clk) begin
    for (i = 0; i < NUM_CTX; i = i + 1) begin
      ctx_reg[i] <= ctx_next[i];
    end
    for (i = 0; i < NUM_STAT; i = i + 1) begin
      stat_reg[i] <= stat_next[i];
    end
  end

  // Reset the saved sets, so that a load of a set that no save has written since
  // reset gives every context state 0 and every counter 0
  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < NUM_CTX; i = i + 1) begin
        wpp_reg[i] <= {STATE_W{1'b0}};
        dep_reg[i] <= {STATE_W{1'b0}};
      end
      for (i = 0; i < NUM_STAT; i = i + 1) begin
        stat_wpp_reg[i] <= {STAT_W{1'b0}};
        stat_dep_reg[i] <= {STAT_W{1'b0}};
      end
    end else begin
      for (i = 0; i < NUM_CTX; i = i + 1) begin
        wpp_reg[i] <= wpp_next[i];
        dep_reg[i] <= dep_next[i];
      end
      for (i = 0; i < NUM_STAT; i = i + 1) begin
        stat_wpp_reg[i] <= stat_wpp_next[i];
        stat_dep_reg[i] <= stat_dep_next[i];
      end
    end
  end

endmodule
