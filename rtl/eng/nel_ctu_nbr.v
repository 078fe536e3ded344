// Coding-tree neighbor storage
`include "nel_defs.vh"

module nel_ctu_nbr #(
    parameter MAX_PIC_WIDTH = 8192
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire [               2:0] log2_ctb,
    input  wire [`NEL_CTB_COL_W-1:0] ctb_x,
    input  wire                      lb_read,
    input  wire                      lb_latch,
    input  wire                      lb_write,
    input  wire                      cu_write,
    input  wire [               2:0] cu_x8,
    input  wire [               2:0] cu_y8,
    input  wire [               2:0] cu_log2,
    input  wire [               1:0] cu_depth,
    input  wire                      cu_skip,
    input  wire                      cu_skip_write,
    input  wire                      skip_write,
    input  wire                      skip_flag,
    input  wire [               2:0] skip_x8,
    input  wire [               2:0] skip_y8,
    input  wire [               2:0] skip_log2,
    output wire [              15:0] above_depth,
    output wire [              15:0] left_depth,
    output wire [               7:0] above_skip,
    output wire [               7:0] left_skip
);

  localparam LB_DEPTH = MAX_PIC_WIDTH / 64;
  localparam LB_AW = $clog2(LB_DEPTH);
  localparam LB_W = 24;

  reg     [         1:0] above_depth_reg                           [0:7];
  reg     [         1:0] left_depth_reg                            [0:7];
  reg                    above_skip_reg                            [0:7];
  reg                    left_skip_reg                             [0:7];
  reg     [    LB_W-1:0] lb_word_reg;
  reg     [LB_DEPTH-1:0] lb_valid_reg;
  reg                    lb_ok_reg;

  // Line buffer word and column of this CTU
  wire    [         3:0] ctb_cols = 4'd1 << (log2_ctb - 3'd3);
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [        11:0] col8 = {2'd0, ctb_x} << (log2_ctb - 3'd3);
  /* verilator lint_on UNUSEDSIGNAL */
  wire    [         2:0] col_offset = col8[2:0];
  wire    [   LB_AW-1:0] lb_addr = col8[LB_AW+2:3];
  wire    [    LB_W-1:0] lb_rdata;
  reg     [    LB_W-1:0] lb_wdata;
  integer                j;

  nel_ram_dp #(
      .WIDTH(LB_W),
      .DEPTH(LB_DEPTH)
  ) u_line (
      .clk    (clk),
      .wr_en  (lb_write),
      .wr_addr(lb_addr),
      .wr_data(lb_wdata),
      .rd_en  (lb_read),
      .rd_addr(lb_addr),
      .rd_data(lb_rdata)
  );

  // Read a word that no CTU has written since reset as zeros
  always @(posedge clk) begin
    if (!rst_n) begin
      lb_valid_reg <= {LB_DEPTH{1'b0}};
      lb_ok_reg    <= 1'b0;
    end else begin
      if (lb_write) begin
        lb_valid_reg[lb_addr] <= 1'b1;
      end
      if (lb_read) begin
        lb_ok_reg <= lb_valid_reg[lb_addr];
      end
    end
  end
  wire [LB_W-1:0] lb_line = lb_ok_reg ? lb_rdata : {LB_W{1'b0}};

  // Writes of the previous edge, applied one cycle late
  reg             cu_write_reg;
  reg             skip_write_reg;
  reg             skip_flag_reg;
  reg  [     2:0] skip_x8_reg;
  reg  [     2:0] skip_y8_reg;
  reg  [     2:0] skip_log2_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      cu_write_reg   <= 1'b0;
      skip_write_reg <= 1'b0;
      skip_flag_reg  <= 1'b0;
    end else begin
      cu_write_reg   <= cu_write;
      skip_write_reg <= skip_write;
      skip_flag_reg  <= skip_flag;
    end
  end

  // Take the skip position from the coding unit of the flag, since the next unit can be decided
  // at the same edge
  always @(posedge clk) begin
    skip_x8_reg   <= skip_x8;
    skip_y8_reg   <= skip_y8;
    skip_log2_reg <= skip_log2;
  end
  wire write_pending = cu_write_reg || skip_write_reg;

  // Coding unit extent in 8-sample columns and rows
  wire [3:0] cu_size8 = 4'd1 << (cu_log2 - 3'd3);
  wire [3:0] cu_x8_end = {1'b0, cu_x8} + cu_size8;
  wire [3:0] cu_y8_end = {1'b0, cu_y8} + cu_size8;
  wire [3:0] skip_size8 = 4'd1 << (skip_log2_reg - 3'd3);
  wire [3:0] skip_x8_end = {1'b0, skip_x8_reg} + skip_size8;
  wire [3:0] skip_y8_end = {1'b0, skip_y8_reg} + skip_size8;

  reg [2:0] rd_slot[0:7];
  always @(*) begin
    for (j = 0; j < 8; j = j + 1) begin
      rd_slot[j] = col_offset + j[2:0];
    end
  end

  // Stored values with the pending write applied
  reg [1:0] above_depth_view[0:7];
  reg [1:0] left_depth_view [0:7];
  reg       above_skip_view [0:7];
  reg       left_skip_view  [0:7];
  always @(*) begin
    for (j = 0; j < 8; j = j + 1) begin
      above_depth_view[j] = above_depth_reg[j];
      above_skip_view[j]  = above_skip_reg[j];
      left_depth_view[j]  = left_depth_reg[j];
      left_skip_view[j]   = left_skip_reg[j];
      if (skip_write_reg && (j[2:0] >= skip_x8_reg) && (j[3:0] < skip_x8_end)) begin
        above_skip_view[j] = skip_flag_reg;
      end
      if ((j[2:0] >= cu_x8) && (j[3:0] < cu_x8_end)) begin
        if (cu_write_reg) begin
          above_depth_view[j] = cu_depth;
          if (cu_skip_write) begin
            above_skip_view[j] = cu_skip;
          end
        end
      end
      if (skip_write_reg && (j[2:0] >= skip_y8_reg) && (j[3:0] < skip_y8_end)) begin
        left_skip_view[j] = skip_flag_reg;
      end
      if ((j[2:0] >= cu_y8) && (j[3:0] < cu_y8_end)) begin
        if (cu_write_reg) begin
          left_depth_view[j] = cu_depth;
          if (cu_skip_write) begin
            left_skip_view[j] = cu_skip;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (j = 0; j < 8; j = j + 1) begin
        above_depth_reg[j] <= 2'd0;
        above_skip_reg[j]  <= 1'b0;
        left_depth_reg[j]  <= 2'd0;
        left_skip_reg[j]   <= 1'b0;
      end
      lb_word_reg <= {LB_W{1'b0}};
    end else begin
      for (j = 0; j < 8; j = j + 1) begin
        if (write_pending) begin
          above_depth_reg[j] <= above_depth_view[j];
          above_skip_reg[j]  <= above_skip_view[j];
          left_depth_reg[j]  <= left_depth_view[j];
          left_skip_reg[j]   <= left_skip_view[j];
        end else if (lb_latch) begin
          above_depth_reg[j] <= lb_line[rd_slot[j]*3+:2];
          above_skip_reg[j]  <= lb_line[rd_slot[j]*3+2];
        end
      end
      if (lb_latch) begin
        lb_word_reg <= lb_line;
      end
    end
  end

  // Merge this CTU's bottom edge into the word
  /* verilator lint_off UNUSEDSIGNAL */
  reg [3:0] slot;
  /* verilator lint_on UNUSEDSIGNAL */
  always @(*) begin
    lb_wdata = lb_word_reg;
    for (j = 0; j < 8; j = j + 1) begin
      slot = {1'b0, col_offset} + j[3:0];
      if (j[3:0] < ctb_cols) begin
        lb_wdata[slot[2:0]*3+:2] = above_depth_view[j];
        lb_wdata[slot[2:0]*3+2]  = above_skip_view[j];
      end
    end
  end

  genvar g;
  generate
    for (g = 0; g < 8; g = g + 1) begin : g_out
      assign above_depth[g*2+:2] = above_depth_view[g];
      assign left_depth[g*2+:2]  = left_depth_view[g];
      assign above_skip[g]       = above_skip_view[g];
      assign left_skip[g]        = left_skip_view[g];
    end
  endgenerate

endmodule
