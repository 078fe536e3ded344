// Top-level testbench

`timescale 1ns / 1ps

module nel_tb;
  import nel_tb_pkg::*;
  import nel_cov_pkg::*;

`ifdef NEL_LARGE
  localparam int NUM_ENGINES = 4;
  localparam int MAX_PIC_WIDTH = 8192;
`else
  localparam int NUM_ENGINES = 1;
  localparam int MAX_PIC_WIDTH = 4096;
`endif
  localparam int MAX_PIC_HEIGHT = 4320;
  longint unsigned watchdog_cycles = 400000;

  logic clk = 1'b0;
  logic rst_n;
  logic irq;

  // Run at the rated clock of 450 MHz
  localparam realtime CLK_PERIOD = 2.222;

  always #(CLK_PERIOD / 2) clk = ~clk;

  nel_axil_if axil (.clk(clk));
  nel_axi_if #(ADDR_WIDTH, ID_WIDTH) axi (.clk(clk));

  nel_top #(
      .NUM_ENGINES   (NUM_ENGINES),
      .MAX_PIC_WIDTH (MAX_PIC_WIDTH),
      .MAX_PIC_HEIGHT(MAX_PIC_HEIGHT),
      .AXI_ADDR_WIDTH(ADDR_WIDTH),
      .AXI_ID_WIDTH  (ID_WIDTH)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(axil.awvalid),
      .s_axil_awready(axil.awready),
      .s_axil_awaddr (axil.awaddr),
      .s_axil_awprot (axil.awprot),
      .s_axil_wvalid (axil.wvalid),
      .s_axil_wready (axil.wready),
      .s_axil_wdata  (axil.wdata),
      .s_axil_wstrb  (axil.wstrb),
      .s_axil_bvalid (axil.bvalid),
      .s_axil_bready (axil.bready),
      .s_axil_bresp  (axil.bresp),
      .s_axil_arvalid(axil.arvalid),
      .s_axil_arready(axil.arready),
      .s_axil_araddr (axil.araddr),
      .s_axil_arprot (axil.arprot),
      .s_axil_rvalid (axil.rvalid),
      .s_axil_rready (axil.rready),
      .s_axil_rdata  (axil.rdata),
      .s_axil_rresp  (axil.rresp),
      .m_axi_arvalid (axi.arvalid),
      .m_axi_arready (axi.arready),
      .m_axi_arid    (axi.arid),
      .m_axi_araddr  (axi.araddr),
      .m_axi_arlen   (axi.arlen),
      .m_axi_arsize  (axi.arsize),
      .m_axi_arburst (axi.arburst),
      .m_axi_arcache (axi.arcache),
      .m_axi_arprot  (axi.arprot),
      .m_axi_rvalid  (axi.rvalid),
      .m_axi_rready  (axi.rready),
      .m_axi_rid     (axi.rid),
      .m_axi_rdata   (axi.rdata),
      .m_axi_rresp   (axi.rresp),
      .m_axi_rlast   (axi.rlast),
      .m_axi_awvalid (axi.awvalid),
      .m_axi_awready (axi.awready),
      .m_axi_awid    (axi.awid),
      .m_axi_awaddr  (axi.awaddr),
      .m_axi_awlen   (axi.awlen),
      .m_axi_awsize  (axi.awsize),
      .m_axi_awburst (axi.awburst),
      .m_axi_awcache (axi.awcache),
      .m_axi_awprot  (axi.awprot),
      .m_axi_wvalid  (axi.wvalid),
      .m_axi_wready  (axi.wready),
      .m_axi_wdata   (axi.wdata),
      .m_axi_wstrb   (axi.wstrb),
      .m_axi_wlast   (axi.wlast),
      .m_axi_bvalid  (axi.bvalid),
      .m_axi_bready  (axi.bready),
      .m_axi_bid     (axi.bid),
      .m_axi_bresp   (axi.bresp),
      .irq           (irq)
  );

  // Give the saved StatCoeff counters of every engine a value above 56 before the first reset, as
  // a saved set without a reset may hold from power-up, and again at each saved_stat_write
  event saved_stat_write;

  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_saved_stat
    initial begin
      int unsigned value;
      if ($value$plusargs("SAVED_STAT=%d", value))
        forever begin
          for (int k = 0; k < 4; k++) begin
            dut.g_engine[e].u_eng.u_bin.u_ctx.stat_wpp_reg[k] = 6'(value);
            dut.g_engine[e].u_eng.u_bin.u_ctx.stat_dep_reg[k] = 6'(value);
          end
          $display("engine %0d: saved wavefront and dependent-slice counters set to %0d at %0t", e,
                   value, $time);
          @(saved_stat_write);
        end
    end
  end

  nel_mem mem;
  nel_reg_driver regs;
  nel_scoreboard board;
  nel_streams streams;
  nel_job_driver driver;
  longint unsigned cycle = 0;
  string test_name;
  string set_name;
  nel_stream_cover stream_cover = new();

  // Transform-skip cover points, made at the start so that a run without the tools reports its
  // bins unhit
  nel_ts_cov_pkg::nel_ts_cover ts_cover = new();

  // Persistent Rice cover points, made at the start for the same reason
  nel_rice_cov_pkg::nel_rice_cover rice_cover = new();
  nel_rice_cov_pkg::nel_rice_walk rice_walk = new();

  // Bypass alignment cover points, made at the start for the same reason
  nel_align_cov_pkg::nel_align_cover align_cover = new();

  // Engine counters and completion totals summed over the parts of a set
  longint unsigned set_busy, set_bins, set_pf_stall, set_fd_stall, set_rc_stall;
  longint unsigned set_cpl_bins, set_cpl_cycles, set_rec_bytes;

  // Count cycles and stop a run that makes no progress
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (mem != null && mem.cycle > last_progress + watchdog_cycles) begin
      $error("watchdog: no completion or record write for %0d cycles", watchdog_cycles);
      $display("%0d passed, %0d failed", checks_passed, checks_failed + 1);
      $fatal(1, "watchdog expired in test %s", test_name);
    end
  end

  // Check that no port offers or accepts a transfer during reset
  always @(posedge clk) begin
    if (!rst_n && cycle > 0) begin
      #0.1;
      if (axil.awready || axil.wready || axil.arready || axil.bvalid || axil.rvalid || axi.arvalid
          || axi.rready || axi.awvalid || axi.wvalid || axi.bready || irq)
        check(0, "ports idle during reset");
    end
  end

  task automatic apply_reset(int unsigned cycles);
    mem.in_reset = 1;
    rst_n <= 1'b0;
    regs.idle();
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    mem.in_reset  = 0;
    last_progress = mem.cycle;
  endtask

  task automatic expect_reg(logic [11:0] addr, logic [31:0] value, string what);
    logic [31:0] got;
    regs.read(addr, got);
    check(got === value, $sformatf("%s: read %h, expected %h", what, got, value));
  endtask

  // Poll STATUS until the masked bits match, failing after a cycle limit
  task automatic wait_status(logic [31:0] mask, logic [31:0] want, longint unsigned limit,
                             string what, output logic [31:0] value);
    longint unsigned start = mem.cycle;
    forever begin
      regs.read(REG_STATUS, value);
      if ((value & mask) == want) return;
      if (mem.cycle - start > limit) begin
        check(0, $sformatf("%s within %0d cycles, status %h", what, limit, value));
        return;
      end
      repeat (32) @(posedge clk);
    end
  endtask

  function automatic logic [11:0] eng_reg(int unsigned engine, logic [11:0] offset);
    return REG_ENG_BASE + REG_ENG_STRIDE * engine + offset;
  endfunction

  // Access unit with an access unit delimiter only, which the header path completes with no slice
  function automatic nel_job empty_job(int unsigned index);
    nel_job job = new();
    byte unsigned bytes[$] = '{8'h00, 8'h00, 8'h00, 8'h01, 8'h46, 8'h01, 8'h50};
    job.bs_addr = 40'h01_0000_0000 + 64'(index) * 4096;
    job.bs_len = bytes.size();
    job.rec_size = 4096;
    job.name = $sformatf("empty%0d", index);
    mem.load(job.bs_addr, bytes);
    streams.place(job);
    return job;
  endfunction

  task automatic check_empty_completion(nel_job job, nel_completion done);
    check(done.tag == job.tag, $sformatf("%s: tag %h in order", job.name, done.tag));
    check(done.error == ERR_NO_SLICE, $sformatf("%s: no-slice error, got %h", job.name, done.error
          ));
    check(done.engine == 15, $sformatf("%s: not dispatched", job.name));
    check(done.bin_count == 0 && done.cycles == 0, $sformatf("%s: no bins or cycles", job.name));
    check(done.err_ctu == 32'hFFFF_FFFF, $sformatf("%s: error not tied to a CTU", job.name));
  endtask

  // Jobs of the manifest given with +MANIFEST
  task automatic load_jobs(ref nel_job jobs[$]);
    string manifest;
    if (!$value$plusargs("MANIFEST=%s", manifest)) begin
      check(0, $sformatf("test %s needs +MANIFEST", test_name));
      return;
    end
    streams.load_manifest(manifest, jobs);
    foreach (jobs[i]) streams.place(jobs[i]);
    $display("test %s: %0d jobs from %s", test_name, jobs.size(), manifest);
    check(jobs.size() > 0, "manifest lists jobs");
  endtask

  // Engine counters and completion totals, with the targets where the set has them
  task automatic report_perf(string label, real bins_target, real stall_target);
    logic [31:0] busy, reg_bins, byp_bins, trm_bins, pf_stall, fd_stall, rc_stall;
    real rate, stall_share;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      regs.read(eng_reg(e, ENG_BUSY), busy);
      regs.read(eng_reg(e, ENG_REG_BINS), reg_bins);
      regs.read(eng_reg(e, ENG_BYP_BINS), byp_bins);
      regs.read(eng_reg(e, ENG_TRM_BINS), trm_bins);
      regs.read(eng_reg(e, ENG_PF_STALL), pf_stall);
      regs.read(eng_reg(e, ENG_FD_STALL), fd_stall);
      regs.read(eng_reg(e, ENG_RC_STALL), rc_stall);
      if (busy == 0) begin
        $display("perf: %s engine %0d idle", label, e);
        continue;
      end
      rate = real'(reg_bins + byp_bins + trm_bins) / real'(busy);
      stall_share = real'(pf_stall) / real'(busy);
      set_busy += busy;
      set_bins += reg_bins + byp_bins + trm_bins;
      set_pf_stall += pf_stall;
      set_fd_stall += fd_stall;
      set_rc_stall += rc_stall;
      $display(
          "perf: %s engine %0d busy %0d regular %0d bypass %0d terminate %0d prefetch stalls %0d feed stalls %0d record stalls %0d",
          label, e, busy, reg_bins, byp_bins, trm_bins, pf_stall, fd_stall, rc_stall);
      if (bins_target > 0.0)
        $display(
            "perf: %s engine %0d bins per busy cycle %.3f target %.2f %s",
            label,
            e,
            rate,
            bins_target,
            rate >= bins_target ? "met" : "missed"
        );
      else $display("perf: %s engine %0d bins per busy cycle %.3f", label, e, rate);
      if (stall_target > 0.0)
        $display(
            "perf: %s engine %0d prefetch stall share %.3f target below %.2f %s",
            label,
            e,
            stall_share,
            stall_target,
            stall_share < stall_target ? "met" : "missed"
        );
      else $display("perf: %s engine %0d prefetch stall share %.3f", label, e, stall_share);
      check(driver.engine_cycles[e] == 0 || driver.engine_cycles[e] <= busy, $sformatf(
            "engine %0d completion cycles within its busy counter", e));
    end
    if (driver.total_bins > 0) begin
      $display("perf: %s completions bins %0d cycles %0d bins per busy cycle %.3f", label,
               driver.total_bins, driver.total_cycles,
               real'(driver.total_bins) / real'(driver.total_cycles));
      $display("perf: %s record bytes per bin %.3f", label,
               real'(driver.total_rec_bytes) / real'(driver.total_bins));
    end
    set_cpl_bins += driver.total_bins;
    set_cpl_cycles += driver.total_cycles;
    set_rec_bytes += driver.total_rec_bytes;
  endtask

  // Sums of the parts of a set, against the targets of the set
  task automatic report_set(string label, real bins_target, real stall_target);
    real rate, stall_share;
    if (set_busy == 0 || set_cpl_bins == 0) begin
      check(0, $sformatf("set %s has busy cycles and bins to report", label));
      return;
    end
    rate = real'(set_bins) / real'(set_busy);
    stall_share = real'(set_pf_stall) / real'(set_busy);
    $display(
        "perf: %s whole set busy %0d bins %0d prefetch stalls %0d feed stalls %0d record stalls %0d",
        label, set_busy, set_bins, set_pf_stall, set_fd_stall, set_rc_stall);
    if (bins_target > 0.0)
      $display(
          "perf: %s whole set bins per busy cycle %.3f target %.2f %s",
          label,
          rate,
          bins_target,
          rate >= bins_target ? "met" : "missed"
      );
    else $display("perf: %s whole set bins per busy cycle %.3f", label, rate);
    if (stall_target > 0.0)
      $display(
          "perf: %s whole set prefetch stall share %.3f target below %.2f %s",
          label,
          stall_share,
          stall_target,
          stall_share < stall_target ? "met" : "missed"
      );
    else $display("perf: %s whole set prefetch stall share %.3f", label, stall_share);
    $display("perf: %s whole set completions bins %0d cycles %0d record bytes per bin %.3f", label,
             set_cpl_bins, set_cpl_cycles, real'(set_rec_bytes) / real'(set_cpl_bins));
  endtask

  // Sets held to the QP 22 and QP 37 targets, the 4:2:2 and 4:4:4 ones as the 4:2:0 ones
  function automatic bit held_q22(string label);
    return label == "q22" || label == "gop_q22" || label == "gop16_q22" || label == "gop32_q22" ||
        label == "perf422_q22" || label == "perf444_q22";
  endfunction

  function automatic bit held_q37(string label);
    return label == "q37" || label == "gop_q37" || label == "gop16_q37" || label == "gop32_q37" ||
        label == "perf422_q37" || label == "perf444_q37";
  endfunction

  function automatic real bins_target_of(string label);
    if (held_q22(label)) return 1.0;
    if (held_q37(label)) return 0.8;
    return 0.0;
  endfunction

  function automatic real stall_target_of(string label);
    if (held_q22(label)) return 0.10;
    return 0.0;
  endfunction

  // Source of a natural stream job, the name up to its first underscore
  function automatic string source_of(nel_job job);
    for (int i = 0; i < job.name.len(); i++) begin
      if (job.name[i] == "_") return job.name.substr(0, i - 1);
    end
    return job.name;
  endfunction

  localparam int STALL_ROWS = 12;

  // Run the jobs of each source on their own and report each, then the whole set
  task automatic run_per_source(nel_job jobs[$]);
    string sources[$];
    foreach (jobs[i]) begin
      bit known = 0;
      foreach (sources[s]) if (sources[s] == source_of(jobs[i])) known = 1;
      if (!known) sources.push_back(source_of(jobs[i]));
    end
    foreach (sources[s]) begin
      nel_job part[$];
      longint unsigned busy_before = set_busy;
      longint unsigned stall_before = set_pf_stall;
      foreach (jobs[i]) if (source_of(jobs[i]) == sources[s]) part.push_back(jobs[i]);
      $display("test %s: %0d jobs of source %s", test_name, part.size(), sources[s]);
      regs.write(REG_CNT_CLEAR, 32'h1);
      nel_stall_pkg::clear();
      driver.total_bins = 0;
      driver.total_cycles = 0;
      driver.total_rec_bytes = 0;
      for (int e = 0; e < 16; e++) begin
        driver.engine_bins[e]   = 0;
        driver.engine_cycles[e] = 0;
      end
      driver.run(part);
      report_perf({set_name, " ", sources[s]}, bins_target_of(set_name), stall_target_of(set_name));

      // Break the source's prefetch stalls down by syntax point
      check(nel_stall_pkg::stall_total + nel_stall_pkg::open_total == set_pf_stall - stall_before,
            $sformatf("stall monitor counts %0d stalls of source %s, counters %0d",
                      nel_stall_pkg::stall_total + nel_stall_pkg::open_total, sources[s],
                      set_pf_stall - stall_before));
      nel_stall_pkg::report({set_name, " ", sources[s]}, set_busy - busy_before, STALL_ROWS);
    end
    report_set(set_name, bins_target_of(set_name), stall_target_of(set_name));
  endtask

  // Registers: identity, staging fields, sticky bits and interrupt
  task automatic test_registers();
    $display("test registers: identity and build");
    expect_reg(REG_ID, 32'h4E45_4C43, "ID");
    expect_reg(REG_BUILD, {8'h01, 8'd64, 8'd16, 8'(NUM_ENGINES)}, "BUILD");
    expect_reg(REG_MAX_SIZE, {16'(MAX_PIC_HEIGHT), 16'(MAX_PIC_WIDTH)}, "MAX_SIZE");
    expect_reg(12'h7F0, 32'h0, "unmapped address");

    $display("test registers: staging fields");
    regs.write(REG_CMD_BS_LO, 32'hDEAD_BEEF);
    expect_reg(REG_CMD_BS_LO, 32'hDEAD_BEEF, "CMD_BS_LO");
    regs.write(REG_CMD_BS_LO, 32'h1234_5678, 4'b0010);
    expect_reg(REG_CMD_BS_LO, 32'hDEAD_56EF, "CMD_BS_LO byte strobe");
    regs.write(REG_CMD_REC_LO, 32'hFFFF_FFFF);
    expect_reg(REG_CMD_REC_LO, 32'hFFFF_FFC0, "CMD_REC_LO alignment");
    regs.write(REG_CMD_REC_SIZE, 32'h0000_1237);
    expect_reg(REG_CMD_REC_SIZE, 32'h0000_1230, "CMD_REC_SIZE alignment");
    regs.write(REG_CMD_BS_HI, 32'hFFFF_FFFF);
    expect_reg(REG_CMD_BS_HI, 32'h0000_00FF, "CMD_BS_HI width");
    regs.write(REG_CMD_TAG, 32'hFFFF_FFFF);
    expect_reg(REG_CMD_TAG, 32'h0000_FFFF, "CMD_TAG width");

    $display("test registers: pop of an empty ring and the interrupt");
    expect_reg(REG_ERR_STICKY, 32'h0, "no sticky error after reset");
    regs.write(REG_CPL_POP, 32'h1);
    expect_reg(REG_ERR_STICKY, 32'h2, "POP_EMPTY set");
    check(irq == 0, "irq low while disabled");
    regs.write(REG_IRQ_EN, 32'h4);
    repeat (3) @(posedge clk);
    check(irq == 1, "irq high for enabled POP_EMPTY");
    regs.write(REG_ERR_STICKY, 32'h2);
    expect_reg(REG_ERR_STICKY, 32'h0, "POP_EMPTY cleared");
    repeat (3) @(posedge clk);
    check(irq == 0, "irq low after clear");
    regs.write(REG_IRQ_EN, 32'h0);
  endtask

  // Queues: overflow, in-order completions, and the ring holding jobs back
  task automatic test_queues();
    nel_job queued[$];
    nel_completion done;
    logic [31:0] value;

    $display("test queues: fill the completion ring without popping");
    for (int i = 0; i < 32; i++) begin
      queued.push_back(empty_job(i));
      regs.push_job(queued[$]);
    end
    wait_status(32'h0000_3F3F, 32'h0000_2000, 100000, "ring full and queue empty", value);
    check(value[16] == 1, "head valid with a full ring");

    $display("test queues: 32 more jobs wait in the command queue");
    for (int i = 32; i < 64; i++) begin
      queued.push_back(empty_job(i));
      regs.push_job(queued[$]);
    end
    regs.read(REG_STATUS, value);
    check(value[5:0] == 32, $sformatf("command queue holds 32, level %0d", value[5:0]));
    check(value[13:8] == 32, "ring still full");
    expect_reg(REG_ERR_STICKY, 32'h0, "no overflow at 32 queued");

    $display("test queues: a push into the full queue is dropped");
    begin
      nel_job extra = empty_job(64);
      regs.push_job(extra);
      streams.next_tag--;
    end
    expect_reg(REG_ERR_STICKY, 32'h1, "CMD_OVERFLOW set");
    regs.write(REG_ERR_STICKY, 32'h1);

    $display("test queues: pop everything in submission order");
    foreach (queued[i]) begin
      driver.pop(done);
      check_empty_completion(queued[i], done);
    end
    regs.read(REG_STATUS, value);
    check(value[5:0] == 0 && value[13:8] == 0, "queues empty at the end");
    regs.read(REG_CPL_INFO, value);
    check(value[31] == 0, "no completion left");
  endtask

  // Reset in mid-traffic, then an access in the first cycle after reset
  task automatic test_reset();
    nel_job job;
    nel_completion done;
    logic [31:0] value;
    $display("test reset: reset while jobs are in flight");
    for (int i = 0; i < 8; i++) begin
      job = empty_job(100 + i);
      regs.push_job(job);
    end
    repeat ($urandom_range(40, 5)) @(posedge clk);
    apply_reset(4);

    $display("test reset: read in the first cycle after reset");
    regs.read(REG_ID, value);
    check(value == 32'h4E45_4C43, "ID readable in the first cycle after reset");
    regs.read(REG_STATUS, value);
    check(value[5:0] == 0 && value[13:8] == 0, "queues empty after reset");
    expect_reg(REG_ERR_STICKY, 32'h0, "sticky bits cleared by reset");

    $display("test reset: a job after reset completes");
    streams.next_tag = 0;
    job = empty_job(120);
    regs.push_job(job);
    driver.pop(done);
    check_empty_completion(job, done);
  endtask

  // Read error on one job, then a good job on the same stream
  task automatic test_read_error();
    nel_job bad;
    nel_job good;
    nel_completion done;
    $display("test read error: error response on the access unit");
    bad = empty_job(200);
    mem.inject_read_error(-1, bad.bs_addr, bad.bs_addr + 16);
    good = empty_job(201);
    regs.push_job(bad);
    regs.push_job(good);
    driver.pop(done);
    check(done.tag == bad.tag, "failed job completes first");
    check(done.error == ERR_AXI_READ, $sformatf("read error reported, got %h", done.error));
    pop_good_empty(good);
    mem.clear_read_errors();
  endtask

  task automatic pop_good_empty(nel_job good);
    nel_completion done;
    driver.pop(done);
    check_empty_completion(good, done);
  endtask

  // Streams of a manifest: natural, damaged, PPS rewrite and the large build's parallel set
  task automatic test_manifest();
    nel_job jobs[$];
    load_jobs(jobs);
    if (jobs.size() == 0) return;
    foreach (jobs[i]) stream_cover.sample_entry(jobs[i]);
    foreach (jobs[i]) stream_cover.sample_formats(jobs[i], 0);
    regs.write(REG_CNT_CLEAR, 32'h1);
    driver.sample_status = NUM_ENGINES > 1;
    if ($test$plusargs("PER_SOURCE")) begin
      run_per_source(jobs);
    end else if ($test$plusargs("SERIAL")) begin
      // Push each job only after the previous one has completed
      foreach (jobs[i]) begin
        nel_job one[$] = '{jobs[i]};
        driver.run(one);
      end
    end else begin
      driver.run(jobs);
    end
    $display("test %s: %0d jobs and %0d record words compared", test_name, board.compared_jobs,
             board.compared_words);
    sample_ts(jobs);
    if (!$test$plusargs("PER_SOURCE"))
      report_perf(set_name, bins_target_of(set_name), stall_target_of(set_name));
    if (test_name == "rewrite") check_rewrite_overlap(jobs);
    if (test_name == "large") begin
      int unsigned used = 0;
      for (int e = 0; e < NUM_ENGINES; e++) if (board.engine_jobs[e] > 0) used++;
      $display("test large: %0d engines used, at most %0d busy at once", used,
               driver.max_busy_engines);
      check(used == NUM_ENGINES, $sformatf("every engine decoded pictures, %0d did", used));
      check(driver.max_busy_engines == NUM_ENGINES, $sformatf(
            "all engines busy at once, at most %0d seen", driver.max_busy_engines));
    end
  endtask

  // Start-up cycles: every picture alone on an idle engine, then all pictures queued together
  task automatic test_startup();
    nel_job alone[$];
    nel_job queued[$];
    int faults;
    load_jobs(alone);
    if (alone.size() == 0) return;
    load_jobs(queued);
    $display("test startup: %0d pictures one at a time", alone.size());
    foreach (alone[i]) begin
      nel_job one[$] = '{alone[i]};
      driver.run(one);
    end
    $display("test startup: %0d pictures queued together", queued.size());
    driver.run(queued);
    $display("test startup: %0d jobs and %0d record words compared", board.compared_jobs,
             board.compared_words);
    faults = nel_startup_pkg::report();
    check(faults == 0, $sformatf(
          "every picture and segment start has its first bin, %0d faults", faults));
  endtask

  // Sample the transform-skip, Rice and alignment cover points from the records the block wrote,
  // then drop the copies
  function automatic void sample_ts(ref nel_job jobs[$]);
    foreach (jobs[i]) begin
      if (jobs[i].got_words.size() == 0) continue;
      if (nel_ts_cov_pkg::nel_ts_cover::wants(jobs[i].got_words))
        ts_cover.sample_job(jobs[i].got_words);
      check_rice(jobs[i]);
      jobs[i].got_words.delete();
    end
  endfunction

  // Follow the Rice parameters and counters through the records the block wrote, hold them to the
  // model's figures of the job, and sample the Rice cover points
  function automatic void check_rice(nel_job job);
    nel_rice_cov_pkg::nel_rice_figures figures = rice_walk.walk(job.got_words);
    string names[3] = '{
        nel_rice_cov_pkg::RICE_MAX, nel_rice_cov_pkg::STAT_MAX, nel_rice_cov_pkg::RICE_ABOVE4
    };
    longint found[3] = '{figures.rice_max, figures.stat_max, figures.above4};
    if (job.exp_error == 0) begin
      foreach (names[n]) begin
        check(job.model_stats.exists(names[n]), $sformatf("%s: model gives %s", job.name, names[n]));
        if (job.model_stats.exists(names[n]))
          check(job.model_stats[names[n]] == found[n], $sformatf(
                "%s: %s from the records %0d, model %0d", job.name, names[n], found[n],
                job.model_stats[names[n]]));
      end
    end
    if (figures.tool && $test$plusargs("RICE_CARRIED"))
      check(figures.wpp_carries > 0 && figures.dep_carries > 0, $sformatf(
            "%s: nonzero counters carried %0d times over a row and %0d times into a dependent segment",
            job.name, figures.wpp_carries, figures.dep_carries));
    rice_cover.sample_job(figures);
    check_align(job, figures);
  endfunction

  // Count the aligned groups in the records the block wrote, hold them to the model's figure of
  // the job, and sample the alignment cover points
  function automatic void check_align(nel_job job, nel_rice_cov_pkg::nel_rice_figures figures);
    string name = nel_align_cov_pkg::ALIGNED_GROUPS;
    longint found = figures.align ? figures.escape_blocks : 0;
    if (job.exp_error == 0) begin
      check(job.model_stats.exists(name), $sformatf("%s: model gives %s", job.name, name));
      if (job.model_stats.exists(name))
        check(job.model_stats[name] == found, $sformatf(
              "%s: %s from the records %0d, model %0d", job.name, name, found,
              job.model_stats[name]));
    end
    if (figures.align && job.exp_error == 0 && $test$plusargs("ALIGN_SEGMENTS"))
      check(figures.escape_segments == figures.segments, $sformatf(
            "%s: %0d of %0d slice segments have an aligned group", job.name,
            figures.escape_segments, figures.segments));
    align_cover.sample_job(figures);
    if (figures.align && job.completion_match)
      align_cover.sample_completion(job.got_error, job.exp_group_abort);
  endfunction

  // A later access unit's header section is written while an earlier picture is still being written
  task automatic check_rewrite_overlap(nel_job jobs[$]);
    int unsigned overlaps = 0;
    for (int i = 0; i + 1 < jobs.size(); i++) begin
      if (mem.allow_first[jobs[i+1].region] < mem.allow_last[jobs[i].region]) overlaps++;
    end
    $display("test rewrite: %0d of %0d pictures had the next PPS parsed while they decoded",
             overlaps, jobs.size() - 1);
    check(overlaps > 0, "a PPS was rewritten while a picture that used it was decoding");

    // Require the overlap at every picture when asked
    if ($test$plusargs("REWRITE_ALL"))
      check(overlaps == jobs.size() - 1, $sformatf(
            "every picture had the next PPS parsed while it decoded, %0d of %0d did", overlaps,
            jobs.size() - 1));
    stream_cover.sample_rewrite(overlaps > 0);
  endtask

  // Draw a choice of the random tests from a stream seed, the same in both simulators
  function automatic int unsigned seed_draw(int unsigned seed, int unsigned salt);
    int unsigned x = seed * 32'h9E37_79B9 + salt * 32'h85EB_CA6B + 1;
    for (int r = 0; r < 3; r++) begin
      x ^= x << 13;
      x ^= x >> 17;
      x ^= x << 5;
    end
    return x;
  endfunction

  // Write the options of an encoder command line to a file
  function automatic void save_options(string path, string command);
    string prefix = "nelmodel encode ";
    int fd = $fopen(path, "w");
    check(fd != 0, $sformatf("%s opens", path));
    if (fd == 0) return;
    if (command.substr(0, prefix.len() - 1) == prefix)
      command = command.substr(prefix.len(), command.len() - 1);
    $fdisplay(fd, "%s", command);
    $fclose(fd);
  endfunction

  // Flip one bit in the slice data of one access unit and decode the stream again
  task automatic damage_stream(int unsigned seed, longint unsigned base, string name,
                               ref nel_job jobs[$], output string what);
    byte unsigned bytes[$];
    longint unsigned data_lo[$], data_hi[$];
    longint unsigned lo, hi, addr;
    int unsigned j, s, w, bit_index;
    int value;
    what = "";
    j = seed_draw(seed, 1) % jobs.size();
    w = 0;
    while (w < jobs[j].exp_hdr_words) begin
      if (jobs[j].exp_words[w][7:0] == 8'h04 && !jobs[j].exp_words[w][63]) begin
        lo = jobs[j].exp_words[w+1][39:0];
        hi = jobs[j].exp_words[w+2][39:0];
        if (hi > lo) begin
          data_lo.push_back(lo);
          data_hi.push_back(hi);
        end
      end
      w += 1 + jobs[j].exp_words[w][19:8];
    end
    if (data_lo.size() == 0) return;
    s = seed_draw(seed, 2) % data_lo.size();
    addr = data_lo[s] + seed_draw(seed, 3) % (data_hi[s] - data_lo[s]);
    bit_index = seed_draw(seed, 4) % 8;
    what = $sformatf("job %0d segment %0d byte %0d bit %0d", j, s, addr - base, bit_index);

    // Put the damaged stream back into the model and decode it
    value = nelmodel_stream_byte(0);
    while (value >= 0) begin
      bytes.push_back(value[7:0]);
      value = nelmodel_stream_byte(bytes.size());
    end
    bytes[addr-base] ^= 8'(1 << bit_index);
    nelmodel_stream_reset();
    foreach (bytes[i]) nelmodel_stream_push(bytes[i]);
    jobs.delete();
    streams.load_model_stream(base, MAX_PIC_WIDTH, MAX_PIC_HEIGHT, name, jobs);
  endtask

  // Random-syntax streams from the model's encoder over every encoder option
  task automatic test_random();
    nel_random_stream params = new();
    nel_job batch[$];
    int unsigned count = 6;
    int unsigned seed = 1;
    int unsigned inter = 0;
    int unsigned format = 0;
    int unsigned ts_tools = 0;
    int unsigned rice = 0;
    int unsigned align = 0;
    int unsigned batch_size = 1;
    int unsigned damage_percent = 0;
    int unsigned read_error_percent = 0;
    int unsigned read_errors = 0;
    int unsigned rec_short_percent = 0;
    int unsigned write_error_percent = 0;
    int unsigned write_errors = 0;
    int unsigned bs_read_error_percent = 0;
    string stream_dir = "";
    string stream_file = "";
    string spacing;
    void'($value$plusargs("RANDOM_COUNT=%d", count));
    void'($value$plusargs("RANDOM_SEED=%d", seed));
    void'($value$plusargs("RANDOM_INTER=%d", inter));
    void'($value$plusargs("RANDOM_FORMAT=%d", format));
    void'($value$plusargs("RANDOM_TS=%d", ts_tools));
    void'($value$plusargs("RANDOM_RICE=%d", rice));
    void'($value$plusargs("RANDOM_ALIGN=%d", align));
    void'($value$plusargs("RANDOM_BATCH=%d", batch_size));
    void'($value$plusargs("RANDOM_DAMAGE=%d", damage_percent));
    void'($value$plusargs("RANDOM_READ_ERRORS=%d", read_error_percent));
    void'($value$plusargs("RANDOM_REC_SHORT=%d", rec_short_percent));
    void'($value$plusargs("RANDOM_WRITE_ERRORS=%d", write_error_percent));
    void'($value$plusargs("RANDOM_BS_READ_ERRORS=%d", bs_read_error_percent));
    void'($value$plusargs("STREAM_DIR=%s", stream_dir));
    void'($value$plusargs("RANDOM_FILE=%s", stream_file));
    if ($value$plusargs("RANDOM_TILES=%s", spacing))
      params.spacing_mode = spacing == "uniform" ? SPACING_UNIFORM :
          spacing == "nonuniform" ? SPACING_NONUNIFORM : SPACING_ANY;
    params.inter_mode = inter != 0;
    params.format_mode = format != 0;
    params.ts_tools_mode = ts_tools != 0;
    params.rice_mode = rice != 0;
    params.align_mode = align != 0;
    if (batch_size == 0) batch_size = 1;
    for (int k = 0; k < count; k++) begin
      nel_job jobs[$];
      int length = -1;
      string damage = "";
      bit read_error = 0;
      bit rec_short = 0;
      bit write_error = 0;
      // Take a saved encoder stream instead, so that both simulators decode the same stream
      if (stream_file != "") begin
        byte unsigned bytes[$];
        params.seed = seed + 100 * k;
        check(nel_streams::read_bytes(stream_file, bytes), $sformatf("%s reads", stream_file));
        nelmodel_stream_reset();
        foreach (bytes[i]) nelmodel_stream_push(bytes[i]);
        length = bytes.size();
        $display("test random: stream %0d: %s with seed %0d: %0d bytes", k, stream_file, params.seed,
                 length);
      end
      for (int attempt = 0; attempt < 10 && length <= 0; attempt++) begin
        params.seed = seed + 100 * k + attempt;
        params.srandom(params.seed);
        check(params.randomize(), "stream parameters randomize");
        length = params.encode();
        $display("test random: stream %0d: %s: %0d bytes", k, params.describe(), length);
      end
      check(length > 0, $sformatf("model encoder accepts stream %0d", k));
      if (length <= 0) continue;

      // Keep the stream for the ffmpeg and header checks that follow the run. ffmpeg refuses
      // 11-bit streams, so those are decoded against the model only.
      if (stream_dir != "" && params.bitdepth == 11)
        $display("test random: stream %0d is 11-bit and left out of the ffmpeg and header checks", k);
      else if (stream_dir != "")
        check(nelmodel_stream_save($sformatf("%s/random%0d.bin", stream_dir, k)) == 0, $sformatf(
              "stream %0d saved in %s", k, stream_dir));

      // Keep the encoder options beside a drawn stream, so that the checks can make its twin
      if (stream_dir != "" && stream_file == "" && params.bitdepth != 11)
        save_options($sformatf("%s/random%0d.options", stream_dir, k), params.describe());
      streams.load_model_stream(GEN_BASE + 64'(k) * 40'h100_0000, MAX_PIC_WIDTH, MAX_PIC_HEIGHT,
                                $sformatf("random%0d", k), jobs);

      // Damage the slice data of some streams after the legality checks have their copy
      if (seed_draw(params.seed, 5) % 100 < damage_percent) begin
        damage_stream(params.seed, GEN_BASE + 64'(k) * 40'h100_0000, $sformatf("random%0d", k),
                      jobs, damage);
        if (damage != "") $display("test random: stream %0d damaged at %s", k, damage);
      end

      // Fail a read inside the last access unit, which holds no parameter set that a later job needs
      if (jobs.size() > 1 && seed_draw(params.seed, 6) % 100 < read_error_percent) begin
        nel_job last = jobs[$];
        longint unsigned lo = ((last.bs_addr >> 8) + 1) << 8;
        longint unsigned hi = ((last.bs_addr + last.bs_len) >> 8) << 8;
        if (hi > lo) begin
          last.read_error = 1;
          mem.inject_read_error(-1, lo, hi);
          read_errors++;
          read_error = 1;
          $display("test random: stream %0d read error in %h to %h of %s", k, lo, hi, last.name);
        end
      end

      // Fail a bitstream read of an engine in the slice data of one clean job, at a byte drawn from
      // the seed, so the segment stops at a bin that differs from stream to stream
      if (seed_draw(params.seed, 12) % 100 < bs_read_error_percent) begin
        nel_job bs_job = jobs[seed_draw(params.seed, 13) % jobs.size()];
        longint unsigned ranges_lo[$], ranges_hi[$];
        longint unsigned inner_lo = ((bs_job.bs_addr >> 8) + 1) << 8;
        longint unsigned inner_hi = ((bs_job.bs_addr + bs_job.bs_len) >> 8) << 8;
        slice_data_ranges(bs_job, inner_lo, inner_hi, ranges_lo, ranges_hi);
        if (!bs_job.read_error && bs_job.exp_error == 0 && ranges_lo.size() > 0) begin
          int unsigned pick = seed_draw(params.seed, 14) % ranges_lo.size();
          longint unsigned at = ranges_lo[pick] +
              seed_draw(params.seed, 15) % (ranges_hi[pick] - ranges_lo[pick]);
          bs_job.bs_read_error = 1;
          bs_job.bs_err_index = mem.rerr_lo.size();
          mem.inject_read_error(1, at, at + 1, 1, 0, NUM_ENGINES);
          read_errors++;
          read_error = 1;
          $display("test random: stream %0d bitstream read error at %h in segment data of %s", k, at,
                   bs_job.name);
        end
      end

      // Cut the record buffer of one clean job below its record bytes
      if (seed_draw(params.seed, 7) % 100 < rec_short_percent) begin
        nel_job short_job = jobs[seed_draw(params.seed, 8) % jobs.size()];
        if (!short_job.read_error && !short_job.bs_read_error && short_job.exp_error == 0 &&
            short_job.exp_rec_bytes > 8) begin
          short_job.rec_size = 8 * (1 + seed_draw(params.seed, 9) % (short_job.exp_rec_bytes / 8 - 1));
          short_job.rec_short = 1;

          // Hold a cut in either section to whole records
          short_job.rec_exact = 1;
          rec_short = 1;
          $display("test random: stream %0d record buffer of %s cut to %0d of %0d bytes", k,
                   short_job.name, short_job.rec_size, short_job.exp_rec_bytes);
        end
      end

      // Sample the options, the escape codes and every record the block must write
      if (stream_file == "") stream_cover.sample_options(params);
      stream_cover.sample_walk();
      foreach (jobs[i]) stream_cover.sample_job(jobs[i], mem);
      foreach (jobs[i]) stream_cover.sample_formats(jobs[i], params.format_mode);
      foreach (jobs[i]) streams.place(jobs[i]);

      // Answer a write burst in the CTU section of one clean job with SLVERR
      if (seed_draw(params.seed, 10) % 100 < write_error_percent) begin
        nel_job bad = jobs[seed_draw(params.seed, 11) % jobs.size()];
        longint unsigned lo = ((bad.rec_addr + 8 * bad.exp_hdr_words + 255) >> 8) << 8;
        longint unsigned hi = bad.rec_addr + bad.exp_rec_bytes;
        if (!bad.read_error && !bad.bs_read_error && !bad.rec_short && bad.exp_error == 0 &&
            hi > lo) begin
          bad.write_error = 1;
          mem.inject_write_error(lo, hi);
          write_errors++;
          write_error = 1;
          $display("test random: stream %0d write error in %h to %h of %s", k, lo, hi, bad.name);
        end
      end
      stream_cover.sample_random_run(batch_size > 1, damage != "", read_error, rec_short,
                                     write_error, streams.rec_skew, mem.read_latency,
                                     mem.arready_percent);

      // Push the jobs of several streams together, so later streams rewrite parameter sets
      foreach (jobs[i]) batch.push_back(jobs[i]);
      if ((k + 1) % batch_size == 0 || k + 1 == count) begin
        driver.run(batch);
        sample_ts(batch);
        batch.delete();
      end
    end
    check(mem.rerr_hits == read_errors, $sformatf(
          "%0d injected read errors answered, %0d were", read_errors, mem.rerr_hits));
    mem.clear_read_errors();
    check(mem.werr_hits == write_errors, $sformatf(
          "%0d injected write errors answered, %0d were", write_errors, mem.werr_hits));
    mem.clear_write_errors();
  endtask

  // Testbench self-check: the model's own records through the scoreboard, without the block
  task automatic test_selfcheck();
    nel_job jobs[$];
    nel_random_stream params = new();
    load_jobs(jobs);
    for (int k = 0; k < 4; k++) begin
      params.seed = k + 1;
      check(params.randomize(), "stream parameters randomize");
      $display("test selfcheck: random stream %0d: %s", k, params.describe());
      if (params.encode() > 0)
        streams.load_model_stream(GEN_BASE + 64'(k) * 40'h100_0000, MAX_PIC_WIDTH, MAX_PIC_HEIGHT,
                                  $sformatf("random%0d", k), jobs);
    end
    foreach (jobs[i]) if (jobs[i].rec_addr == 0) streams.place(jobs[i]);
    foreach (jobs[i]) begin
      nel_completion done = new();
      for (int w = 0; w < jobs[i].exp_words.size(); w++)
      for (int b = 0; b < 8; b++) mem.data[jobs[i].rec_addr+8*w+b] = jobs[i].exp_words[w][8*b+:8];
      done.tag = jobs[i].tag;
      done.error = jobs[i].exp_error;
      done.err_ctu = jobs[i].exp_err_ctu;
      done.engine = jobs[i].exp_error >= 8'h11 && jobs[i].exp_error <= 8'h18 ? 15 : 0;
      done.bytes = jobs[i].bs_len;
      done.bin_count = jobs[i].exp_bin_count;
      done.rec_bytes = jobs[i].exp_rec_bytes;
      board.compare(jobs[i], done);
    end
    $display("test selfcheck: %0d jobs and %0d record words checked", board.compared_jobs,
             board.compared_words);
    sample_ts(jobs);
  endtask

  // R5: 32 jobs queued while the ring is full of pictures in flight, without popping
  task automatic test_ring();
    nel_job jobs[$];
    logic [31:0] value;
    bit queue_full_busy = 0;
    load_jobs(jobs);
    check(jobs.size() >= 64, "ring test needs 64 jobs");
    if (jobs.size() < 64) return;
    while (jobs.size() > 64) void'(jobs.pop_back());

    // Push whenever the command queue has room, as software would, and never pop
    $display("test ring: push 64 jobs without popping");
    foreach (jobs[i]) begin
      forever begin
        regs.read(REG_STATUS, value);
        if (value[5:0] == 32 && (value[17] || value[27:24] != 0)) queue_full_busy = 1;
        if (value[5:0] < 32) break;
        repeat (64) @(posedge clk);
      end
      regs.push_job(jobs[i]);
    end
    check(queue_full_busy, "32 jobs queued while pictures were in flight");
    expect_reg(REG_ERR_STICKY, 32'h0, "no push found the command queue full");

    $display("test ring: wait for the ring to fill");
    wait_status(32'h0F02_3F3F, 32'h0000_2020, 4000000, "32 jobs in the ring, 32 queued, block idle",
                value);
    repeat (2000) @(posedge clk);
    regs.read(REG_STATUS, value);
    check(value[5:0] == 32 && value[13:8] == 32, "a full ring holds the queue back");

    $display("test ring: pop and compare all 64");
    driver.collect(jobs);
    regs.read(REG_STATUS, value);
    check(value[5:0] == 0 && value[13:8] == 0, "queues empty at the end");
  endtask

  // Raw data range of the last slice segment, from the model's header section
  task automatic last_slice_data(nel_job job, output longint unsigned lo,
                                 output longint unsigned hi);
    int unsigned w = 0;
    lo = 0;
    hi = 0;
    while (w < job.exp_hdr_words) begin
      if (job.exp_words[w][7:0] == 8'h04) begin
        lo = job.exp_words[w+1][39:0];
        hi = job.exp_words[w+2][39:0];
      end
      w += 1 + job.exp_words[w][19:8];
    end
  endtask

  // Raw data ranges of every slice segment that lie within [lo, hi), from the model's header section
  task automatic slice_data_ranges(nel_job job, longint unsigned lo, longint unsigned hi,
                                   ref longint unsigned ranges_lo[$], ref longint unsigned ranges_hi[$]);
    int unsigned w = 0;
    while (w < job.exp_hdr_words) begin
      if (job.exp_words[w][7:0] == 8'h04) begin
        longint unsigned data_lo = job.exp_words[w+1][39:0];
        longint unsigned data_hi = job.exp_words[w+2][39:0];
        if (data_lo < lo) data_lo = lo;
        if (data_hi > hi) data_hi = hi;
        if (data_hi > data_lo) begin
          ranges_lo.push_back(data_lo);
          ranges_hi.push_back(data_hi);
        end
      end
      w += 1 + job.exp_words[w][19:8];
    end
  endtask

  // R8: read error on each stream kind with bursts outstanding, each followed by a good job
  task automatic test_read_errors();
    nel_job jobs[$];
    int unsigned hits;
    load_jobs(jobs);
    if (jobs.size() < 7) begin
      check(0, "read error test needs 7 jobs");
      return;
    end

    // Header stream, anywhere in the access unit while other bursts are outstanding
    jobs[1].read_error = 1;
    // Leave out the 256-byte blocks shared with the neighbouring access units
    mem.inject_read_error(0, ((jobs[1].bs_addr >> 8) + 1) << 8,
                          ((jobs[1].bs_addr + jobs[1].bs_len) >> 8) << 8, 1, 1);

    // Bitstream stream, in the last slice segment's data while other bursts are outstanding
    jobs[3].read_error = 1;
    jobs[3].bs_read_error = 1;
    begin
      longint unsigned data_lo, data_hi;
      last_slice_data(jobs[3], data_lo, data_hi);
      check(data_hi > data_lo + 256, $sformatf("slice data of %s spans bursts", jobs[3].name));
      for (int e = 0; e < NUM_ENGINES; e++) mem.inject_read_error(1 + e, data_lo, data_hi, 1, 1);
    end

    // Descriptor stream, in the header section while other bursts are outstanding
    jobs[5].read_error = 1;
    for (int e = 0; e < NUM_ENGINES; e++)
      mem.inject_read_error(1 + NUM_ENGINES + e, jobs[5].rec_addr, jobs[5].rec_addr + 4096, 1, 1);

    // Run the jobs one at a time, so each stream starts a range with several bursts
    for (int i = 0; i < 7; i++) begin
      nel_job one[$] = '{jobs[i]};
      driver.run(one);
    end
    hits = mem.rerr_hits;
    check(hits == 3, $sformatf("three bursts answered with an error, %0d were", hits));
    foreach (mem.rerr_outstanding[i]) begin
      $display("test read_errors: error on ID %0d with %0d other bursts of its stream outstanding",
               mem.rerr_hit_id[i], mem.rerr_outstanding[i]);
    end
    foreach (mem.rerr_outstanding[i])
      check(mem.rerr_outstanding[i] > 0, $sformatf(
            "error on ID %0d with other bursts of its stream outstanding", mem.rerr_hit_id[i]));
    mem.clear_read_errors();
  endtask

  // Record buffers cut inside header records, at record boundaries and in the CTU section
  task automatic test_overflow();
    nel_job jobs[$];
    nel_job cut_jobs[$];
    longint unsigned model_bins = 0;
    longint unsigned engine_bins = 0;
    load_jobs(jobs);
    foreach (jobs[i]) begin
      int unsigned hdr_bytes = 8 * jobs[i].exp_hdr_words;
      int unsigned total = 8 * jobs[i].exp_words.size();
      int unsigned last_slice = 0;
      int unsigned slice_start = 0, slice_words = 0;
      int unsigned scaling_start = 0, scaling_words = 0;
      int unsigned sizes[$];
      int unsigned w = 0;
      if (jobs[i].exp_error != 0) continue;

      // Find the longest slice segment and scaling-list records and the last slice segment record
      while (w < jobs[i].exp_hdr_words) begin
        int unsigned words = 1 + jobs[i].exp_words[w][19:8];
        if (jobs[i].exp_words[w][7:0] == 8'h04) begin
          last_slice = 8 * w;
          if (words > slice_words) begin
            slice_start = 8 * w;
            slice_words = words;
          end
        end
        if (jobs[i].exp_words[w][7:0] == 8'h02) begin
          scaling_start = 8 * w;
          scaling_words = words;
        end
        w += words;
      end

      // Cut in the picture record, in long records, at and past a boundary, in the CTU section
      sizes.push_back(8);
      sizes.push_back(slice_start + 8 * (slice_words / 2));
      if (scaling_words > 0) sizes.push_back(scaling_start + 8 * (scaling_words / 2));
      sizes.push_back(last_slice);
      sizes.push_back(last_slice + 8);
      sizes.push_back(hdr_bytes);
      sizes.push_back(hdr_bytes + 8 * ((total - hdr_bytes) / 16));
      sizes.push_back(total - 8);
      foreach (sizes[k]) begin
        nel_job cut = jobs[i].copy();
        cut.rec_size = sizes[k];
        cut.rec_short = 1;
        cut.rec_exact = 1;
        cut.name = $sformatf("%s_cut%0d", jobs[i].name, sizes[k]);
        streams.place(cut);
        $display("test overflow: %s record buffer cut to %0d of %0d bytes, header section %0d",
                 jobs[i].name, sizes[k], total, hdr_bytes);
        cut_jobs.push_back(cut);
      end

      // Decode the job again with its whole buffer after the cut ones
      cut_jobs.push_back(jobs[i].copy());
      streams.place(cut_jobs[$]);
    end
    check(cut_jobs.size() > 0, "overflow test has jobs to cut");

    // The engines count every bin of a cut job, as with a whole buffer
    foreach (cut_jobs[i])
      if (8 * cut_jobs[i].exp_hdr_words <= cut_jobs[i].rec_size) model_bins += cut_jobs[i].exp_bin_count;
    regs.write(REG_CNT_CLEAR, 32'h1);
    driver.run(cut_jobs);
    for (int e = 0; e < NUM_ENGINES; e++) begin
      logic [31:0] value;
      regs.read(eng_reg(e, ENG_REG_BINS), value);
      engine_bins += value;
      regs.read(eng_reg(e, ENG_BYP_BINS), value);
      engine_bins += value;
      regs.read(eng_reg(e, ENG_TRM_BINS), value);
      engine_bins += value;
    end
    $display("test overflow: engine bin counters %0d, model %0d for the jobs dispatched", engine_bins,
             model_bins);
    check(engine_bins == model_bins, $sformatf(
          "engine bin counters %0d over the cut and whole jobs, model %0d", engine_bins, model_bins));
    $display("test overflow: %0d jobs and %0d record words compared", board.compared_jobs,
             board.compared_words);
  endtask

  // Reset with real streams in flight, an access in the first cycle after it, then a clean rerun
  task automatic test_reset_traffic();
    nel_job jobs[$];
    nel_job again[$];
    nel_job first[$];
    logic [31:0] value;
    load_jobs(jobs);
    if (jobs.size() < 8) begin
      check(0, "reset test needs 8 jobs");
      return;
    end
    for (int i = 0; i < 6; i++) first.push_back(jobs[i]);
    driver.push_all(first);
    first = '{jobs[0], jobs[1]};
    driver.collect(first);
    repeat ($urandom_range(1500, 100)) @(posedge clk);
    regs.read(REG_STATUS, value);
    $display("test reset_traffic: reset with status %h", value);
    check(value[13:8] != 0, "reset lands while jobs are in flight");

    // Present a read in the first cycle after reset
    mem.in_reset = 1;
    rst_n <= 1'b0;
    regs.idle();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    mem.in_reset = 0;
    regs.read(REG_STATUS, value);
    check(value[5:0] == 0 && value[13:8] == 0 && value[27:24] == 0 && !value[17], $sformatf(
          "idle after reset, status %h", value));
    expect_reg(REG_CPL_INFO, 32'h0, "no completion after reset");

    $display("test reset_traffic: decode the stream again after reset");
    streams.next_tag = 0;
    for (int i = 0; i < 8; i++) begin
      again.push_back(jobs[i].copy());
      streams.place(again[i]);
    end
    driver.run(again);
  endtask

  // Large build: aggregate bins per cycle over 16 pictures per source
  task automatic test_aggregate();
    nel_job jobs[$];
    int unsigned blocks;
    mem.read_latency = 200;
    mem.read_jitter = 0;
    mem.write_latency = 200;
    mem.arready_percent = 100;
    mem.awready_percent = 100;
    mem.wready_percent = 75;
    mem.rgap_percent = 0;
    load_jobs(jobs);
    if (jobs.size() == 0) return;
    blocks = jobs[$].block + 1;
    for (int b = 0; b < blocks; b++) begin
      nel_job set[$];
      longint unsigned start;
      real aggregate;
      foreach (jobs[i]) if (jobs[i].block == b && set.size() < 16) set.push_back(jobs[i]);
      regs.write(REG_CNT_CLEAR, 32'h1);
      driver.total_bins = 0;
      driver.total_cycles = 0;
      driver.total_rec_bytes = 0;
      for (int e = 0; e < 16; e++) begin
        driver.engine_bins[e]   = 0;
        driver.engine_cycles[e] = 0;
      end
      start = mem.cycle;
      driver.run(set);
      aggregate = real'(driver.total_bins) / real'(set[$].done_cycle - start);
      // Hold only the intra set to the targets, and report the default-GOP sets
      if (set_name == "aggregate" || set_name == "aggregate422" || set_name == "aggregate444") begin
        $display(
            "perf: %s %s pictures %0d bins %0d cycles %0d bins per cycle %.3f target 3.40 %s",
            set_name, set[0].name, set.size(), driver.total_bins, set[$].done_cycle - start,
            aggregate, aggregate >= 3.4 ? "met" : "missed");
        report_perf($sformatf("%s_set%0d", set_name, b), 0.95, 0.0);
      end else begin
        $display("perf: %s %s pictures %0d bins %0d cycles %0d bins per cycle %.3f", set_name,
                 set[0].name, set.size(), driver.total_bins, set[$].done_cycle - start, aggregate);
        report_perf($sformatf("%s_set%0d", set_name, b), 0.0, 0.0);
      end
    end
  endtask

  // Short access units: every job completes, within a cycle limit, and the block ends idle
  task automatic test_short_units();
    nel_job jobs[$];
    logic [31:0] value;
    bit pushed = 0;
    load_jobs(jobs);
    if (jobs.size() == 0) return;
    fork
      begin
        driver.push_all(jobs);
        pushed = 1;
      end
    join_none
    foreach (jobs[i]) begin
      nel_job one[$] = '{jobs[i]};
      wait_status(32'h0001_0000, 32'h0001_0000, 50000, $sformatf(
                  "completion of %s (CMD_BS_LEN %0d)", jobs[i].name, jobs[i].bs_len), value);
      driver.collect(one);
      check(jobs[i].got_bytes == jobs[i].bs_len, $sformatf(
            "%s: CPL_BYTES %0d, CMD_BS_LEN %0d", jobs[i].name, jobs[i].got_bytes, jobs[i].bs_len));
      if (jobs[i].bs_len <= 5)
        $display("test short_units: %0d-byte access unit completes with %h on engine %0d",
                 jobs[i].bs_len, jobs[i].got_error, jobs[i].got_engine);
    end
    wait (pushed);
    wait_status(32'h0F03_3F3F, 32'h0, 20000, "block idle after the last job", value);
    $display("test short_units: %0d jobs and %0d record words compared", board.compared_jobs,
             board.compared_words);
  endtask

  // Later slice segments that name another PPS, every job compared with the model, and the bad
  // segment of each case that a slice_pps line of the manifest names read from the records
  task automatic test_slice_pps();
    nel_job jobs[$];
    string manifest, line, name;
    int fd, segment, first, address;
    int bad_segment[string];
    int first_error[string];
    int bad_address[string];
    int unsigned cases = 0;
    load_jobs(jobs);
    if (jobs.size() == 0) return;

    // Read the bad segment of each case, whether it holds the picture's first error and the
    // address of its record
    void'($value$plusargs("MANIFEST=%s", manifest));
    fd = $fopen(manifest, "r");
    while (fd != 0 && $fgets(line, fd))
      if ($sscanf(line, "slice_pps %s %d %d %d", name, segment, first, address) == 4) begin
        bad_segment[name] = segment;
        first_error[name] = first;
        bad_address[name] = address;
      end
    if (fd != 0) $fclose(fd);
    check(bad_segment.num() > 0, "manifest names the bad segments");

    // Run every job against the model
    driver.run(jobs);
    $display("test %s: %0d jobs and %0d record words compared", test_name, board.compared_jobs,
             board.compared_words);

    // Check the bad segment of each case in the records that the block wrote
    foreach (jobs[i]) begin
      logic [63:0] word, next, third;
      int unsigned w = 0;
      int records = 0, ends = 0;
      string statuses = "";
      if (!bad_segment.exists(jobs[i].name)) continue;
      segment = bad_segment[jobs[i].name];
      cases++;

      // Walk the records that the block wrote, up to the picture end record
      while (8 * w < jobs[i].rec_size) begin
        word = mem.peek_word(jobs[i].rec_addr + 8 * w);
        next = mem.peek_word(jobs[i].rec_addr + 8 * (w + 1));
        third = mem.peek_word(jobs[i].rec_addr + 8 * (w + 2));
        if (word[7:0] == 8'h04 && third[49:40] == segment) begin
          records++;
          check(word[63] && next[47:40] == 8'h10, $sformatf(
                "%s: segment %0d marked bad with HDR_SLICE", jobs[i].name, segment));
          check(word[37:20] == bad_address[jobs[i].name], $sformatf(
                "%s: bad segment record address %h, expected %h", jobs[i].name, word[37:20],
                bad_address[jobs[i].name]));
        end
        if (word[7:0] == nel_record_pkg::REC_SLICE_END) begin
          statuses = $sformatf("%s %h", statuses, word[37:30]);
          if (word[29:20] == segment) begin
            ends++;
            check(word[37:30] == 8'h10, $sformatf(
                  "%s: slice end status %h, HDR_SLICE", jobs[i].name, word[37:30]));
            check(next[53:36] == 18'h3FFFF, $sformatf(
                  "%s: slice end error CTU %h, all ones", jobs[i].name, next[53:36]));
          end
        end
        if (word[7:0] == 8'h18) break;
        w += 1 + word[19:8];
      end
      check(records == 1 && ends == 1, $sformatf(
            "%s: %0d slice segment and %0d slice end records of segment %0d", jobs[i].name,
            records, ends, segment));

      // Require the model's completion, whose error CTU is all ones for a first error
      if (first_error[jobs[i].name])
        check(jobs[i].completion_match && jobs[i].got_error == 8'h10 &&
              jobs[i].exp_err_ctu == 32'hFFFF_FFFF, $sformatf(
              "%s: completion HDR_SLICE with error CTU all ones", jobs[i].name));
      $display("test %s: %s segment %0d bad, error %h, slice end statuses%s", test_name,
               jobs[i].name, segment, jobs[i].got_error, statuses);
    end
    check(cases == bad_segment.num(), $sformatf(
          "%0d of %0d cases found among the jobs", cases, bad_segment.num()));
  endtask

  // Jobs of the dispatch checks in submission order, and the checks decided by them
  nel_job dispatched[$];
  int unsigned dispatch_decided;
  int unsigned dispatch_open;

  // Hold the engine of job k to the dispatch rule. The engines' state at its dispatch is bounded
  // from the ports: a job whose completion was read before the push had ended, and a job that
  // cannot have ended before the latest cycle of the dispatch was still on its engine. That
  // latest cycle is the first read of the job's record buffer, or its completion less its busy
  // cycles. Every state between those bounds is tried, and the engine must be one that the rule
  // picks in some state. Room is not followed, because no engine holds four jobs here.
  function automatic void check_dispatch(int unsigned k);
    nel_job job = dispatched[k];
    longint unsigned latest = job.done_cycle - job.got_cycles + 1;
    longint unsigned end_low[$];
    int unsigned on_engine[NUM_ENGINES][$];
    int unsigned low[NUM_ENGINES], high[NUM_ENGINES], pick[NUM_ENGINES];
    bit allowed[NUM_ENGINES];
    bit open = 0;
    int unsigned choices = 0;
    string listed = "";
    if (job.got_engine >= NUM_ENGINES) return;
    if (mem.read_first[job.region] != 0 && mem.read_first[job.region] < latest)
      latest = mem.read_first[job.region];

    // Bound the end of every earlier job from its push and busy cycles
    for (int unsigned j = 0; j < k; j++) begin
      longint unsigned start = dispatched[j].push_cycle;
      int unsigned e = dispatched[j].got_engine;
      end_low.push_back(0);
      if (e >= NUM_ENGINES) continue;
      if (on_engine[e].size() > 0 && end_low[on_engine[e][$]] > start)
        start = end_low[on_engine[e][$]];
      end_low[j] = start + dispatched[j].got_cycles - 2;
      on_engine[e].push_back(j);
    end

    // Bound the jobs still on each engine, which end in their order
    for (int e = 0; e < NUM_ENGINES; e++) begin
      int unsigned first_running = on_engine[e].size();
      int unsigned after_ended = 0;
      for (int unsigned i = 0; i < on_engine[e].size(); i++) begin
        int unsigned j = on_engine[e][i];
        if (dispatched[j].done_cycle <= job.push_cycle) after_ended = i + 1;
        if (end_low[j] > latest && first_running == on_engine[e].size()) first_running = i;
      end
      check(after_ended <= first_running, $sformatf(
            "%s: engine %0d order of ends consistent with the ports", job.name, e));
      low[e]  = on_engine[e].size() - first_running;
      high[e] = on_engine[e].size() - (after_ended > first_running ? first_running : after_ended);
      pick[e] = low[e];
    end

    // Try every state: the lowest idle engine, else the lowest without a pending picture
    forever begin
      int chosen = -1;
      bit valid = 1;
      for (int e = 0; e < NUM_ENGINES; e++) if (pick[e] > 2) valid = 0;
      if (valid) begin
        for (int e = NUM_ENGINES - 1; e >= 0; e--) if (pick[e] == 0) chosen = e;
        if (chosen < 0) for (int e = NUM_ENGINES - 1; e >= 0; e--) if (pick[e] == 1) chosen = e;
        if (chosen < 0) open = 1;
        else allowed[chosen] = 1;
      end
      begin
        int e = 0;
        while (e < NUM_ENGINES && pick[e] == high[e]) begin
          pick[e] = low[e];
          e++;
        end
        if (e == NUM_ENGINES) break;
        pick[e]++;
      end
    end
    for (int e = 0; e < NUM_ENGINES; e++)
      if (allowed[e]) begin
        choices++;
        listed = {listed, $sformatf(" %0d", e)};
      end
    if (open) begin
      dispatch_open++;
      $display("dispatch: %s on engine %0d, a state without a free engine leaves it open",
               job.name, job.got_engine);
      return;
    end
    if (choices == 1) dispatch_decided++;
    $display("dispatch: %s on engine %0d, rule allows%s", job.name, job.got_engine, listed);
    check(allowed[job.got_engine], $sformatf(
          "%s: dispatched to engine %0d, the rule allows%s", job.name, job.got_engine, listed));
  endfunction

  // Run jobs with the read tracking on and hold each completion to the dispatch rule
  task automatic run_dispatched(nel_job jobs[$]);
    mem.track_reads = 1;
    driver.run(jobs);
    foreach (jobs[i]) begin
      dispatched.push_back(jobs[i]);
      check_dispatch(dispatched.size() - 1);
    end
  endtask

  // Dispatch: one, two, four and eight long pictures pushed together on an idle block
  task automatic test_dispatch();
    nel_job jobs[$];
    nel_job long_job;
    int unsigned counts[4] = '{1, 2, 4, 8};
    real limits[4] = '{0.0, 1.5, 1.5, 2.5};
    longint unsigned alone = 0;
    load_jobs(jobs);
    foreach (jobs[i]) if (jobs[i].block == 1) long_job = jobs[i];
    check(long_job != null, "dispatch test has a long picture");
    if (long_job == null) return;
    foreach (counts[c]) begin
      nel_job set[$];
      longint unsigned start = mem.cycle;
      longint unsigned span;
      // Copy the long picture, each copy with its own record buffer and tag
      for (int unsigned k = 0; k < counts[c]; k++) begin
        set.push_back(long_job.copy());
        set[$].name = $sformatf("%s_copy%0d", long_job.name, dispatched.size() + k);
        streams.place(set[$]);
      end
      $display("test dispatch: %0d pictures pushed together", counts[c]);
      run_dispatched(set);
      span = set[$].done_cycle - start;

      // Pictures of an idle block go to engines 0 up, then pending to engines 0 up
      foreach (set[i])
        if (i < 2 * NUM_ENGINES)
          check(set[i].got_engine == i % NUM_ENGINES, $sformatf(
                "picture %0d of %0d pushed together on engine %0d, decoded by %0d", i + 1,
                counts[c], i % NUM_ENGINES, set[i].got_engine));
      if (c == 0) begin
        alone = span;
        $display("test dispatch: one picture in %0d cycles, busy %0d", span, set[0].got_cycles);
      end else begin
        $display("test dispatch: %0d pictures in %0d cycles, %.2f times one picture, limit %.2f",
                 counts[c], span, real'(span) / real'(alone), limits[c]);
        check(real'(span) < limits[c] * real'(alone), $sformatf(
              "%0d pictures pushed together finish in %0d cycles, one picture in %0d", counts[c],
              span, alone));
      end
    end
    $display("test dispatch: %0d engines checked against the rule, %0d decided, %0d open",
             dispatched.size(), dispatch_decided, dispatch_open);
    check(dispatch_decided > 0, "the ports decided the engine of some pictures");
  endtask

  // Compare each engine's busy counter with the busy cycles of its completions
  task automatic check_busy_sums(nel_job jobs[$], string phase);
    for (int e = 0; e < NUM_ENGINES; e++) begin
      logic [31:0] busy;
      longint unsigned sum = 0;
      int unsigned pictures = 0;
      foreach (jobs[i])
        if (jobs[i].got_engine == e) begin
          sum += jobs[i].got_cycles;
          pictures++;
        end
      regs.read(eng_reg(e, ENG_BUSY), busy);
      $display("test busy_count: %s engine %0d ENG_BUSY %0d, CPL_CYCLES %0d over %0d pictures",
               phase, e, busy, sum, pictures);
      check(busy == sum, $sformatf("%s: engine %0d ENG_BUSY %0d equals its CPL_CYCLES %0d", phase,
                                   e, busy, sum));
    end
  endtask

  // Engines that decoded a job of the list from one block
  function automatic int unsigned engines_of(nel_job jobs[$], int unsigned block);
    bit [15:0] used = 0;
    foreach (jobs[i])
      if (jobs[i].block == block && jobs[i].got_engine < 16) used[jobs[i].got_engine] = 1;
    return $countones(used);
  endfunction

  // Busy counters: one-CTU pictures one at a time and back to back, on every engine
  task automatic test_busy_count();
    nel_job jobs[$];
    nel_job short_jobs[$];
    nel_job long_job;
    nel_job serial[$];
    nel_job together[$];
    logic [31:0] value;
    load_jobs(jobs);
    foreach (jobs[i]) begin
      if (jobs[i].block == 0) short_jobs.push_back(jobs[i]);
      else long_job = jobs[i];
    end
    check(short_jobs.size() == 3 && long_job != null,
          "busy test has three short pictures and a long one");
    if (short_jobs.size() != 3 || long_job == null) return;
    mem.track_reads = 1;

    if (NUM_ENGINES == 1) begin
      // Push each picture after the previous one completed
      $display("test busy_count: one at a time");
      foreach (short_jobs[i]) begin
        nel_job one[$] = '{short_jobs[i]};
        driver.run(one);
      end
      check_busy_sums(short_jobs, "one at a time");

      // Push them back to back, so the later ones wait as pending pictures
      regs.write(REG_CNT_CLEAR, 32'h1);
      foreach (short_jobs[i]) begin
        together.push_back(short_jobs[i].copy());
        streams.place(together[$]);
      end
      $display("test busy_count: back to back");
      driver.run(together);
      check_busy_sums(together, "back to back");
      return;
    end

    // Keep the lower engines busy with long pictures, so each engine in turn takes the short
    // pictures, spaced so that each ends before the next is pushed
    foreach (short_jobs[i]) serial.push_back(short_jobs[i]);
    for (int e = 1; e < NUM_ENGINES; e++) begin
      serial.push_back(long_job.copy());
      serial[$].name = $sformatf("%s_copy%0d", long_job.name, dispatched.size());
      streams.place(serial[$]);
      foreach (short_jobs[i]) begin
        serial.push_back(short_jobs[i].copy());
        streams.place(serial[$]);
      end
    end
    $display("test busy_count: %0d pictures one at a time, with long pictures on the lower engines",
             serial.size());
    begin
      bit pushed = 0;
      fork
        begin
          foreach (serial[i]) begin
            serial[i].push_cycle = mem.cycle;
            regs.push_job(serial[i]);
            last_progress = mem.cycle;
            repeat (serial[i].block == 0 ? 2500 : 1500) @(posedge clk);
          end
          pushed = 1;
        end
      join_none
      driver.collect(serial);
      wait (pushed);
    end
    foreach (serial[i]) begin
      dispatched.push_back(serial[i]);
      check_dispatch(dispatched.size() - 1);
    end
    check_busy_sums(serial, "one at a time");
    check(engines_of(serial, 0) == NUM_ENGINES, $sformatf(
          "every engine decoded short pictures one at a time, %0d did", engines_of(serial, 0)));

    // Fill every engine with a long picture, then give each a short pending picture
    wait_status(32'h0F03_3F3F, 32'h0, 20000, "block idle", value);
    regs.write(REG_CNT_CLEAR, 32'h1);
    // Copy the long picture, each copy with its own record buffer and tag
    for (int unsigned k = 0; k < NUM_ENGINES; k++) begin
      together.push_back(long_job.copy());
      together[$].name = $sformatf("%s_copy%0d", long_job.name, dispatched.size() + k);
      streams.place(together[$]);
    end
    for (int e = 0; e < NUM_ENGINES; e++) begin
      together.push_back(short_jobs[e % 3].copy());
      streams.place(together[$]);
    end
    $display("test busy_count: %0d long pictures, then %0d short ones pending", NUM_ENGINES,
             NUM_ENGINES);
    run_dispatched(together);
    check_busy_sums(together, "back to back");
    check(engines_of(together, 0) == NUM_ENGINES, $sformatf(
          "every engine decoded a pending short picture, %0d did", engines_of(together, 0)));
  endtask

  // Cycles that the block stays idle after each picture with a gap before its dependent segment
  localparam int unsigned SAVED_IDLE_CYCLES = 5000;

  // A copy of a job with a record buffer and tag of its own
  function automatic nel_job job_again(nel_job job, string suffix);
    nel_job again = job.copy();
    again.name = {job.name, "_", suffix};
    streams.place(again);
    return again;
  endfunction

  // Run one job on the given engine. Copies of the long picture pushed ahead of it keep the
  // engines below busy, so the job goes to the lowest idle engine.
  task automatic run_on_engine(nel_job job, nel_job long_job, int unsigned engine);
    nel_job set[$];
    for (int unsigned k = 0; k < engine; k++)
      set.push_back(job_again(long_job, $sformatf("before_%s_%0d", job.name, k)));
    set.push_back(job);
    driver.run(set);
    check(job.got_engine == engine, $sformatf("%s: decoded by engine %0d, wanted %0d", job.name,
                                              job.got_engine, engine));
  endtask

  task automatic stay_idle(string after);
    logic [31:0] value;
    wait_status(32'h0F03_3F3F, 32'h0, 20000, {"block idle after ", after}, value);
    $display("test saved_sets: block idle for %0d cycles after %s", SAVED_IDLE_CYCLES, after);
    repeat (SAVED_IDLE_CYCLES) @(posedge clk);
    regs.read(REG_STATUS, value);
    check((value & 32'h0F03_3F3F) == 0, $sformatf("block still idle after %s, status %h", after,
                                                 value));
    last_progress = mem.cycle;
  endtask

  // Saved sets: pictures whose wavefront row starts with the set of a CTB in a segment left out
  // of the access unit, each the first job of its engine after a reset, followed by an idle block
  // and a picture that codes no residual, on every engine, and on engine 0 by a whole picture
  task automatic test_saved_sets();
    nel_job jobs[$];
    nel_job gaps[$];
    nel_job wholes[$];
    nel_job clean;
    nel_job long_job;
    bit gap_names[string];
    int left_ctus[string];
    int unsigned left_rows[string];
    int ctu;
    int unsigned row;
    string manifest, line, name;
    int fd;
    load_jobs(jobs);

    // Mark the jobs that the manifest names with a dependent segment after the gap, and the CTU
    // after it that reads left edge rows no CTU has written
    void'($value$plusargs("MANIFEST=%s", manifest));
    fd = $fopen(manifest, "r");
    while (fd != 0 && $fgets(line, fd))
      if ($sscanf(line, "dependent_gap %s", name) == 1) gap_names[name] = 1;
      else if ($sscanf(line, "left_edge %s %d %d", name, ctu, row) == 3) begin
        left_ctus[name] = ctu;
        left_rows[name] = row;
      end
    if (fd != 0) $fclose(fd);
    foreach (jobs[i]) begin
      if (gap_names.exists(jobs[i].name)) begin
        jobs[i].dependent_gap = 1;
        if (left_ctus.exists(jobs[i].name)) begin
          jobs[i].left_ctu = left_ctus[jobs[i].name];
          jobs[i].left_row = left_rows[jobs[i].name];
        end
        gaps.push_back(jobs[i]);
      end else if (jobs[i].name == "saved_sets_clean") begin
        clean = jobs[i];
      end else if (jobs[i].name == "saved_sets_long") begin
        long_job = jobs[i];
      end else begin
        wholes.push_back(jobs[i]);
      end
    end
    check(gaps.size() > 0 && gaps.size() == gap_names.num() && wholes.size() == gaps.size() &&
              clean != null && long_job != null, $sformatf(
          "manifest has gap, whole, clean and long pictures, %0d gaps of %0d named, %0d whole",
          gaps.size(), gap_names.num(), wholes.size()));
    if (gaps.size() == 0 || wholes.size() != gaps.size() || clean == null || long_job == null)
      return;

    // Each gap picture on each engine. Before every case but the first, which follows the reset
    // at the start, the saved counters are set above 56 again and the block is reset, so that
    // the row start loads a set that no save has written since reset.
    foreach (gaps[g])
      for (int unsigned e = 0; e < NUM_ENGINES; e++) begin
        nel_job gap = e == 0 ? gaps[g] : job_again(gaps[g], $sformatf("engine%0d", e));
        if (g > 0 || e > 0) begin
          ->saved_stat_write;
          apply_reset(5);
        end
        $display("test saved_sets: %s on engine %0d, its first job after reset", gap.name, e);
        run_on_engine(gap, long_job, e);
        stay_idle(gap.name);
        run_on_engine(g == 0 && e == 0 ? clean : job_again(clean, gap.name), long_job, e);
        if (e == 0) run_on_engine(wholes[g], long_job, 0);
      end
    run_on_engine(long_job, long_job, 0);
    $display("test saved_sets: %0d jobs and %0d record words compared", board.compared_jobs,
             board.compared_words);
  endtask

  // Resets of every length from 1 cycle up, in traffic and on an idle block
  localparam int unsigned RESET_LENGTH_MAX = 12;

  // Resets that met each kind of traffic, and the record buffers that each reset cut off
  int unsigned resets_done;
  int unsigned resets_header_reads;
  int unsigned resets_engine_reads;
  int unsigned resets_writes;
  int unsigned resets_engines_busy;
  int unsigned resets_header_busy;
  int unsigned resets_cut_access;
  int unsigned cut_regions[$];
  longint unsigned cut_cycles[$];
  string cut_names[$];
  longint unsigned reset_end_cycle;

  // Every register that reset gives a value, with the tag written by the first access if any
  task automatic check_reset_state(logic [31:0] tag, string where);
    logic [11:0] counters[7] = '{
        ENG_BUSY, ENG_REG_BINS, ENG_BYP_BINS, ENG_TRM_BINS, ENG_PF_STALL, ENG_FD_STALL, ENG_RC_STALL
    };
    string counter_names[7] = '{
        "ENG_BUSY", "ENG_REG_BINS", "ENG_BYP_BINS", "ENG_TRM_BINS", "ENG_PF_STALL", "ENG_FD_STALL",
        "ENG_RC_STALL"
    };
    expect_reg(REG_ID, 32'h4E45_4C43, {where, ": ID"});
    expect_reg(REG_BUILD, {8'h01, 8'd64, 8'd16, 8'(NUM_ENGINES)}, {where, ": BUILD"});
    expect_reg(REG_MAX_SIZE, {16'(MAX_PIC_HEIGHT), 16'(MAX_PIC_WIDTH)}, {where, ": MAX_SIZE"});
    expect_reg(REG_STATUS, 32'h0, {where, ": STATUS"});
    expect_reg(REG_ERR_STICKY, 32'h0, {where, ": ERR_STICKY"});
    expect_reg(REG_IRQ_EN, 32'h0, {where, ": IRQ_EN"});
    expect_reg(REG_IRQ_STATUS, 32'h0, {where, ": IRQ_STATUS"});
    expect_reg(REG_CMD_BS_LO, 32'h0, {where, ": CMD_BS_LO"});
    expect_reg(REG_CMD_BS_HI, 32'h0, {where, ": CMD_BS_HI"});
    expect_reg(REG_CMD_BS_LEN, 32'h0, {where, ": CMD_BS_LEN"});
    expect_reg(REG_CMD_REC_LO, 32'h0, {where, ": CMD_REC_LO"});
    expect_reg(REG_CMD_REC_HI, 32'h0, {where, ": CMD_REC_HI"});
    expect_reg(REG_CMD_REC_SIZE, 32'h0, {where, ": CMD_REC_SIZE"});
    expect_reg(REG_CMD_TAG, tag, {where, ": CMD_TAG"});
    expect_reg(REG_CPL_INFO, 32'h0, {where, ": CPL_INFO"});
    expect_reg(REG_CPL_ERR_CTU, 32'h0, {where, ": CPL_ERR_CTU"});
    expect_reg(REG_CPL_BYTES, 32'h0, {where, ": CPL_BYTES"});
    expect_reg(REG_CPL_BINS, 32'h0, {where, ": CPL_BINS"});
    expect_reg(REG_CPL_CYCLES, 32'h0, {where, ": CPL_CYCLES"});
    expect_reg(REG_CPL_REC_BYTES, 32'h0, {where, ": CPL_REC_BYTES"});
    for (int e = 0; e < NUM_ENGINES; e++)
      foreach (counters[c])
        expect_reg(eng_reg(e, counters[c]), 32'h0, $sformatf(
                   "%s: engine %0d %s", where, e, counter_names[c]));
    check(irq == 0, $sformatf("%s: irq low", where));
  endtask

  // Hold rst_n low for exactly LENGTH rising edges, then present an access in the first cycle
  // after it: a read of STATUS, a write of CMD_TAG or a push of the zeroed staging registers
  task automatic reset_and_check(int unsigned length, int unsigned kind, string where);
    string names[3] = '{"read of STATUS", "write of CMD_TAG", "push"};
    logic [31:0] tag = 0;
    logic [31:0] value;
    nel_completion done;
    int unsigned edges = 0;
    int unsigned low_edges = 0;
    bit seen = 0;
    resets_done++;

    // Count the edges that sample rst_n low
    fork
      begin
        @(posedge clk);
        while (!rst_n) begin
          low_edges++;
          @(posedge clk);
        end
      end
    join_none
    apply_reset(length);
    reset_end_cycle = mem.cycle;

    // Count the edges up to the first handshake of the register slave
    fork
      begin
        while (!seen && edges < 8) begin
          @(posedge clk);
          edges++;
          seen = (axil.arvalid && axil.arready) || (axil.awvalid && axil.awready) ||
              (axil.wvalid && axil.wready);
        end
      end
      begin
        case (kind)
          0: begin
            regs.read(REG_STATUS, value);
            check(value == 32'h0, $sformatf("%s: first-cycle read of STATUS %h", where, value));
          end
          1: begin
            tag = 32'h0000_A500 | length;
            regs.write(REG_CMD_TAG, tag);
          end
          default: regs.write(REG_CMD_PUSH, 32'h1);
        endcase
      end
    join
    $display(
        "test reset_lengths: %s: rst_n low on %0d edges, %s in the first cycle after reset, accepted on edge %0d",
        where, low_edges, names[kind], edges);
    check(low_edges == length, $sformatf("%s: rst_n low on %0d edges", where, low_edges));
    check(seen && edges == 2, $sformatf(
          "%s: first-cycle %s accepted on the second edge after reset, seen %0d at edge %0d", where,
          names[kind], seen, edges));

    // A job of length 0 completes with no slice, with the reset values of the staging registers
    if (kind == 2) begin
      driver.pop(done);
      check(done.tag == 0 && done.error == ERR_NO_SLICE && done.engine == 15 &&
                done.err_ctu == 32'hFFFF_FFFF && done.bytes == 0 && done.bin_count == 0 &&
                done.cycles == 0 && done.rec_bytes == 0, $sformatf(
            "%s: pushed zero staging job completes with tag %0d error %h engine %0d ctu %h bytes %0d bins %0d cycles %0d record bytes %0d",
            where, done.tag, done.error, done.engine, done.err_ctu, done.bytes, done.bin_count,
            done.cycles, done.rec_bytes));
    end
    check_reset_state(tag, where);
  endtask

  // Push the first jobs of the stream and reset at a swept cycle while they are in flight
  task automatic reset_in_traffic(nel_job jobs[$], int unsigned length, bit late,
                                  int unsigned kind);
    nel_job set[$];
    int unsigned count = late ? 2 * NUM_ENGINES + 2 : NUM_ENGINES + 1;
    string phases[2] = '{"early", "late"};
    string where = $sformatf("length %0d %s traffic", length, phases[late]);
    int unsigned point, step;
    int unsigned pushed = 0;
    int unsigned popped = 0;
    int unsigned header_reads = 0;
    int unsigned engine_reads = 0;
    int unsigned writes;
    logic [31:0] status = 0;
    for (int unsigned k = 0; k < count; k++) begin
      set.push_back(jobs[k].copy());
      set[$].name = $sformatf("%s_len%0d_%s", jobs[k].name, length, phases[late]);
      streams.place(set[$]);
    end

    // Sweep the early point over the first header reads, header records and engine start, and
    // the late one over the decoding
    if (late) begin
      step = (5600 * ((count + NUM_ENGINES - 1) / NUM_ENGINES) - 3600) / RESET_LENGTH_MAX;
      point = 2600 + (length - 1) * step + seed_draw(length, 2) % step;
    end else begin
      point = 100 + (length - 1) * 190 + seed_draw(length, 1) % 190;
    end

    // Push and collect in threads of their own, and stop both at the point
    fork
      begin
        fork
          begin
            foreach (set[i]) begin
              set[i].push_cycle = mem.cycle;
              regs.push_job(set[i]);
              last_progress = mem.cycle;
              pushed++;
            end
          end
          driver.collect(set);
        join_none
        repeat (point) @(posedge clk);

        // Take the register bus in the late case, so that STATUS can be read before reset. The
        // early reset cuts whatever access is under way.
        if (late) regs.lock();
        disable fork;
      end
    join
    foreach (set[i]) if (set[i].done_cycle != 0) popped++;
    if (!late && regs.busy) resets_cut_access++;
    if (late) begin
      regs.busy = 0;
      regs.read(REG_STATUS, status);
    end

    // Note the bursts outstanding at the reset
    for (int id = 0; id < NUM_IDS; id++) begin
      if (id == 0) header_reads += mem.rd_addr[id].size();
      else engine_reads += mem.rd_addr[id].size();
    end
    writes = mem.aw_addr.size() + mem.b_id.size();
    $display(
        "test reset_lengths: %s: reset %0d cycles after the first push, %0d of %0d jobs pushed, %0d completed, status %h, read bursts outstanding %0d header %0d engine, write bursts %0d, at %0t",
        where, point, pushed, count, popped, status, header_reads, engine_reads, writes, $time);
    if (late)
      check(status[5:0] != 0 || status[13:8] != 0, $sformatf(
            "%s: jobs in flight at the reset, status %h", where, status));
    else
      check(pushed > popped, $sformatf(
            "%s: jobs in flight at the reset, %0d pushed, %0d completed", where, pushed, popped));
    if (header_reads > 0) resets_header_reads++;
    if (engine_reads > 0) resets_engine_reads++;
    if (writes > 0) resets_writes++;
    if (status[27:24] != 0) resets_engines_busy++;
    if (status[17]) resets_header_busy++;

    reset_and_check(length, kind, where);
    foreach (set[i]) begin
      cut_regions.push_back(set[i].region);
      cut_cycles.push_back(reset_end_cycle);
      cut_names.push_back(set[i].name);
    end
  endtask

  // Decode one picture, wait until the block is idle, then reset
  task automatic reset_when_idle(nel_job jobs[$], int unsigned length, int unsigned kind);
    nel_job one[$];
    logic [31:0] value;
    string where = $sformatf("length %0d idle", length);
    one.push_back(jobs[0].copy());
    one[0].name = $sformatf("%s_len%0d_idle", jobs[0].name, length);
    streams.place(one[0]);
    driver.run(one);
    wait_status(32'h0F03_3F3F, 32'h0, 20000, {where, ": block idle after one picture"}, value);
    repeat (seed_draw(length, 3) % 64) @(posedge clk);
    $display("test reset_lengths: %s: reset after one decoded picture, at %0t", where, $time);
    reset_and_check(length, kind, where);
  endtask

  // Reset lengths: each length in early and late traffic and on an idle block, and after the
  // three resets the stream decoded again against the model
  task automatic test_reset_lengths();
    nel_job jobs[$];
    int unsigned later_writes = 0;
    load_jobs(jobs);
    if (jobs.size() < 16) begin
      check(0, "reset lengths test needs 16 jobs");
      return;
    end
    for (int unsigned length = 1; length <= RESET_LENGTH_MAX; length++) begin
      nel_job again[$];
      int unsigned count = NUM_ENGINES + 2 + length % 3;
      $display("test reset_lengths: reset of %0d cycles", length);
      reset_in_traffic(jobs, length, 0, (length - 1) % 3);
      reset_in_traffic(jobs, length, 1, length % 3);
      reset_when_idle(jobs, length, (length + 1) % 3);

      // Decode the first access units again and compare every record and completion
      for (int unsigned k = 0; k < count; k++) begin
        again.push_back(jobs[k].copy());
        again[$].name = $sformatf("%s_len%0d_again", jobs[k].name, length);
        streams.place(again[$]);
      end
      $display("test reset_lengths: length %0d: decode %0d access units again", length, count);
      driver.run(again);
    end

    // No record buffer cut off by a reset is written after it
    foreach (cut_regions[i]) begin
      if (mem.allow_last[cut_regions[i]] > cut_cycles[i]) begin
        later_writes++;
        $display("test reset_lengths: %s written at cycle %0d, after its reset at cycle %0d",
                 cut_names[i], mem.allow_last[cut_regions[i]], cut_cycles[i]);
      end
    end
    check(later_writes == 0, $sformatf(
          "%0d of %0d record buffers cut off by a reset written after it", later_writes,
          cut_regions.size()));

    $display(
        "test reset_lengths: %0d resets, with header reads outstanding %0d, engine reads %0d, write bursts %0d, header path busy %0d, an engine busy %0d, a register access cut %0d",
        resets_done, resets_header_reads, resets_engine_reads, resets_writes, resets_header_busy,
        resets_engines_busy, resets_cut_access);
    check(resets_header_reads > 0 && resets_engine_reads > 0 && resets_writes > 0 &&
              resets_engines_busy > 0,
          "resets met header reads, engine reads, record writes and busy engines");
    $display("test reset_lengths: %0d jobs and %0d record words compared", board.compared_jobs,
             board.compared_words);
  endtask

  initial begin
    rst_n = 1'b0;
    mem = new(axi);
    regs = new(axil);
    board = new(mem, NUM_ENGINES);
    streams = new(mem);
    driver = new(regs, board, mem);
    regs.idle();
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "all";
    if (!$value$plusargs("SET=%s", set_name)) set_name = test_name;
    void'($value$plusargs("WATCHDOG=%d", watchdog_cycles));
    mem.trace = $test$plusargs("MEM_TRACE");
    if ($test$plusargs("NO_BACKPRESSURE")) begin
      mem.arready_percent = 100;
      mem.awready_percent = 100;
      mem.wready_percent = 100;
      mem.rgap_percent = 0;
    end
    streams.rec_skew = $test$plusargs("REC_SKEW");
    void'($value$plusargs("READ_LATENCY=%d", mem.read_latency));
    void'($value$plusargs("READ_JITTER=%d", mem.read_jitter));
    void'($value$plusargs("WRITE_LATENCY=%d", mem.write_latency));
    void'($value$plusargs("RGAP_PERCENT=%d", mem.rgap_percent));
    if ($value$plusargs("READY_PERCENT=%d", mem.arready_percent)) begin
      mem.awready_percent = mem.arready_percent;
      mem.wready_percent = mem.arready_percent;
    end
    fork
      mem.run();
    join_none
    mem.in_reset = 1;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    mem.in_reset = 0;
    @(posedge clk);

    case (test_name)
      "registers": test_registers();
      "queues": test_queues();
      "reset": test_reset();
      "read_error": test_read_error();
      "natural", "damaged", "rewrite", "large": test_manifest();
      "random": test_random();
      "ring": test_ring();
      "overflow": test_overflow();
      "read_errors": test_read_errors();
      "reset_traffic": test_reset_traffic();
      "aggregate": test_aggregate();
      "selfcheck": test_selfcheck();
      "startup": test_startup();
      "short_units": test_short_units();
      "slice_pps": test_slice_pps();
      "dispatch": test_dispatch();
      "busy_count": test_busy_count();
      "reset_lengths": test_reset_lengths();
      "saved_sets": test_saved_sets();
      "all": begin
        test_registers();
        test_queues();
        test_reset();
        test_read_error();
      end
      default: check(0, $sformatf("unknown test %s", test_name));
    endcase

    if (ts_cover.pictures > 0)
      $display("test %s: transform-skip tools at the ports: %s", test_name, ts_cover.summary());
    if (rice_cover.pictures > 0)
      $display("test %s: persistent Rice at the ports: %s", test_name, rice_cover.summary());
    if (align_cover.pictures > 0)
      $display("test %s: bypass alignment at the ports: %s", test_name, align_cover.summary());
    $display("%0d passed, %0d failed", checks_passed, checks_failed);
    if (checks_failed != 0) $fatal(1, "test %s failed", test_name);
    $finish;
  end
endmodule
