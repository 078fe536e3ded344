// AXI4 read master for the fetch streams
module nel_fetch #(
    parameter NUM_ENGINES    = 4,
    parameter AXI_ADDR_WIDTH = 40,
    parameter AXI_ID_WIDTH   = 4,
    parameter NUM_STREAMS    = 1 + 2 * NUM_ENGINES
) (
    input  wire                                  clk,
    input  wire                                  rst_n,
    input  wire [               NUM_STREAMS-1:0] rq_valid,
    output wire [               NUM_STREAMS-1:0] rq_ready,
    input  wire [NUM_STREAMS*AXI_ADDR_WIDTH-1:0] rq_addr,
    input  wire [            NUM_STREAMS*32-1:0] rq_len,
    output wire [               NUM_STREAMS-1:0] rd_valid,
    input  wire [               NUM_STREAMS-1:0] rd_ready,
    output wire [           NUM_STREAMS*128-1:0] rd_data,
    output wire [            NUM_STREAMS*16-1:0] rd_keep,
    output wire [               NUM_STREAMS-1:0] rd_last,
    output wire [               NUM_STREAMS-1:0] rd_err,
    input  wire [               NUM_STREAMS-1:0] fl_req,
    output wire [               NUM_STREAMS-1:0] fl_busy,
    output wire                                  m_axi_arvalid,
    input  wire                                  m_axi_arready,
    output wire [              AXI_ID_WIDTH-1:0] m_axi_arid,
    output wire [            AXI_ADDR_WIDTH-1:0] m_axi_araddr,
    output wire [                           7:0] m_axi_arlen,
    output wire [                           2:0] m_axi_arsize,
    output wire [                           1:0] m_axi_arburst,
    output wire [                           3:0] m_axi_arcache,
    output wire [                           2:0] m_axi_arprot,
    input  wire                                  m_axi_rvalid,
    output wire                                  m_axi_rready,
    input  wire [              AXI_ID_WIDTH-1:0] m_axi_rid,
    input  wire [                         127:0] m_axi_rdata,
    input  wire [                           1:0] m_axi_rresp,
    input  wire                                  m_axi_rlast
);

  // Stream layout
  localparam A = AXI_ADDR_WIDTH;
  localparam FIRST_DESC = 1 + NUM_ENGINES;
  localparam SEL_WIDTH = (NUM_STREAMS > 1) ? $clog2(NUM_STREAMS) : 1;
  localparam [2:0] AXI_SIZE_16 = 3'd4;
  localparam [1:0] AXI_BURST_INCR = 2'b01;
  localparam [3:0] AXI_CACHE = 4'b0011;
  localparam [1:0] AXI_RESP_OKAY = 2'b00;
  localparam [SEL_WIDTH:0] STREAM_COUNT = NUM_STREAMS;

  // Landing buffer geometry: four slots per stream, 256-byte blocks, 64-byte for descriptors
  localparam SLOT_LOG2 = 2;
  localparam DATA_BLOCK_LOG2 = 8;
  localparam DESC_BLOCK_LOG2 = 6;

  wire [  NUM_STREAMS-1:0] cand_valid;
  wire [NUM_STREAMS*A-1:0] cand_addr;
  wire [NUM_STREAMS*8-1:0] cand_len;
  reg  [  NUM_STREAMS-1:0] cand_take;

  // Read data input register
  reg                      rready_reg;
  reg                      r_valid_reg;
  reg  [ AXI_ID_WIDTH-1:0] r_id_reg;
  reg  [            127:0] r_data_reg;
  reg                      r_err_reg;
  reg                      r_last_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rready_reg  <= 1'b0;
      r_valid_reg <= 1'b0;
    end else begin
      rready_reg  <= 1'b1;
      r_valid_reg <= m_axi_rvalid && rready_reg;
    end
  end

  always @(posedge clk) begin
    r_id_reg   <= m_axi_rid;
    r_data_reg <= m_axi_rdata;
    r_err_reg  <= (m_axi_rresp != AXI_RESP_OKAY);
    r_last_reg <= m_axi_rlast;
  end

  // Streams
  genvar s;
  generate
    for (s = 0; s < NUM_STREAMS; s = s + 1) begin : g_stream
      localparam IS_DESC = (s >= FIRST_DESC);
      nel_fetch_stream #(
          .AXI_ADDR_WIDTH(A),
          .SLOT_LOG2     (SLOT_LOG2),
          .BLOCK_LOG2    (IS_DESC ? DESC_BLOCK_LOG2 : DATA_BLOCK_LOG2)
      ) u_stream (
          .clk     (clk),
          .rst_n   (rst_n),
          .rq_valid(rq_valid[s]),
          .rq_ready(rq_ready[s]),
          .rq_addr (rq_addr[s*A+:A]),
          .rq_len  (rq_len[s*32+:32]),
          .rd_valid(rd_valid[s]),
          .rd_ready(rd_ready[s]),
          .rd_data (rd_data[s*128+:128]),
          .rd_keep (rd_keep[s*16+:16]),
          .rd_last (rd_last[s]),
          .rd_err  (rd_err[s]),
          .fl_req  (fl_req[s]),
          .fl_busy (fl_busy[s]),
          .ar_valid(cand_valid[s]),
          .ar_addr (cand_addr[s*A+:A]),
          .ar_len  (cand_len[s*8+:8]),
          .ar_take (cand_take[s]),
          .r_valid (r_valid_reg && (r_id_reg == s)),
          .r_data  (r_data_reg),
          .r_err   (r_err_reg),
          .r_last  (r_last_reg)
      );
    end
  endgenerate

  // Round-robin burst arbiter
  reg                        arvalid_reg;
  reg     [AXI_ID_WIDTH-1:0] arid_reg;
  reg     [           A-1:0] araddr_reg;
  reg     [             7:0] arlen_reg;
  reg     [   SEL_WIDTH-1:0] rr_reg;
  reg     [   SEL_WIDTH-1:0] rr_next;
  reg     [   SEL_WIDTH-1:0] grant;
  reg                        grant_valid;
  reg     [     SEL_WIDTH:0] index;
  wire                       ar_load = (!arvalid_reg || m_axi_arready) && grant_valid;

  integer                    i;

  always @* begin
    grant = {SEL_WIDTH{1'b0}};
    grant_valid = 1'b0;
    for (i = NUM_STREAMS - 1; i >= 0; i = i - 1) begin
      index = {1'b0, rr_reg} + i[SEL_WIDTH:0];
      if (index >= STREAM_COUNT) begin
        index = index - STREAM_COUNT;
      end
      if (cand_valid[index[SEL_WIDTH-1:0]]) begin
        grant = index[SEL_WIDTH-1:0];
        grant_valid = 1'b1;
      end
    end
  end

  // Hand the grant to its stream
  always @* begin
    cand_take = {NUM_STREAMS{1'b0}};
    cand_take[grant] = ar_load;
    rr_next = rr_reg;
    if (ar_load) begin
      rr_next = ({1'b0, grant} == STREAM_COUNT - 1'b1) ? {SEL_WIDTH{1'b0}} : grant + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      arvalid_reg <= 1'b0;
      rr_reg <= {SEL_WIDTH{1'b0}};
    end else begin
      rr_reg <= rr_next;
      if (ar_load) begin
        arvalid_reg <= 1'b1;
      end else if (m_axi_arready) begin
        arvalid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (ar_load) begin
      arid_reg   <= {{(AXI_ID_WIDTH - SEL_WIDTH) {1'b0}}, grant};
      araddr_reg <= cand_addr[grant*A+:A];
      arlen_reg  <= cand_len[grant*8+:8];
    end
  end

  assign m_axi_arvalid = arvalid_reg;
  assign m_axi_arid    = arid_reg;
  assign m_axi_araddr  = araddr_reg;
  assign m_axi_arlen   = arlen_reg;
  assign m_axi_arsize  = AXI_SIZE_16;
  assign m_axi_arburst = AXI_BURST_INCR;
  assign m_axi_arcache = AXI_CACHE;
  assign m_axi_arprot  = 3'b000;
  assign m_axi_rready  = rready_reg;

endmodule
