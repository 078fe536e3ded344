// Gate-level reset check of the small build

`timescale 1ns / 1ps

module nel_gate_tb;
  localparam int RESET_CYCLES = 16;
  localparam int WATCH_CYCLES = 200;
  localparam int ADDR_WIDTH = 40;
  localparam int ID_WIDTH = 4;
  localparam int NUM_CONTROLS = 11;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int passed = 0;
  int failed = 0;

  // Register slave
  logic s_axil_awvalid = 1'b0;
  wire s_axil_awready;
  logic [11:0] s_axil_awaddr = '0;
  logic [2:0] s_axil_awprot = '0;
  logic s_axil_wvalid = 1'b0;
  wire s_axil_wready;
  logic [31:0] s_axil_wdata = '0;
  logic [3:0] s_axil_wstrb = '0;
  wire s_axil_bvalid;
  logic s_axil_bready = 1'b1;
  wire [1:0] s_axil_bresp;
  logic s_axil_arvalid = 1'b0;
  wire s_axil_arready;
  logic [11:0] s_axil_araddr = '0;
  logic [2:0] s_axil_arprot = '0;
  wire s_axil_rvalid;
  logic s_axil_rready = 1'b1;
  wire [31:0] s_axil_rdata;
  wire [1:0] s_axil_rresp;

  // Memory master
  wire m_axi_arvalid;
  logic m_axi_arready = 1'b0;
  wire [ID_WIDTH-1:0] m_axi_arid;
  wire [ADDR_WIDTH-1:0] m_axi_araddr;
  wire [7:0] m_axi_arlen;
  wire [2:0] m_axi_arsize;
  wire [1:0] m_axi_arburst;
  wire [3:0] m_axi_arcache;
  wire [2:0] m_axi_arprot;
  logic m_axi_rvalid = 1'b0;
  wire m_axi_rready;
  logic [ID_WIDTH-1:0] m_axi_rid = '0;
  logic [127:0] m_axi_rdata = '0;
  logic [1:0] m_axi_rresp = '0;
  logic m_axi_rlast = 1'b0;
  wire m_axi_awvalid;
  logic m_axi_awready = 1'b0;
  wire [ID_WIDTH-1:0] m_axi_awid;
  wire [ADDR_WIDTH-1:0] m_axi_awaddr;
  wire [7:0] m_axi_awlen;
  wire [2:0] m_axi_awsize;
  wire [1:0] m_axi_awburst;
  wire [3:0] m_axi_awcache;
  wire [2:0] m_axi_awprot;
  wire m_axi_wvalid;
  logic m_axi_wready = 1'b0;
  wire [127:0] m_axi_wdata;
  wire [15:0] m_axi_wstrb;
  wire m_axi_wlast;
  logic m_axi_bvalid = 1'b0;
  wire m_axi_bready;
  logic [ID_WIDTH-1:0] m_axi_bid = '0;
  logic [1:0] m_axi_bresp = '0;
  wire irq;

  always #1.111 clk = ~clk;

  nel_top_small dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (m_axi_arready),
      .m_axi_arid    (m_axi_arid),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_arcache (m_axi_arcache),
      .m_axi_arprot  (m_axi_arprot),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (m_axi_rready),
      .m_axi_rid     (m_axi_rid),
      .m_axi_rdata   (m_axi_rdata),
      .m_axi_rresp   (m_axi_rresp),
      .m_axi_rlast   (m_axi_rlast),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awcache (m_axi_awcache),
      .m_axi_awprot  (m_axi_awprot),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .m_axi_bid     (m_axi_bid),
      .m_axi_bresp   (m_axi_bresp),
      .irq           (irq)
  );

  // Control outputs, in the order of the names below
  wire [NUM_CONTROLS-1:0] controls = {
    s_axil_awready,
    s_axil_wready,
    s_axil_arready,
    s_axil_bvalid,
    s_axil_rvalid,
    m_axi_arvalid,
    m_axi_rready,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_bready,
    irq
  };
  string names[NUM_CONTROLS] = '{
      "s_axil_awready",
      "s_axil_wready",
      "s_axil_arready",
      "s_axil_bvalid",
      "s_axil_rvalid",
      "m_axi_arvalid",
      "m_axi_rready",
      "m_axi_awvalid",
      "m_axi_wvalid",
      "m_axi_bready",
      "irq"
  };

  // Check every control output against an expected value, or only for a known value
  task automatic check_controls(string phase, bit want_low);
    for (int i = 0; i < NUM_CONTROLS; i++) begin
      logic value = controls[NUM_CONTROLS-1-i];
      if ($isunknown(value) || (want_low && value !== 1'b0)) begin
        failed++;
        $error("%s: %s is %b", phase, names[i], value);
      end else begin
        passed++;
      end
    end
  endtask

  initial begin
    $display("gate: reset held for %0d cycles from an unknown state", RESET_CYCLES);
    repeat (RESET_CYCLES) @(posedge clk);
    #0.5;
    check_controls("in reset", 1'b1);

    // Release reset and watch the outputs settle
    @(negedge clk);
    rst_n = 1'b1;
    $display("gate: reset released, watching %0d cycles", WATCH_CYCLES);
    repeat (WATCH_CYCLES) begin
      @(posedge clk);
      #0.5;
      check_controls("after reset", 1'b0);
    end

    // Read the identity register through the slave
    @(negedge clk);
    s_axil_araddr  = 12'h000;
    s_axil_arvalid = 1'b1;
    do @(posedge clk); while (s_axil_arready !== 1'b1);
    @(negedge clk);
    s_axil_arvalid = 1'b0;
    while (s_axil_rvalid !== 1'b1) @(negedge clk);
    if (s_axil_rdata === 32'h4E45_4C43) begin
      passed++;
    end else begin
      failed++;
      $error("ID read %h", s_axil_rdata);
    end
    $display("gate: identity register read %h", s_axil_rdata);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "gate: control outputs unknown or wrong");
    $finish;
  end

  // Stop a run that hangs on a handshake
  initial begin
    repeat (2250) @(posedge clk);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "gate: time-out");
  end
endmodule
