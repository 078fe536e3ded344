// Register slave unit test

module tb_csr;
  import nel_csr_model_pkg::*;

  localparam int NUM_ENGINES = 4;
  localparam int ADDR_WIDTH = 40;
  localparam int NUM_SPS = 16;
  localparam int NUM_PPS = 64;
  localparam int MAX_PIC_WIDTH = 8192;
  localparam int MAX_PIC_HEIGHT = 4320;
  localparam int RANDOM_CYCLES = 40000;
  localparam int TIMEOUT_CYCLES = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // Register bus
  logic awvalid = 1'b0;
  logic awready;
  logic [11:0] awaddr = '0;
  logic wvalid = 1'b0;
  logic wready;
  logic [31:0] wdata = '0;
  logic [3:0] wstrb = '0;
  logic bvalid;
  logic bready = 1'b0;
  logic [1:0] bresp;
  logic arvalid = 1'b0;
  logic arready;
  logic [11:0] araddr = '0;
  logic rvalid;
  logic rready = 1'b0;
  logic [31:0] rdata;
  logic [1:0] rresp;
  logic irq;

  // Scheduler side
  logic cmd_valid;
  logic cmd_ready = 1'b0;
  logic [ADDR_WIDTH-1:0] cmd_bs_addr;
  logic [31:0] cmd_bs_len;
  logic [ADDR_WIDTH-1:0] cmd_rec_addr;
  logic [31:0] cmd_rec_size;
  logic [15:0] cmd_tag;
  logic [4:0] cmd_slot;
  logic cpl_valid = 1'b0;
  logic [4:0] cpl_slot = '0;
  logic [7:0] cpl_error = '0;
  logic [31:0] cpl_err_ctu = '0;
  logic [3:0] cpl_engine = '0;
  logic [31:0] cpl_bytes = '0;
  logic [31:0] cpl_bins = '0;
  logic [31:0] cpl_cycles = '0;
  logic [31:0] cpl_rec_bytes = '0;
  logic hdr_busy = 1'b0;
  logic [NUM_ENGINES-1:0] eng_busy = '0;
  logic [NUM_ENGINES-1:0] cnt_busy = '0;
  logic [NUM_ENGINES-1:0] cnt_reg = '0;
  logic [3*NUM_ENGINES-1:0] cnt_byp = '0;
  logic [NUM_ENGINES-1:0] cnt_trm = '0;
  logic [NUM_ENGINES-1:0] cnt_pf_stall = '0;
  logic [NUM_ENGINES-1:0] cnt_fd_stall = '0;
  logic [NUM_ENGINES-1:0] cnt_rc_stall = '0;

  nel_csr #(
      .NUM_ENGINES   (NUM_ENGINES),
      .AXI_ADDR_WIDTH(ADDR_WIDTH),
      .NUM_SPS       (NUM_SPS),
      .NUM_PPS       (NUM_PPS),
      .MAX_PIC_WIDTH (MAX_PIC_WIDTH),
      .MAX_PIC_HEIGHT(MAX_PIC_HEIGHT)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(awvalid),
      .s_axil_awready(awready),
      .s_axil_awaddr (awaddr),
      .s_axil_awprot (3'b000),
      .s_axil_wvalid (wvalid),
      .s_axil_wready (wready),
      .s_axil_wdata  (wdata),
      .s_axil_wstrb  (wstrb),
      .s_axil_bvalid (bvalid),
      .s_axil_bready (bready),
      .s_axil_bresp  (bresp),
      .s_axil_arvalid(arvalid),
      .s_axil_arready(arready),
      .s_axil_araddr (araddr),
      .s_axil_arprot (3'b000),
      .s_axil_rvalid (rvalid),
      .s_axil_rready (rready),
      .s_axil_rdata  (rdata),
      .s_axil_rresp  (rresp),
      .cmd_valid     (cmd_valid),
      .cmd_ready     (cmd_ready),
      .cmd_bs_addr   (cmd_bs_addr),
      .cmd_bs_len    (cmd_bs_len),
      .cmd_rec_addr  (cmd_rec_addr),
      .cmd_rec_size  (cmd_rec_size),
      .cmd_tag       (cmd_tag),
      .cmd_slot      (cmd_slot),
      .cpl_valid     (cpl_valid),
      .cpl_slot      (cpl_slot),
      .cpl_error     (cpl_error),
      .cpl_err_ctu   (cpl_err_ctu),
      .cpl_engine    (cpl_engine),
      .cpl_bytes     (cpl_bytes),
      .cpl_bins      (cpl_bins),
      .cpl_cycles    (cpl_cycles),
      .cpl_rec_bytes (cpl_rec_bytes),
      .hdr_busy      (hdr_busy),
      .eng_busy      (eng_busy),
      .cnt_busy      (cnt_busy),
      .cnt_reg       (cnt_reg),
      .cnt_byp       (cnt_byp),
      .cnt_trm       (cnt_trm),
      .cnt_pf_stall  (cnt_pf_stall),
      .cnt_fd_stall  (cnt_fd_stall),
      .cnt_rc_stall  (cnt_rc_stall),
      .irq           (irq)
  );

  // Results
  int passed = 0;
  int failed = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("tb_csr: %s at %0t", what, $time);
    end
  endfunction

  // Pending requests of the bus master
  typedef struct {
    bit [11:0] addr;
    bit [31:0] data;
    bit [3:0]  strb;
  } write_t;

  bit [11:0] ar_queue[$];
  bit [11:0] aw_queue[$];
  write_t w_queue[$];

  // Requests launched together in one cycle
  bit combo_pending = 0;
  bit combo_read = 0;
  bit [11:0] combo_read_addr;
  bit combo_write = 0;
  write_t combo_write_req;
  bit combo_cpl = 0;
  int combo_cpl_slot;

  // Environment controls
  int cmd_ready_mode = 1;
  bit auto_cpl = 0;
  bit random_traffic = 0;
  bit events_on = 0;
  int backpressure = 0;
  int reset_hold = 0;
  bit release_pending = 0;
  bit first_access_pending = 0;

  // Monitor state
  csr_model model;
  bit [31:0] expected_read[$];
  bit [11:0] seen_aw[$];
  write_t seen_w[$];
  int inflight[$];
  int b_count = 0;
  int r_count = 0;
  bit [31:0] last_rdata;
  bit reset_sampled = 1'b1;
  bit model_irq_next;

  // Coverage of the collision rules
  int cov_read_write_same = 0;
  int cov_push_take = 0;
  int cov_push_full = 0;
  int cov_pop_empty = 0;
  int cov_land_head_read = 0;
  int cov_pop_land = 0;
  int cov_full_both = 0;
  int cov_reset_busy = 0;
  int cov_first_access = 0;
  int cov_clear_count = 0;

  // Completion payload
  function automatic cpl_t random_cpl();
    cpl_t c;
    c.error = 8'($urandom);
    c.engine = 4'($urandom);
    c.err_ctu = $urandom;
    c.bytes = $urandom;
    c.bin_count = $urandom;
    c.cycles = $urandom;
    c.rec_bytes = $urandom;
    return c;
  endfunction

  // Draw one random register operation
  function automatic void random_operation();
    int pick = $urandom_range(0, 99);
    bit [11:0] regs[] = '{
        R_ID,
        R_BUILD,
        R_MAX_SIZE,
        R_STATUS,
        R_ERR_STICKY,
        R_IRQ_EN,
        R_IRQ_STATUS,
        R_CMD_BS_LO,
        R_CMD_BS_HI,
        R_CMD_BS_LEN,
        R_CMD_REC_LO,
        R_CMD_REC_HI,
        R_CMD_REC_SIZE,
        R_CMD_TAG,
        R_CPL_INFO,
        R_CPL_ERR_CTU,
        R_CPL_BYTES,
        R_CPL_BINS,
        R_CPL_CYCLES,
        R_CPL_REC_BYTES,
        12'h00C,
        12'h0A0,
        12'h11C,
        12'h3FC
    };
    write_t w;
    w.data = $urandom;
    w.strb = 4'($urandom);
    if (pick < 30) begin
      ar_queue.push_back(regs[$urandom_range(0, regs.size()-1)] | 12'($urandom_range(0, 3)));
    end else if (pick < 38) begin
      ar_queue.push_back(12'h100 + 12'($urandom_range(0, NUM_ENGINES - 1
                         ) * 'h40) + 12'($urandom_range(0, 7) * 4));
    end else if (pick < 55) begin
      w.addr = R_CMD_PUSH;
      w.strb = 4'hF;
    end else if (pick < 70) begin
      w.addr = R_CPL_POP;
      w.strb = 4'($urandom_range(1, 15));
    end else if (pick < 85) begin
      w.addr = R_CMD_BS_LO + 12'($urandom_range(0, 6) * 4);
    end else if (pick < 89) begin
      w.addr = R_IRQ_EN;
    end else if (pick < 93) begin
      w.addr = R_ERR_STICKY;
    end else if (pick < 95) begin
      w.addr = R_CNT_CLEAR;
    end else begin
      w.addr = regs[$urandom_range(0, regs.size()-1)];
    end
    if (pick >= 38) begin
      aw_queue.push_back(w.addr);
      w_queue.push_back(w);
    end
  endfunction

  // Cycle-level monitor, model and driver
  always @(posedge clk) begin
    bit ar_fire, aw_fire, w_fire, take, performed;
    write_effect_t fx;
    bit [11:0] performed_addr;
    bit queue_was_full;
    int slot;

    ar_fire = arvalid && arready;
    aw_fire = awvalid && awready;
    w_fire  = wvalid && wready;

    // Outputs stay idle in the cycle after a reset edge
    if (!reset_sampled) begin
      check(!awready && !wready && !arready && !bvalid && !rvalid && !irq && !cmd_valid,
            "output active after a reset edge");
    end
    reset_sampled = rst_n;

    if (!rst_n) begin
      model.reset();
      expected_read.delete();
      seen_aw.delete();
      seen_w.delete();
      inflight.delete();
    end else begin
      queue_was_full = model.queue.size() == QUEUE_DEPTH;

      // Predict the read from the state before this cycle's updates
      if (ar_fire) begin
        expected_read.push_back(model.read(araddr, hdr_busy, eng_busy));
        if ({araddr[11:2], 2'b00} == R_CPL_INFO && cpl_valid && cpl_slot == 5'(model.head)) begin
          cov_land_head_read++;
        end
      end
      model_irq_next = |(model.irq_status() & model.irq_en);

      // Check the interrupt and the queue head
      check(irq == model.irq, "irq");
      check(cmd_valid == model.cmd_valid(model.queue.size(), model.occupancy), "cmd_valid");
      if (cmd_valid) begin
        automatic job_t j = model.queue[0];
        check(
            cmd_bs_addr == j.bs_addr[ADDR_WIDTH-1:0] && cmd_bs_len == j.bs_len &&
                  cmd_rec_addr == j.rec_addr[ADDR_WIDTH-1:0] && cmd_rec_size == j.rec_size &&
                  cmd_tag == j.tag && cmd_slot == 5'(model.alloc),
            "command queue head");
      end

      // Perform the write whose halves are both in
      if (aw_fire) seen_aw.push_back(awaddr);
      if (w_fire) seen_w.push_back('{addr: 12'd0, data: wdata, strb: wstrb});
      performed = 0;
      fx = '{default: 0};
      if (seen_aw.size() > 0 && seen_w.size() > 0) begin
        automatic write_t w = seen_w.pop_front();
        performed_addr = seen_aw.pop_front();
        performed = 1;
        fx = model.write(performed_addr, w.data, w.strb);
      end

      // Take a job and land a completion
      take = cmd_valid && cmd_ready;
      if (take) begin
        slot = model.take();
        inflight.push_back(slot);
      end
      if (cpl_valid) begin
        model.complete(cpl_slot,
                       '{
                           error: cpl_error,
                           engine: cpl_engine,
                           err_ctu: cpl_err_ctu,
                           bytes: cpl_bytes,
                           bin_count: cpl_bins,
                           cycles: cpl_cycles,
                           rec_bytes: cpl_rec_bytes
                       });
      end
      model.count(fx.clear, 4'(cnt_busy), 4'(cnt_reg), 12'(cnt_byp), 4'(cnt_trm), 4'(cnt_pf_stall),
                  4'(cnt_fd_stall), 4'(cnt_rc_stall));
      model.irq = model_irq_next;

      // Compare responses
      if (rvalid && rready) begin
        check(expected_read.size() > 0, "read response without request");
        if (expected_read.size() > 0) begin
          automatic bit [31:0] e = expected_read.pop_front();
          check(rdata == e, $sformatf("read data %08x, model %08x", rdata, e));
        end
        check(rresp == 2'b00, "rresp");
        last_rdata = rdata;
        r_count++;
      end
      if (bvalid && bready) begin
        check(bresp == 2'b00, "bresp");
        b_count++;
      end

      // Count collisions
      if (ar_fire && performed) cov_read_write_same++;
      if (fx.push_ok && take) cov_push_take++;
      if (fx.push_full) cov_push_full++;
      if (fx.pop_empty) cov_pop_empty++;
      if (fx.clear && (cnt_busy != 0)) cov_clear_count++;
      if (fx.pop_ok && cpl_valid) cov_pop_land++;
      if (model.queue.size() == QUEUE_DEPTH && model.occupancy == QUEUE_DEPTH) cov_full_both++;
    end

    // Drive reset
    if (reset_hold > 0) begin
      if (model.queue.size() > 0 && model.occupancy > 0) cov_reset_busy++;
      rst_n <= 1'b0;
      reset_hold--;
      release_pending = reset_hold == 0;
      awvalid <= 1'b0;
      wvalid <= 1'b0;
      arvalid <= 1'b0;
      cpl_valid <= 1'b0;
      ar_queue.delete();
      aw_queue.delete();
      w_queue.delete();
    end else if (release_pending && !rst_n) begin
      // Present an access in the first cycle after reset
      release_pending = 0;
      rst_n <= 1'b1;
      if (first_access_pending) begin
        first_access_pending = 0;
        arvalid <= 1'b1;
        araddr  <= R_ID;
        awvalid <= 1'b1;
        awaddr  <= R_CMD_TAG;
        wvalid  <= 1'b1;
        wdata   <= 32'h0000_5A5A;
        wstrb   <= 4'hF;
        cov_first_access++;
      end
    end else if (rst_n) begin
      // Random bus traffic
      if (random_traffic && ar_queue.size() + aw_queue.size() < 3) random_operation();

      // Launch a combined request once the bus is idle
      if (combo_pending && !arvalid && !awvalid && !wvalid && arready && awready && wready &&
          ar_queue.size() == 0 && aw_queue.size() == 0 && w_queue.size() == 0 && !cpl_valid) begin
        combo_pending = 0;
        if (combo_read) begin
          arvalid <= 1'b1;
          araddr  <= combo_read_addr;
        end
        if (combo_write) begin
          awvalid <= 1'b1;
          awaddr  <= combo_write_req.addr;
          wvalid  <= 1'b1;
          wdata   <= combo_write_req.data;
          wstrb   <= combo_write_req.strb;
        end
        if (combo_cpl) begin
          cpl_valid <= 1'b1;
          cpl_slot <= 5'(combo_cpl_slot);
          {cpl_error, cpl_engine, cpl_err_ctu, cpl_bytes, cpl_bins, cpl_cycles, cpl_rec_bytes} <=
              random_cpl();
          begin
            automatic int found[$] = inflight.find_first_index(x) with (x == combo_cpl_slot);
            if (found.size() > 0) inflight.delete(found[0]);
          end
        end
      end else begin
        // Address and data channels
        if (!arvalid || arready) begin
          if (ar_queue.size() > 0 && $urandom_range(0, 3) >= backpressure) begin
            arvalid <= 1'b1;
            araddr  <= ar_queue.pop_front();
          end else begin
            arvalid <= 1'b0;
          end
        end
        if (!awvalid || awready) begin
          if (aw_queue.size() > 0 && $urandom_range(0, 3) >= backpressure) begin
            awvalid <= 1'b1;
            awaddr  <= aw_queue.pop_front();
          end else begin
            awvalid <= 1'b0;
          end
        end
        if (!wvalid || wready) begin
          if (w_queue.size() > 0 && $urandom_range(0, 3) >= backpressure) begin
            automatic write_t w = w_queue.pop_front();
            wvalid <= 1'b1;
            wdata  <= w.data;
            wstrb  <= w.strb;
          end else begin
            wvalid <= 1'b0;
          end
        end

        // Completions from the scheduler stub
        cpl_valid <= 1'b0;
        if (auto_cpl && inflight.size() > 0 && $urandom_range(0, 3) == 0) begin
          automatic int k = $urandom_range(0, inflight.size() - 1);
          cpl_valid <= 1'b1;
          cpl_slot <= 5'(inflight[k]);
          {cpl_error, cpl_engine, cpl_err_ctu, cpl_bytes, cpl_bins, cpl_cycles, cpl_rec_bytes} <=
              random_cpl();
          inflight.delete(k);
        end
      end

      // Response ready and job take
      bready <= $urandom_range(0, 3) >= backpressure;
      rready <= $urandom_range(0, 3) >= backpressure;
      case (cmd_ready_mode)
        0: cmd_ready <= 1'b0;
        1: cmd_ready <= 1'b1;
        default: cmd_ready <= $urandom_range(0, 1);
      endcase

      // Counter events and status inputs
      if (events_on) begin
        cnt_busy <= NUM_ENGINES'($urandom);
        cnt_reg  <= NUM_ENGINES'($urandom);
        for (int e = 0; e < NUM_ENGINES; e++) cnt_byp[3*e+:3] <= 3'($urandom_range(0, 4));
        cnt_trm <= NUM_ENGINES'($urandom);
        cnt_pf_stall <= NUM_ENGINES'($urandom);
        cnt_fd_stall <= NUM_ENGINES'($urandom);
        cnt_rc_stall <= NUM_ENGINES'($urandom);
        hdr_busy <= 1'($urandom);
        eng_busy <= NUM_ENGINES'($urandom);
      end else begin
        cnt_busy <= '0;
        cnt_reg <= '0;
        cnt_byp <= '0;
        cnt_trm <= '0;
        cnt_pf_stall <= '0;
        cnt_fd_stall <= '0;
        cnt_rc_stall <= '0;
      end
    end
  end

  // Directed bus accesses, changed at the falling edge
  task automatic bus_write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF);
    int target;
    int waited = 0;
    @(negedge clk);
    target = b_count + 1;
    aw_queue.push_back(addr);
    w_queue.push_back('{addr: addr, data: data, strb: strb});
    while (b_count < target && waited < TIMEOUT_CYCLES) begin
      @(negedge clk);
      waited++;
    end
    check(waited < TIMEOUT_CYCLES, "write response timeout");
  endtask

  task automatic bus_read(bit [11:0] addr, output bit [31:0] data);
    int target;
    int waited = 0;
    @(negedge clk);
    target = r_count + 1;
    ar_queue.push_back(addr);
    while (r_count < target && waited < TIMEOUT_CYCLES) begin
      @(negedge clk);
      waited++;
    end
    check(waited < TIMEOUT_CYCLES, "read response timeout");
    data = last_rdata;
  endtask

  task automatic combo(bit do_read, bit [11:0] read_addr, bit do_write, bit [11:0] write_addr,
                       bit [31:0] write_data, bit do_cpl, int slot, output bit [31:0] data);
    int r_target;
    int b_target;
    int waited = 0;
    @(negedge clk);
    r_target = r_count + int'(do_read);
    b_target = b_count + int'(do_write);
    combo_read = do_read;
    combo_read_addr = read_addr;
    combo_write = do_write;
    combo_write_req = '{addr: write_addr, data: write_data, strb: 4'hF};
    combo_cpl = do_cpl;
    combo_cpl_slot = slot;
    combo_pending = 1;
    while ((combo_pending || r_count < r_target || b_count < b_target) &&
           waited < TIMEOUT_CYCLES) begin
      @(negedge clk);
      waited++;
    end
    check(waited < TIMEOUT_CYCLES, "combined access timeout");
    data = last_rdata;
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  // Complete and pop everything, then check the block is empty
  task automatic drain();
    bit [31:0] value;
    int rounds = 0;
    cmd_ready_mode = 1;
    auto_cpl = 1;
    do begin
      bus_read(R_CPL_INFO, value);
      if (value[31]) begin
        bus_write(R_CPL_POP, 32'd1);
      end
      bus_read(R_STATUS, value);
      rounds++;
    end while ((value[5:0] != 0 || value[13:8] != 0) && rounds < 400);
    check(value[5:0] == 0 && value[13:8] == 0, "drain left jobs behind");
    auto_cpl = 0;
  endtask

  task automatic apply_reset(int cycles);
    @(negedge clk);
    reset_hold = cycles;
    while (reset_hold > 0 || release_pending) @(negedge clk);
    wait_cycles(2);
  endtask

  // Test sequence
  initial begin
    bit [31:0] value;
    bit [31:0] first;
    int expected_tag;
    int popped;

    model = new(NUM_ENGINES, ADDR_WIDTH, NUM_SPS, NUM_PPS, MAX_PIC_WIDTH, MAX_PIC_HEIGHT);
    apply_reset(4);

    $display("tb_csr: identification and staging registers");
    bus_read(R_ID, value);
    check(value == 32'h4E454C43, "ID value");
    bus_read(R_BUILD, value);
    check(value == {8'h01, 8'd64, 8'd16, 8'd4}, "BUILD value");
    bus_read(R_MAX_SIZE, value);
    check(value == {16'd4320, 16'd8192}, "MAX_SIZE value");
    bus_write(R_CMD_BS_LO, 32'h1234_5678);
    bus_write(R_CMD_BS_HI, 32'hFFFF_FFAB);
    bus_write(R_CMD_REC_LO, 32'hFFFF_FFFF);
    bus_write(R_CMD_REC_SIZE, 32'h0000_1FFF);
    bus_write(R_CMD_TAG, 32'hABCD_0042, 4'b0001);
    bus_read(R_CMD_BS_HI, value);
    check(value == 32'h0000_00AB, "CMD_BS_HI keeps the address bits only");
    bus_read(R_CMD_REC_LO, value);
    check(value == 32'hFFFF_FFC0, "CMD_REC_LO low bits read zero");
    bus_read(R_CMD_REC_SIZE, value);
    check(value == 32'h0000_1FF8, "CMD_REC_SIZE low bits read zero");
    bus_read(R_CMD_TAG, value);
    check(value == 32'h0000_0042, "CMD_TAG honours wstrb");
    bus_write(R_ID, 32'h0);
    bus_write(12'h0A0, 32'hFFFF_FFFF);
    bus_read(12'h0A0, value);
    check(value == 0, "unmapped address reads zero");
    bus_read(R_ID, value);
    check(value == 32'h4E454C43, "ID ignores writes");

    $display("tb_csr: read and write in one cycle");
    bus_write(R_CMD_TAG, 32'h0000_1111);
    combo(1, R_CMD_TAG, 1, R_CMD_TAG, 32'h0000_2222, 0, 0, value);
    check(value == 32'h0000_1111, "read in the write cycle returns the old value");
    bus_read(R_CMD_TAG, value);
    check(value == 32'h0000_2222, "read after the write returns the new value");

    $display("tb_csr: push into a full queue");
    cmd_ready_mode = 0;
    for (int i = 0; i < 33; i++) begin
      bus_write(R_CMD_TAG, i);
      bus_write(R_CMD_PUSH, 32'd1);
    end
    bus_read(R_STATUS, value);
    check(value[5:0] == 32, "queue level 32");
    bus_read(R_ERR_STICKY, value);
    check(value[1:0] == 2'b01, "CMD_OVERFLOW set");
    bus_write(R_IRQ_EN, 32'h2);
    wait_cycles(3);
    check(irq == 1'b1, "irq from CMD_OVERFLOW");
    bus_write(R_ERR_STICKY, 32'h1);
    wait_cycles(3);
    check(irq == 1'b0, "irq clears with the sticky bit");
    drain();

    $display("tb_csr: pop of an empty ring");
    bus_write(R_IRQ_EN, 32'h4);
    bus_write(R_CPL_POP, 32'h0000_0100, 4'b0010);
    bus_read(R_ERR_STICKY, value);
    check(value[1] == 1'b1, "POP_EMPTY set");
    wait_cycles(3);
    check(irq == 1'b1, "irq from POP_EMPTY");
    bus_write(R_ERR_STICKY, 32'h3);
    bus_write(R_IRQ_EN, 32'h0);

    $display("tb_csr: completion landing at the head while it is read");
    cmd_ready_mode = 1;
    bus_write(R_CMD_TAG, 32'h77);
    bus_write(R_CMD_PUSH, 32'd1);
    bus_write(R_CMD_TAG, 32'h78);
    bus_write(R_CMD_PUSH, 32'd1);
    wait_cycles(4);
    combo(1, R_CPL_INFO, 0, 0, 0, 1, model.head, value);
    check(value[31] == 1'b0, "read in the landing cycle returns valid 0");
    bus_read(R_CPL_INFO, value);
    check(value[31] == 1'b1 && value[15:0] == 16'h77, "next read returns the completion");

    $display("tb_csr: pop in the cycle another completion lands");
    combo(0, 0, 1, R_CPL_POP, 32'd1, 1, (model.head + 1) % 32, value);
    bus_read(R_CPL_INFO, value);
    check(value[31] == 1'b1 && value[15:0] == 16'h78, "both the pop and the landing happen");
    bus_write(R_CPL_POP, 32'd1);
    bus_read(R_STATUS, value);
    check(value[13:8] == 0, "ring empty after both pops");

    $display("tb_csr: 32 jobs queued while 32 are in flight");
    cmd_ready_mode = 1;
    for (int i = 0; i < 64; i++) begin
      bus_write(R_CMD_TAG, 32'h1000 + i);
      bus_write(R_CMD_PUSH, 32'd1);
    end
    wait_cycles(4);
    bus_read(R_STATUS, value);
    check(value[5:0] == 32 && value[13:8] == 32, "queue and ring both hold 32 jobs");
    check(!cmd_valid, "no job offered while the ring is full");
    bus_write(R_CMD_PUSH, 32'd1);
    bus_read(R_ERR_STICKY, value);
    check(value[0] == 1'b1, "push into the full queue overflows");
    bus_write(R_ERR_STICKY, 32'h1);
    auto_cpl = 1;
    expected_tag = 32'h1000;
    popped = 0;
    while (popped < 64) begin
      bus_read(R_CPL_INFO, value);
      if (value[31]) begin
        check(value[15:0] == 16'(expected_tag), "completions in submission order");
        expected_tag++;
        popped++;
        bus_write(R_CPL_POP, 32'd1);
      end
    end
    drain();

    $display("tb_csr: counters and clear");
    events_on = 1;
    wait_cycles(50);
    for (int e = 0; e < NUM_ENGINES; e++) begin
      for (int c = 0; c < 7; c++) bus_read(12'h100 + 12'(e * 'h40 + c * 4), value);
    end
    bus_write(R_CNT_CLEAR, 32'h1);
    bus_write(R_CNT_CLEAR, 32'h2);
    events_on = 0;
    wait_cycles(3);
    bus_write(R_CNT_CLEAR, 32'h1);
    bus_read(12'h108, value);
    check(value == 0, "bypass counter cleared");

    $display("tb_csr: random traffic with reset in mid-traffic");
    for (int round = 0; round < 6; round++) begin
      events_on = 1;
      random_traffic = 1;
      auto_cpl = 1;
      cmd_ready_mode = 2;
      backpressure = round % 3;
      wait_cycles(RANDOM_CYCLES / 6);
      if (round % 2 == 1) begin
        random_traffic = 0;
        first_access_pending = 1;
        apply_reset($urandom_range(1, 4));
        wait_cycles(2);
        random_traffic = 0;
        wait_cycles(10);
        bus_read(R_CMD_TAG, value);
        check(value == 32'h0000_5A5A, "write in the first cycle after reset served");
      end
    end
    random_traffic = 0;
    events_on = 0;
    backpressure = 0;
    wait_cycles(20);
    drain();

    $display("tb_csr: coverage read-write %0d push-take %0d push-full %0d pop-empty %0d",
             cov_read_write_same, cov_push_take, cov_push_full, cov_pop_empty);
    $display("tb_csr: coverage land-head-read %0d pop-land %0d full-both %0d", cov_land_head_read,
             cov_pop_land, cov_full_both);
    $display("tb_csr: coverage reset-busy %0d first-access %0d clear-count %0d", cov_reset_busy,
             cov_first_access, cov_clear_count);
    check(cov_read_write_same > 0, "covered read and write in one cycle");
    check(cov_push_take > 0, "covered push in the take cycle");
    check(cov_push_full > 0, "covered push into a full queue");
    check(cov_pop_empty > 0, "covered pop of an empty ring");
    check(cov_land_head_read > 0, "covered landing at the head while read");
    check(cov_pop_land > 0, "covered pop while a completion lands");
    check(cov_full_both > 0, "covered 32 queued and 32 in flight");
    check(cov_reset_busy > 0, "covered reset in mid-traffic");
    check(cov_first_access > 0, "covered access in the first cycle after reset");
    check(cov_clear_count > 0, "covered clear while counting");

    $display("tb_csr: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_csr: FAILED");
    $finish;
  end

  // Watchdog
  initial begin
    repeat (2000000) @(posedge clk);
    $fatal(1, "tb_csr: watchdog expired");
  end

endmodule
