// Scheduler unit test

module tb_sched #(
    parameter int NUM_ENGINES = 4
);

  localparam int ADDR_WIDTH = 40;
  localparam int NUM_SOURCES = NUM_ENGINES + 1;
  localparam int RING_DEPTH = 32;
  localparam int ENGINE_JOBS = 4;
  localparam int JOBS_BEFORE_RESET = 150;
  localparam int JOBS_AFTER_RESET = 600;
  localparam int MAX_JOBS = JOBS_BEFORE_RESET + JOBS_AFTER_RESET + 64;
  localparam bit [31:0] NO_CTU = 32'hFFFF_FFFF;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // Command and completion side
  logic cmd_valid = 1'b0;
  logic cmd_ready;
  logic [ADDR_WIDTH-1:0] cmd_bs_addr = '0;
  logic [31:0] cmd_bs_len = '0;
  logic [ADDR_WIDTH-1:0] cmd_rec_addr = '0;
  logic [31:0] cmd_rec_size = '0;
  logic [15:0] cmd_tag = '0;
  logic [4:0] cmd_slot = '0;
  logic cpl_valid;
  logic [4:0] cpl_slot;
  logic [7:0] cpl_error;
  logic [31:0] cpl_err_ctu;
  logic [3:0] cpl_engine;
  logic [31:0] cpl_bytes;
  logic [31:0] cpl_bins;
  logic [31:0] cpl_cycles;
  logic [31:0] cpl_rec_bytes;

  // Header path side
  logic job_valid;
  logic job_ready = 1'b0;
  logic [ADDR_WIDTH-1:0] job_bs_addr;
  logic [31:0] job_bs_len;
  logic [ADDR_WIDTH-1:0] job_rec_addr;
  logic [31:0] job_rec_size;
  logic [4:0] job_slot;
  logic hdr_done_valid = 1'b0;
  logic [4:0] hdr_done_slot = '0;
  logic [7:0] hdr_done_error = '0;
  logic [31:0] hdr_done_bytes = '0;
  logic [31:0] hdr_done_hdr_len = '0;
  logic [9:0] hdr_done_seg_count = '0;

  // Engine side
  logic [NUM_ENGINES-1:0] disp_valid;
  logic [NUM_ENGINES-1:0] disp_ready = '0;
  logic [4:0] disp_slot;
  logic [ADDR_WIDTH-1:0] disp_rec_addr;
  logic [31:0] disp_rec_size;
  logic [31:0] disp_hdr_len;
  logic [9:0] disp_seg_count;
  logic [NUM_ENGINES-1:0] eng_done_valid = '0;
  logic [5*NUM_ENGINES-1:0] eng_done_slot = '0;
  logic [8*NUM_ENGINES-1:0] eng_done_error = '0;
  logic [32*NUM_ENGINES-1:0] eng_done_err_ctu = '0;
  logic [32*NUM_ENGINES-1:0] eng_done_bins = '0;
  logic [32*NUM_ENGINES-1:0] eng_done_cycles = '0;
  logic [NUM_SOURCES-1:0] out_done_valid = '0;
  logic [32*NUM_SOURCES-1:0] out_done_bytes = '0;
  logic [8*NUM_SOURCES-1:0] out_done_error = '0;

  nel_sched #(
      .NUM_ENGINES   (NUM_ENGINES),
      .AXI_ADDR_WIDTH(ADDR_WIDTH)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .cmd_valid         (cmd_valid),
      .cmd_ready         (cmd_ready),
      .cmd_bs_addr       (cmd_bs_addr),
      .cmd_bs_len        (cmd_bs_len),
      .cmd_rec_addr      (cmd_rec_addr),
      .cmd_rec_size      (cmd_rec_size),
      .cmd_tag           (cmd_tag),
      .cmd_slot          (cmd_slot),
      .cpl_valid         (cpl_valid),
      .cpl_slot          (cpl_slot),
      .cpl_error         (cpl_error),
      .cpl_err_ctu       (cpl_err_ctu),
      .cpl_engine        (cpl_engine),
      .cpl_bytes         (cpl_bytes),
      .cpl_bins          (cpl_bins),
      .cpl_cycles        (cpl_cycles),
      .cpl_rec_bytes     (cpl_rec_bytes),
      .job_valid         (job_valid),
      .job_ready         (job_ready),
      .job_bs_addr       (job_bs_addr),
      .job_bs_len        (job_bs_len),
      .job_rec_addr      (job_rec_addr),
      .job_rec_size      (job_rec_size),
      .job_slot          (job_slot),
      .hdr_done_valid    (hdr_done_valid),
      .hdr_done_slot     (hdr_done_slot),
      .hdr_done_error    (hdr_done_error),
      .hdr_done_bytes    (hdr_done_bytes),
      .hdr_done_hdr_len  (hdr_done_hdr_len),
      .hdr_done_seg_count(hdr_done_seg_count),
      .disp_valid        (disp_valid),
      .disp_ready        (disp_ready),
      .disp_slot         (disp_slot),
      .disp_rec_addr     (disp_rec_addr),
      .disp_rec_size     (disp_rec_size),
      .disp_hdr_len      (disp_hdr_len),
      .disp_seg_count    (disp_seg_count),
      .eng_done_valid    (eng_done_valid),
      .eng_done_slot     (eng_done_slot),
      .eng_done_error    (eng_done_error),
      .eng_done_err_ctu  (eng_done_err_ctu),
      .eng_done_bins     (eng_done_bins),
      .eng_done_cycles   (eng_done_cycles),
      .out_done_valid    (out_done_valid),
      .out_done_bytes    (out_done_bytes),
      .out_done_error    (out_done_error)
  );

  // Results
  int passed = 0;
  int failed = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("tb_sched: %s at %0t", what, $time);
    end
  endfunction

  // Everything known about one job
  typedef struct {
    bit [4:0]  slot;
    bit [39:0] bs_addr;
    bit [31:0] bs_len;
    bit [39:0] rec_addr;
    bit [31:0] rec_size;
    bit        hdr_seen;
    int        hdr_cycle;
    bit [7:0]  hdr_error;
    bit [31:0] hdr_bytes;
    bit [31:0] hdr_len;
    bit [9:0]  seg_count;
    bit        out0_seen;
    int        out0_cycle;
    bit [31:0] out0_bytes;
    bit [7:0]  out0_error;
    bit        dispatched;
    int        engine;
    bit        eng_seen;
    int        eng_cycle;
    bit [7:0]  eng_error;
    bit [31:0] eng_err_ctu;
    bit [31:0] eng_bins;
    bit [31:0] eng_cycles;
    bit        engout_seen;
    int        engout_cycle;
    bit [31:0] engout_bytes;
    bit [7:0]  engout_error;
    bit        completed;
  } job_t;

  job_t jobs[MAX_JOBS];
  int cycle = 0;

  // Command source and completion ring
  int next_job = 0;
  int job_limit = 0;
  int ring_alloc = 0;
  int ring_head = 0;
  int ring_count = 0;
  int slot_job[RING_DEPTH];
  bit slot_done[RING_DEPTH];
  int popped = 0;
  int pop_pause = 0;
  int next_pop_job = 0;

  // Header path stub
  int header_order[$];
  bit header_busy = 0;
  int header_job;
  int header_end;
  int source_queue[NUM_SOURCES][$];
  int source_due[NUM_SOURCES][$];
  int source_last_due[NUM_SOURCES];

  // Engine stubs
  bit engine_current[NUM_ENGINES];
  int engine_current_job[NUM_ENGINES];
  int engine_end[NUM_ENGINES];
  bit engine_pending[NUM_ENGINES];
  int engine_pending_job[NUM_ENGINES];
  int engine_inflight[NUM_ENGINES];
  int engine_order[NUM_ENGINES][$];
  int engine_long;

  // Dispatch model
  int next_dispatch = 0;
  bit [NUM_ENGINES-1:0] previous_disp_valid = '0;
  bit [NUM_ENGINES-1:0] previous_eligible = '0;
  bit [NUM_ENGINES-1:0] previous_idle = '0;

  // Coverage
  int cov_dispatch[NUM_ENGINES];
  int cov_header_failed = 0;
  int cov_writer_failed = 0;
  int cov_out_of_order = 0;
  int cov_engine_full = 0;
  int cov_out_before_hdr = 0;
  int cov_ring_full = 0;
  int cov_reports_together = 0;
  int cov_idle_over_busy = 0;

  function automatic int lowest(bit [NUM_ENGINES-1:0] mask);
    for (int e = 0; e < NUM_ENGINES; e++) begin
      if (mask[e]) return e;
    end
    return -1;
  endfunction

  // Expected completion of one job
  task automatic check_completion(int id, int engine_seen);
    job_t j = jobs[id];
    bit [7:0] error;
    bit [31:0] err_ctu;
    bit [31:0] rec_bytes;
    bit failed_header = j.hdr_error != 0 || j.out0_error != 0;

    check(!j.completed, "one completion per job");
    check(j.hdr_seen && j.out0_seen && j.hdr_cycle < cycle && j.out0_cycle < cycle,
          "completion after both header reports");
    err_ctu   = NO_CTU;
    rec_bytes = j.out0_bytes;
    if (failed_header) begin
      check(!j.dispatched, "failed header job never dispatched");
      error = j.hdr_error != 0 ? j.hdr_error : j.out0_error;
      check(cpl_engine == 4'd15 && cpl_bins == 0 && cpl_cycles == 0,
            "undispatched completion has engine 15, no bins, no cycles");
    end else begin
      check(
          j.dispatched && j.eng_seen && j.engout_seen && j.eng_cycle < cycle &&
                j.engout_cycle < cycle,
          "completion after engine and writer reports");
      check(cpl_engine == 4'(j.engine) && cpl_bins == j.eng_bins && cpl_cycles == j.eng_cycles,
            "engine, bins and cycles");
      if (j.eng_error != 0) begin
        error   = j.eng_error;
        err_ctu = j.eng_err_ctu;
      end else begin
        error = j.engout_error;
      end
      rec_bytes = j.out0_bytes + j.engout_bytes;
    end
    check(cpl_error == error, $sformatf("job %0d error %02x, expected %02x", id, cpl_error, error));
    check(cpl_err_ctu == err_ctu, "error CTU");
    check(cpl_bytes == j.hdr_bytes, "bytes scanned");
    check(cpl_rec_bytes == rec_bytes, "record bytes");
    jobs[id].completed = 1;
  endtask

  // Clear the environment at reset
  task automatic reset_environment();
    ring_alloc = 0;
    ring_head  = 0;
    ring_count = 0;
    for (int s = 0; s < RING_DEPTH; s++) begin
      slot_job[s]  = -1;
      slot_done[s] = 0;
    end
    next_pop_job  = next_job;
    next_dispatch = next_job;
    header_order.delete();
    header_busy = 0;
    for (int s = 0; s < NUM_SOURCES; s++) begin
      source_queue[s].delete();
      source_due[s].delete();
      source_last_due[s] = 0;
    end
    for (int e = 0; e < NUM_ENGINES; e++) begin
      engine_current[e]  = 0;
      engine_pending[e]  = 0;
      engine_inflight[e] = 0;
      engine_order[e].delete();
    end
    previous_disp_valid = '0;
    previous_eligible   = '0;
    previous_idle       = '0;
  endtask

  // Queue a writer report in order for its source
  function automatic void schedule_out(int source, int id, int delay);
    int due = cycle + delay;
    if (due <= source_last_due[source]) due = source_last_due[source] + 1;
    source_last_due[source] = due;
    source_queue[source].push_back(id);
    source_due[source].push_back(due);
  endfunction

  // Cycle-level monitor, model and stubs
  always @(posedge clk) begin
    bit [NUM_ENGINES-1:0] eligible;
    bit [NUM_ENGINES-1:0] idle;
    bit [NUM_ENGINES-1:0] offer;
    int reports;

    cycle++;
    if (!rst_n) begin
      reset_environment();
    end else begin
      // Completions
      if (cpl_valid) begin
        automatic int id = slot_job[cpl_slot];
        check(id >= 0 && !slot_done[cpl_slot], "completion for an allocated slot");
        if (id >= 0) begin
          check_completion(id, cpl_engine);
          if (jobs[id].dispatched) begin
            automatic int e = jobs[id].engine;
            check(engine_order[e].size() > 0 && engine_order[e][0] == id,
                  "engine completions in dispatch order");
            if (engine_order[e].size() > 0) void'(engine_order[e].pop_front());
            engine_inflight[e]--;
          end
          for (int k = next_pop_job; k < id; k++) begin
            if (!jobs[k].completed) begin
              cov_out_of_order++;
              break;
            end
          end
        end
        slot_done[cpl_slot] = 1;
      end

      // Engines the scheduler may choose this cycle, and those with no picture left to report
      for (int e = 0; e < NUM_ENGINES; e++) begin
        eligible[e] = disp_ready[e] && engine_inflight[e] < ENGINE_JOBS;
        idle[e] = !engine_current[e] && !engine_pending[e];
        if (engine_inflight[e] == ENGINE_JOBS) cov_engine_full++;
      end

      // New offers follow the dispatch rule of the cycle before
      offer = disp_valid & ~previous_disp_valid;
      if (offer != 0) begin
        automatic int e = lowest(offer);
        automatic int id = slot_job[disp_slot];
        check($onehot(offer), "one offer at a time");
        if ((previous_eligible & previous_idle) != 0) begin
          check(e == lowest(previous_eligible & previous_idle), $sformatf(
                "offer to engine %0d, expected the lowest idle engine %0d",
                e,
                lowest(
                    previous_eligible & previous_idle
                )
                ));
          if (lowest(previous_eligible) != e) cov_idle_over_busy++;
        end else begin
          check(e == lowest(previous_eligible), $sformatf(
                "offer to engine %0d, expected the lowest free engine %0d",
                e,
                lowest(
                    previous_eligible
                )
                ));
        end
        while (next_dispatch < next_job &&
               (jobs[next_dispatch].hdr_error != 0 || jobs[next_dispatch].out0_error != 0)) begin
          next_dispatch++;
        end
        check(id == next_dispatch, $sformatf(
              "dispatch order, job %0d expected %0d", id, next_dispatch));
        if (id >= 0) begin
          check(
              jobs[id].hdr_seen && jobs[id].out0_seen && jobs[id].hdr_cycle < cycle - 1 &&
                    jobs[id].out0_cycle < cycle - 1,
              "no dispatch before header reports");
          check(
              disp_rec_addr == jobs[id].rec_addr && disp_rec_size == jobs[id].rec_size &&
                    disp_hdr_len == jobs[id].hdr_len && disp_seg_count == jobs[id].seg_count,
              "dispatch payload");
        end
        next_dispatch++;
      end
      previous_disp_valid = disp_valid & ~disp_ready;
      previous_eligible   = eligible;
      previous_idle       = idle;

      // Dispatch transfers start or queue a picture in the engine stub
      for (int e = 0; e < NUM_ENGINES; e++) begin
        if (disp_valid[e] && disp_ready[e]) begin
          automatic int id = slot_job[disp_slot];
          jobs[id].dispatched = 1;
          jobs[id].engine = e;
          engine_inflight[e]++;
          engine_order[e].push_back(id);
          cov_dispatch[e]++;
          if (!engine_current[e]) begin
            engine_current[e] = 1;
            engine_current_job[e] = id;
            engine_end[e] = cycle + $urandom_range(2, 60) + (($urandom_range(0, 9) == 0) ? 400 : 0);
          end else begin
            engine_pending[e] = 1;
            engine_pending_job[e] = id;
          end
        end
      end

      // Header path takes jobs in command order
      if (job_valid && job_ready) begin
        automatic int id = header_order.pop_front();
        check(
            job_slot == jobs[id].slot && job_bs_addr == jobs[id].bs_addr &&
                  job_bs_len == jobs[id].bs_len && job_rec_addr == jobs[id].rec_addr &&
                  job_rec_size == jobs[id].rec_size,
            "header job payload");
        header_busy = 1;
        header_job  = id;
        header_end  = cycle + $urandom_range(1, 30);
        schedule_out(0, id, $urandom_range(1, 60));
      end

      // Record reports visible this cycle
      reports = 0;
      if (hdr_done_valid) begin
        jobs[header_job].hdr_seen  = 1;
        jobs[header_job].hdr_cycle = cycle;
        if (jobs[header_job].out0_seen) cov_out_before_hdr++;
        header_busy = 0;
        reports++;
      end
      for (int s = 0; s < NUM_SOURCES; s++) begin
        if (out_done_valid[s]) begin
          automatic int id = source_queue[s].pop_front();
          void'(source_due[s].pop_front());
          reports++;
          if (s == 0) begin
            jobs[id].out0_seen  = 1;
            jobs[id].out0_cycle = cycle;
          end else begin
            jobs[id].engout_seen  = 1;
            jobs[id].engout_cycle = cycle;
          end
        end
      end
      for (int e = 0; e < NUM_ENGINES; e++) begin
        if (eng_done_valid[e]) begin
          jobs[engine_current_job[e]].eng_seen  = 1;
          jobs[engine_current_job[e]].eng_cycle = cycle;
          reports++;
          schedule_out(1 + e, engine_current_job[e], $urandom_range(1, 120));
          engine_current[e] = engine_pending[e];
          engine_current_job[e] = engine_pending_job[e];
          engine_end[e] = cycle + $urandom_range(2, 60);
          engine_pending[e] = 0;
        end
      end
      if (reports > 1) cov_reports_together++;

      // Take a job from the command source
      if (cmd_valid && cmd_ready) begin
        jobs[next_job].slot   = 5'(ring_alloc);
        slot_job[ring_alloc]  = next_job;
        slot_done[ring_alloc] = 0;
        header_order.push_back(next_job);
        ring_alloc = (ring_alloc + 1) % RING_DEPTH;
        ring_count++;
        next_job++;
      end
      if (ring_count == RING_DEPTH) cov_ring_full++;

      // Pop completions in ring order, with long pauses now and then
      if (pop_pause > 0) begin
        pop_pause--;
      end else if ($urandom_range(0, 999) == 0) begin
        pop_pause = $urandom_range(200, 2000);
      end
      if (slot_done[ring_head] && pop_pause == 0 && $urandom_range(0, 3) != 0) begin
        check(slot_job[ring_head] == next_pop_job, "ring pops in submission order");
        slot_done[ring_head] = 0;
        slot_job[ring_head] = -1;
        ring_head = (ring_head + 1) % RING_DEPTH;
        ring_count--;
        next_pop_job++;
        popped++;
      end
    end

    // Drive the next cycle
    if (rst_n) begin
      // Command source
      if (!cmd_valid || cmd_ready) begin
        if (next_job < job_limit && ring_count < RING_DEPTH && $urandom_range(0, 3) != 0) begin
          automatic int id = next_job;
          jobs[id] = '{default: 0};
          jobs[id].bs_addr = {8'($urandom), 32'($urandom)};
          jobs[id].bs_len = $urandom;
          jobs[id].rec_addr = {8'($urandom), 26'($urandom), 6'd0};
          jobs[id].rec_size = {29'($urandom), 3'd0};
          cmd_valid <= 1'b1;
          cmd_bs_addr <= jobs[id].bs_addr;
          cmd_bs_len <= jobs[id].bs_len;
          cmd_rec_addr <= jobs[id].rec_addr;
          cmd_rec_size <= jobs[id].rec_size;
          cmd_tag <= 16'(id);
          cmd_slot <= 5'(ring_alloc);
        end else begin
          cmd_valid <= 1'b0;
        end
      end

      // Header path reports
      job_ready <= !header_busy && !(job_valid && job_ready) && $urandom_range(0, 2) != 0;
      hdr_done_valid <= 1'b0;
      if (header_busy && cycle >= header_end && !hdr_done_valid) begin
        automatic int id = header_job;
        jobs[id].hdr_error = ($urandom_range(0, 9) == 0) ? 8'($urandom_range('h11, 'h18)) : 8'd0;
        jobs[id].hdr_bytes = $urandom;
        jobs[id].hdr_len   = {16'd0, 13'($urandom), 3'd0};
        jobs[id].seg_count = 10'($urandom);
        if (jobs[id].hdr_error != 0) cov_header_failed++;
        hdr_done_valid <= 1'b1;
        hdr_done_slot <= jobs[id].slot;
        hdr_done_error <= jobs[id].hdr_error;
        hdr_done_bytes <= jobs[id].hdr_bytes;
        hdr_done_hdr_len <= jobs[id].hdr_len;
        hdr_done_seg_count <= jobs[id].seg_count;
      end

      // Writer reports, in order per source
      for (int s = 0; s < NUM_SOURCES; s++) begin
        out_done_valid[s] <= 1'b0;
        if (source_due[s].size() > 0 && cycle >= source_due[s][0] && !out_done_valid[s]) begin
          automatic int id = source_queue[s][0];
          automatic bit [7:0] error = 8'd0;
          automatic bit [31:0] bytes = {20'd0, 12'($urandom)};
          if ($urandom_range(0, 19) == 0) error = $urandom_range(0, 1) ? 8'h21 : 8'h22;
          if (s == 0) begin
            jobs[id].out0_bytes = bytes;
            jobs[id].out0_error = error;
            if (error != 0 && jobs[id].hdr_error == 0) cov_writer_failed++;
          end else begin
            jobs[id].engout_bytes = bytes;
            jobs[id].engout_error = error;
          end
          out_done_valid[s] <= 1'b1;
          out_done_bytes[32*s+:32] <= bytes;
          out_done_error[8*s+:8] <= error;
        end
      end

      // Engines finish their current picture
      for (int e = 0; e < NUM_ENGINES; e++) begin
        eng_done_valid[e] <= 1'b0;
        disp_ready[e] <= !engine_pending[e];
        if (engine_current[e] && cycle >= engine_end[e] && !eng_done_valid[e]) begin
          automatic int id = engine_current_job[e];
          jobs[id].eng_error = ($urandom_range(0, 9) == 0) ? 8'($urandom_range(1, 'h0D)) : 8'd0;
          jobs[id].eng_err_ctu = jobs[id].eng_error != 0 ? 32'($urandom_range(0, 1000)) : NO_CTU;
          jobs[id].eng_bins = $urandom;
          jobs[id].eng_cycles = $urandom;
          eng_done_valid[e] <= 1'b1;
          eng_done_slot[5*e+:5] <= jobs[id].slot;
          eng_done_error[8*e+:8] <= jobs[id].eng_error;
          eng_done_err_ctu[32*e+:32] <= jobs[id].eng_err_ctu;
          eng_done_bins[32*e+:32] <= jobs[id].eng_bins;
          eng_done_cycles[32*e+:32] <= jobs[id].eng_cycles;
        end
      end
    end else begin
      cmd_valid <= 1'b0;
      job_ready <= 1'b0;
      hdr_done_valid <= 1'b0;
      out_done_valid <= '0;
      eng_done_valid <= '0;
      disp_ready <= '0;
    end
  end

  task automatic wait_done(int target, int limit);
    int waited = 0;
    while (popped < target && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    check(popped >= target, $sformatf("all jobs complete (%0d of %0d)", popped, target));
  endtask

  // Test sequence
  initial begin
    int reset_at;
    for (int s = 0; s < RING_DEPTH; s++) slot_job[s] = -1;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    $display("tb_sched: %0d engines, traffic then reset in mid-traffic", NUM_ENGINES);
    job_limit = JOBS_BEFORE_RESET;
    reset_at  = 0;
    while (popped < JOBS_BEFORE_RESET / 2 && reset_at < 200000) begin
      @(negedge clk);
      reset_at++;
    end
    check(ring_count > 0, "reset lands while jobs are in flight");
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n  = 1'b1;
    popped = 0;

    $display("tb_sched: %0d jobs after reset", JOBS_AFTER_RESET);
    job_limit = next_job + JOBS_AFTER_RESET;
    wait_done(JOBS_AFTER_RESET, 2000000);
    repeat (20) @(negedge clk);
    check(!cpl_valid && disp_valid == 0 && !job_valid, "scheduler idle at the end");

    for (int e = 0; e < NUM_ENGINES; e++) begin
      $display("tb_sched: engine %0d took %0d pictures", e, cov_dispatch[e]);
      check(cov_dispatch[e] > 0, "every engine used");
    end
    $display("tb_sched: coverage header-failed %0d writer-failed %0d out-of-order %0d",
             cov_header_failed, cov_writer_failed, cov_out_of_order);
    $display("tb_sched: coverage engine-full %0d out-before-header %0d ring-full %0d together %0d",
             cov_engine_full, cov_out_before_hdr, cov_ring_full, cov_reports_together);
    $display("tb_sched: coverage idle engine chosen over a lower busy one %0d", cov_idle_over_busy);
    check(cov_header_failed > 0, "covered header failure");
    check(cov_writer_failed > 0, "covered header section write failure");
    check(cov_ring_full > 0, "covered full completion ring");
    check(cov_reports_together > 0, "covered reports in one cycle");
    check(cov_out_before_hdr > 0, "covered writer report before header report");
    if (NUM_ENGINES > 1) begin
      check(cov_out_of_order > 0, "covered out-of-order completion");
      check(cov_engine_full > 0, "covered engine with four jobs");
      check(cov_idle_over_busy > 0, "covered idle engine chosen over a lower busy one");
    end

    $display("tb_sched: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_sched: FAILED");
    $finish;
  end

  // Watchdog
  initial begin
    repeat (3000000) @(posedge clk);
    $fatal(1, "tb_sched: watchdog expired");
  end

endmodule
