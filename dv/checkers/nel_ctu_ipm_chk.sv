// Intra mode derivation checker

module nel_ctu_ipm_chk (
    input logic       clk,
    input logic       rst_n,
    input logic [1:0] chroma_format,
    input logic       cu_nxn,
    input logic [1:0] state_reg,
    input logic [1:0] pu_reg
);

  localparam logic [1:0] ST_CHROMA = 2'd2;
  localparam logic [1:0] FORMAT_444 = 2'd3;

  logic chroma_split;
  assign chroma_split = cu_nxn && (chroma_format == FORMAT_444);

  // Keep the CU geometry of the last cycle
  logic       chroma_held_reg;
  logic       nxn_held_reg;
  logic [1:0] format_held_reg;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chroma_held_reg <= 1'b0;
    end else begin
      chroma_held_reg <= state_reg == ST_CHROMA;
    end
    nxn_held_reg    <= cu_nxn;
    format_held_reg <= chroma_format;
  end

  // Note the first reset in Verilator, which can start the registers at random values. The
  // proofs take the checks as assumptions in any state, so they must not see this flag.
`ifdef VERILATOR
  logic reset_seen = 1'b0;
  always_ff @(posedge clk) if (!rst_n) reset_seen <= 1'b1;
`else
  wire reset_seen = 1'b1;
`endif

  // Both checks hold in reset cycles too, because a reset cycle in the chroma step still writes
  // the chroma modes. Case equality and the reset flag keep them quiet before the first reset.

  // The parent holds the CU geometry while the chroma modes are taken
  a_geometry_held :
  assert property (@(posedge clk)
      !reset_seen || chroma_held_reg !== 1'b1 || state_reg !== ST_CHROMA ||
      (cu_nxn === nxn_held_reg && chroma_format === format_held_reg));

  // Only a split 4:4:4 CU counts chroma partitions past the first
  a_chroma_single :
  assert property (@(posedge clk)
      !reset_seen || state_reg !== ST_CHROMA || pu_reg === 2'd0 || chroma_split === 1'b1);

endmodule

bind nel_ctu_ipm nel_ctu_ipm_chk u_nel_ctu_ipm_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .chroma_format(chroma_format),
    .cu_nxn       (cu_nxn),
    .state_reg    (state_reg),
    .pu_reg       (pu_reg)
);
