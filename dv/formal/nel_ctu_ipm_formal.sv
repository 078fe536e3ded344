// Intra mode derivation proof harness
module nel_ctu_ipm_formal (
    input logic        clk,
    input logic        rst_n,
    input logic        abort,
    input logic [ 1:0] chroma_format,
    input logic        cu_start,
    input logic        dc_fill,
    input logic [ 3:0] cu_x4,
    input logic [ 3:0] cu_y4,
    input logic [ 2:0] cu_log2,
    input logic        cu_nxn,
    input logic        left_avail,
    input logic [ 2:0] pu_ready,
    input logic [ 3:0] prev_flags,
    input logic [ 7:0] mpm_idx,
    input logic [19:0] rem_mode,
    input logic [ 2:0] chroma_ready,
    input logic [11:0] chroma_mode
);

  localparam logic [1:0] ST_CHROMA = 2'd2;

  logic [23:0] mode_y;
  logic [23:0] mode_c;
  logic        done;

  nel_ctu_ipm dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .abort        (abort),
      .chroma_format(chroma_format),
      .cu_start     (cu_start),
      .dc_fill      (dc_fill),
      .cu_x4        (cu_x4),
      .cu_y4        (cu_y4),
      .cu_log2      (cu_log2),
      .cu_nxn       (cu_nxn),
      .left_avail   (left_avail),
      .pu_ready     (pu_ready),
      .prev_flags   (prev_flags),
      .mpm_idx      (mpm_idx),
      .rem_mode     (rem_mode),
      .chroma_ready (chroma_ready),
      .chroma_mode  (chroma_mode),
      .mode_y       (mode_y),
      .mode_c       (mode_c),
      .done         (done)
  );

  // Start in reset
  logic init = 1'b1;

  always_ff @(posedge clk) init <= 1'b0;

  always_comb begin
    if (init) assume (!rst_n);
  end

  // Reach every case of the chroma step
  wire in_chroma = rst_n && dut.state_reg == ST_CHROMA;
  wire split = cu_nxn && chroma_format == 2'd3;

  c_split_last :
  cover property (@(posedge clk) in_chroma && split && dut.pu_reg == 2'd3 && chroma_ready == 3'd4);

  c_single_taken :
  cover property (@(posedge clk) in_chroma && !split && chroma_ready != 3'd0 && done);

  c_reset_mid_split :
  cover property (@(posedge clk) !init && !rst_n && dut.state_reg == ST_CHROMA && dut.pu_reg == 2'd2);

endmodule
