// Residual coding unit testbench
`include "nel_defs.vh"

module tb_res #(
    parameter int TAIL_OVERLAP = 1
);

  localparam int MAX_IDLE = 20000;

  `include "tb_res_harness.svh"

  int blocks;
  int err_blocks;
  int cycles;
  int bins_reg;
  int bins_byp;

  // Throughput figures
  bit perf;
  string perf_name;
  int busy_cycles;
  int none_cycles[8];
  int reg_cycles;
  int byp_cycles;
  bit prev_reg;

  function automatic string fail_context();
    return $sformatf(" (trace entry %0d, block %0d, time %0t)", tpos, blocks, $time);
  endfunction

  // Core model state
  bit active;
  bit starting;
  int expect_err;
  int gap;
  int idle_cycles;
  int fire_pct;
  int afull_pct;
  bit exact_error_bin;
  int past_trace;
  longint unsigned got_words[$];
  int b2b_pct;
  bit field_noise;
  bit ret_pending;
  int ret_pos;
  int b2b_starts;
  int late_starts[3];
  logic [31:0] cand_early;

  // Handoffs held in P_START: the HANDOFF NONE in S2 does not fire in the tb_valid cycle and
  // one to three cycles after it. Blocks are counted by the way out of P_START: transform skip
  // allowed, bypassed with explicit RDPCM, explicit RDPCM without either, bypassed without
  // explicit RDPCM, and the rest.
  localparam logic [4:0] PHASE_START = 5'd1;
  localparam int START_KINDS = 5;
  int start_hold_pct;
  int start_hold;
  bit start_check;
  int start_kind;
  int start_blocks[START_KINDS];
  int start_holds[START_KINDS];
  int byp_avail;
  bit debug;

  // Injected aborts: a block is aborted at a chosen cycle, the records kept
  // after the abort are checked, and the block is then replayed whole
  int abort_pct;
  int aborts;
  int exp_pos;
  int block_exp_pos;
  int block_start_pos;
  int choice_pos;
  int replay_pos;
  bit inject_next;
  bit inject;
  bit check_kept;
  int abort_at;
  int abort_after_close;
  int abort_delay;
  int closes_seen;
  int closes_before_abort;
  int records_seen;

  // StatCoeff counters: the model's counters at each block start are checked when they follow
  // from the previous block, in the cycle after the handoff, once the write of the tb_done
  // cycle has landed. An aborted block starts again from its own start counters.
  bit stat_synced;
  bit stat_check_pending;
  logic [4*`NEL_STAT_W-1:0] stat_check_value;
  logic [4*`NEL_STAT_W-1:0] stat_snapshot;
  int stat_checks;
  int persist_blocks;

  // Waits with reason RECORD, checked from the generator's code marks. After the last bin of a
  // sub-block the unit waits only once a prefix of the block has reached the overflow length of
  // its Rice parameter, or when a prefix of the sub-block came within three ones of it, and with
  // TAIL_OVERLAP at 0 after the last bin of every block. A DC sub-block without coefficients
  // closes with the Rice parameter that the last code left, counted as a prefix of no ones. Any
  // other wait is for a free bank and needs the record writer busy when the wait was taken.
  localparam int CLOSE_MARGIN = 3;
  int sb_at_pos[int];
  int cur_block;
  int ret_block;
  bit take_busy;
  int wait_blocks;
  int wait_overflow_blocks;
  int wait_close_allowed;
  int wait_near_allowed;
  int wait_bank_allowed;

  task automatic check_stat(input logic [4*`NEL_STAT_W-1:0] want, input string when);
    stat_checks++;
    if (stat_coeff !== want) begin
      fail($sformatf(
           "StatCoeff %0d %0d %0d %0d %s, expected %0d %0d %0d %0d",
           stat_model[0],
           stat_model[1],
           stat_model[2],
           stat_model[3],
           when,
           want[5:0],
           want[11:6],
           want[17:12],
           want[23:18]
           ));
    end else begin
      passed++;
    end
  endtask

  // Block index of the block at trace entry p, past its error mark
  function automatic int block_at(input int p);
    return x_block[(t_kind[p]==K_ERR)?p+1 : p];
  endfunction

  function automatic int next_block(input int from);
    int p;
    p = from;
    while (p < t_kind.size() && t_kind[p] != K_X && t_kind[p] != K_ERR) p++;
    return p;
  endfunction

  // Hand the block at trace entry p over
  task automatic start_block(input int p);
    int b;
    tpos = p;
    expect_err = 0;
    if (t_kind[tpos] == K_ERR) begin
      expect_err = t_a[tpos];
      tpos++;
    end
    b = x_block[tpos];
    cur_block = b;
    rice_persist = block_persist[b];
    persist_blocks += block_persist[b];
    if (block_has_stat[b]) begin
      if (block_stat_follows[b] && stat_synced) begin
        stat_check_pending = 1;
        stat_check_value   = block_stat[b];
      end else begin
        foreach (stat_model[i]) stat_model[i] = block_stat[b][6*i+:6];
      end
      stat_snapshot = block_stat[b];
      stat_synced   = 1;
    end else begin
      stat_snapshot = stat_coeff;
    end
    drive_block();
    starting   = 1;
    past_trace = 0;
    got_words.delete();

    // Draw a held handoff, with no draw when the run holds none
    start_kind = tb_ts_allowed ? 0 : (tb_bypass && tb_explicit) ? 1 : tb_explicit ? 2 :
        tb_bypass ? 3 : 4;
    start_blocks[start_kind]++;
    start_hold = 0;
    if (start_hold_pct != 0 && $urandom_range(99) < start_hold_pct) begin
      start_hold = $urandom_range(4, 2);
      start_holds[start_kind]++;
    end
  endtask

  // Pick the cycles from a return to the next handoff
  task automatic pick_gap();
    if (perf) begin
      gap = 0;
    end else if (b2b_pct > 0) begin
      gap = $urandom_range(1);
      late_starts[gap+1]++;
    end else begin
      gap = $urandom_range(3);
    end
  endtask

  task automatic finish_run();
    if (final_has_stat && stat_synced) check_stat(final_stat, "after the last block");
    if (persist_blocks != 0 && !exact_error_bin &&
        (stat_writes_up == 0 || stat_writes_down == 0 || (stat_checks == 0 && !job_persist)))
      fail("a run under persistent Rice adaptation without counter writes up, down or checks");
    if (persist_blocks != 0)
      $display(
          "res: %0d blocks under persistent Rice adaptation, %0d StatCoeff checks, %0d writes up and %0d down",
          persist_blocks,
          stat_checks,
          stat_writes_up,
          stat_writes_down
      );
    $display("res: %0d blocks (%0d with errors), %0d regular and %0d bypass bins in %0d cycles",
             blocks, err_blocks, bins_reg, bins_byp, cycles);
    if (abort_pct != 0) $display("res: %0d blocks aborted and replayed", aborts);
    if (b2b_pct > 0) begin
      $display("res: handoffs in the tb_done cycle %0d, one cycle later %0d, two cycles later %0d",
               b2b_starts, late_starts[1], late_starts[2]);
      if (b2b_starts == 0) fail("no handoff in a tb_done cycle");
    end
    if (start_hold_pct != 0) report_start_holds();
    if (code_marks) begin
      $display(
          "waits: %0d blocks checked for RECORD waits (%0d with an overflow-length prefix), waits allowed after a last bin %0d from such a prefix and %0d within %0d ones of it, bank waits %0d",
          wait_blocks, wait_overflow_blocks, wait_close_allowed, wait_near_allowed, CLOSE_MARGIN,
          wait_bank_allowed);
      if (wait_blocks == 0 && failed == 0 && blocks > err_blocks) fail("no block checked for RECORD waits");
    end
    if (perf) report_perf();
    report_align("res", 1);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("test_res failed");
    $finish;
  endtask

  // Allow a wait after the last bin of a sub-block only from an overflow-length prefix on, and a
  // wait elsewhere only while the record writer was busy
  task automatic check_record_wait();
    int k;
    bit at_end;
    at_end = (tpos < t_kind.size()) && (t_kind[tpos] == K_E);
    if (sb_at_pos.exists(tpos) || at_end) begin
      k = sb_at_pos.exists(tpos) ? sb_at_pos[tpos] : -1;
      if ((k >= 0) ? sb_overflow[k] : block_overflow[cur_block]) begin
        wait_close_allowed++;
      end else if ((k >= 0) ? (sb_margin[k] <= CLOSE_MARGIN) :
          (overflow_ones(block_end_rice[cur_block]) <= CLOSE_MARGIN)) begin
        wait_near_allowed++;
      end else if (at_end && TAIL_OVERLAP == 0) begin
        wait_close_allowed++;
      end else begin
        fail($sformatf(
             "block %0d waits with reason RECORD after the last bin of %s, with no prefix at the overflow length (smallest margin %0d)",
             cur_block,
             (k >= 0) ? $sformatf("its coded sub-block %0d", k - block_first_sb[cur_block]) :
                 "the block",
             (k >= 0) ? sb_margin[k] : 99
             ));
        finish_run();
      end
    end else if (take_busy) begin
      wait_bank_allowed++;
    end else begin
      fail($sformatf("block %0d waits with reason RECORD with the record writer idle", cur_block));
      finish_run();
    end
  endtask

  // Report the held handoffs by block kind, and fail a kind that the run holds too rarely
  task automatic report_start_holds();
    string names[START_KINDS];
    names = '{
        "transform skip allowed",
        "bypassed with explicit RDPCM",
        "explicit RDPCM only",
        "bypassed only",
        "other"
    };
    for (int k = 0; k < START_KINDS; k++) begin
      $display("res: held handoffs, %s: %0d of %0d blocks", names[k], start_holds[k],
               start_blocks[k]);
      if (start_blocks[k] >= 20 && start_holds[k] == 0)
        fail($sformatf("no held handoff among %0d blocks of kind %s", start_blocks[k], names[k]));
    end
  endtask

  // Report bins per busy cycle and the NONE cycles by reason
  task automatic report_perf();
    real rate;
    rate = (busy_cycles != 0) ? real'(bins_reg + bins_byp) / real'(busy_cycles) : 0.0;
    $display(
        "perf: %s: %0d blocks, %0d bins (%0d regular, %0d bypass) in %0d busy cycles, %0.3f bins per cycle",
        perf_name, blocks, bins_reg + bins_byp, bins_reg, bins_byp, busy_cycles, rate);
    $display(
        "perf: %s: cycles regular %0d, bypass %0d, NONE prefetch %0d (%0.1f%%), record %0d, handoff %0d",
        perf_name, reg_cycles, byp_cycles, none_cycles[`NEL_STALL_PREFETCH],
        (busy_cycles != 0) ? 100.0 * none_cycles[`NEL_STALL_PREFETCH] / busy_cycles : 0.0,
        none_cycles[`NEL_STALL_RECORD], none_cycles[`NEL_STALL_HANDOFF]);
  endtask

  initial begin
    string trace_path, rec_path;
    int p;
    bit sel;
    bit ok;
    passed = 0;
    failed = 0;
    blocks = 0;
    err_blocks = 0;
    cycles = 0;
    bins_reg = 0;
    bins_byp = 0;
    if (!$value$plusargs("trace=%s", trace_path)) trace_path = "res_trace.txt";
    if (!$value$plusargs("records=%s", rec_path)) rec_path = "res_records.txt";
    if (!$value$plusargs("fire_pct=%d", fire_pct)) fire_pct = 85;
    if (!$value$plusargs("afull_pct=%d", afull_pct)) afull_pct = 10;
    if (!$value$plusargs("abort_pct=%d", abort_pct)) abort_pct = 0;
    if (!$value$plusargs("b2b_pct=%d", b2b_pct)) b2b_pct = 0;
    if (!$value$plusargs("start_hold_pct=%d", start_hold_pct)) start_hold_pct = 0;
    field_noise = $test$plusargs("field_noise");
    debug = $test$plusargs("debug");
    perf = $test$plusargs("perf");
    exact_error_bin = $test$plusargs("exact_error_bin");
    if (!$value$plusargs("name=%s", perf_name)) perf_name = trace_path;
    if (perf) begin
      fire_pct  = 100;
      afull_pct = 0;
    end
    busy_cycles = 0;
    reg_cycles = 0;
    byp_cycles = 0;
    prev_reg = 0;
    foreach (none_cycles[i]) none_cycles[i] = 0;
    read_trace(trace_path);
    read_records(rec_path);
    lower_from_tu_records();
    foreach (sb_pos[k]) sb_at_pos[sb_pos[k]] = k;
    $display("res: %0d trace entries, %0d record words from %s", t_kind.size(), exp_words.size(),
             trace_path);

    reset_unit();
    active = 0;
    expect_err = 0;
    gap = 0;
    idle_cycles = 0;
    aborts = 0;
    exp_pos = 0;
    block_exp_pos = 0;
    block_start_pos = -1;
    choice_pos = -1;
    replay_pos = -1;
    inject_next = 0;
    inject = 0;
    check_kept = 0;
    abort_at = -1;
    closes_seen = 0;
    closes_before_abort = 0;
    records_seen = 0;
    ret_pending = 0;
    ret_pos = 0;
    b2b_starts = 0;
    foreach (late_starts[i]) late_starts[i] = 0;
    start_hold  = 0;
    start_check = 0;
    foreach (start_blocks[i]) start_blocks[i] = 0;
    foreach (start_holds[i]) start_holds[i] = 0;
    stat_synced = 0;
    stat_check_pending = 0;
    stat_checks = 0;
    persist_blocks = 0;
    cur_block = 0;
    ret_block = 0;
    take_busy = 0;
    wait_blocks = 0;
    wait_overflow_blocks = 0;
    wait_close_allowed = 0;
    wait_near_allowed = 0;
    wait_bank_allowed = 0;

    forever begin
      @(posedge clk);
      #(DRIVE_STEP);
      if (stop_requested) finish_run();
      cycles++;
      idle_cycles++;
      if (idle_cycles > MAX_IDLE) begin
        fail("no progress");
        finish_run();
      end

      // Drive the early signals of this cycle
      abort = 1'b0;
      tb_valid = 1'b0;
      starting = 0;

      // Check the counters that a block starts with
      if (stat_check_pending) check_stat(stat_check_value, "at a block start");
      stat_check_pending = 0;

      // Check that a held handoff waits in P_START
      if (start_check && dut.phase_reg !== PHASE_START) begin
        fail($sformatf("held handoff in phase %0d, not P_START", dut.phase_reg));
      end else if (start_check) begin
        passed++;
      end
      start_check = 0;

      // Abort an injected block at its chosen cycle and go back to its start
      if (active && inject && (cycles == abort_at) && !tb_done && !res_err) begin
        abort = 1'b1;
        inject = 0;
        inject_next = 0;
        active = 0;
        aborts++;
        closes_before_abort = closes_seen;
        check_kept = 1;
        foreach (stat_model[i]) stat_model[i] = stat_snapshot[6*i+:6];
        replay_pos = block_start_pos;
        tpos = block_start_pos;
        start_hold = 0;
        hold_op = `NEL_OP_NONE;
        hold_n = {1'b0, `NEL_STALL_HANDOFF};
        idle_cycles = 0;
      end

      ret_pending = 0;

      // Drive other values on the block fields between handoffs
      if (field_noise) begin
        tb_log2 = 3'($urandom_range(5, 2));
        tb_cidx = 2'($urandom_range(2));
        tb_lower = 1'($urandom_range(1));
        tb_scan = 2'($urandom_range(2));
        {tb_ts_ctx, tb_explicit, tb_implicit, tb_ts_allowed, tb_bypass, tb_sdh} =
            6'($urandom_range(63));
        if (align_marks || job_align) bypass_align = 1'($urandom_range(1));
      end

      // Hand the next block over in the return cycle of this one
      // An injected block neither makes nor takes such a handoff and starts only from idle with
      // the record queue drained. The test does not model which records of the previous block
      // survive an abort that lands just after a handoff, so the two are kept apart.
      if (active && !inject && expect_err == 0 && hold_op == `NEL_OP_NONE &&
          hold_n == {1'b0, `NEL_STALL_HANDOFF} && tpos < t_kind.size() && t_kind[tpos] == K_E &&
          $urandom_range(
              99
          ) < b2b_pct) begin
        p = next_block(tpos + 1);
        if (p < t_kind.size() && !(t_kind[p] == K_ERR && rec_busy) && !(block_has_stat[block_at(
                p
            )] && !block_stat_follows[block_at(
                p
            )])) begin
          ret_pending = 1;
          ret_pos = tpos;
          ret_block = cur_block;
          b2b_starts++;
          choice_pos  = p;
          inject_next = 0;
          start_block(p);
        end
      end else if (!active) begin
        p = next_block(tpos);
        if (p != choice_pos) begin
          choice_pos = p;
          inject_next = (abort_pct != 0) && (p != replay_pos) && (p < t_kind.size()) &&
              (t_kind[p] != K_ERR) && ($urandom_range(99) < abort_pct);
        end
        // Let the records of the last block drain before the end or an error block
        if (p >= t_kind.size()) begin
          if (!rec_busy) begin
            if (exp_pos != exp_words.size())
              fail($sformatf("%0d record words never written", exp_words.size() - exp_pos));
            finish_run();
          end
        end else if (check_kept) begin
          // Every sub-block closed before the abort keeps its whole record
          if (!rec_busy) begin
            if (records_seen != closes_before_abort) begin
              fail($sformatf(
                   "%0d records kept after an abort, %0d sub-blocks closed before it",
                   records_seen,
                   closes_before_abort
                   ));
            end else begin
              passed++;
            end
            check_kept = 0;
            exp_pos = block_exp_pos;
          end
        end else if (gap > 0) begin
          gap--;
        end else if (t_kind[p] == K_ERR && rec_busy) begin
          gap = 0;
        end else if (inject_next && rec_busy) begin
          gap = 0;
        end else begin
          inject = inject_next;
          inject_next = 0;
          block_start_pos = p;
          block_exp_pos = exp_pos;
          closes_seen = 0;
          records_seen = 0;
          abort_after_close = $urandom_range(3, 1);
          abort_delay = $urandom_range(3, 1);
          abort_at = ($urandom_range(1) == 0) ? cycles + 1 + $urandom_range(300, 1) : -1;
          start_block(p);
        end
      end
      rec_afull = ($urandom_range(99) < afull_pct);
      s2_op = hold_op;
      if (hold_op == `NEL_OP_NONE) s2_fire = (start_hold == 0);
      else s2_fire = ($urandom_range(99) < fire_pct);
      start_check = starting && (start_hold != 0);
      if (start_hold != 0) start_hold--;

      // Drive garbage on the late inputs, then sample the candidates
      s2_bin = $urandom_range(1);
      s2_byp_bits = $urandom_range(15);
      s2_byp_n = $urandom_range(4, 1);
      #(DRIVE_STEP);
      cand_early = {c0_align, c0_op, c0_ctx, c0_n, c1_align, c1_op, c1_ctx, c1_n};
      #(DRIVE_STEP);

      // Drive the late inputs from the trace
      byp_avail = 0;
      if (active && expect_err != 0 && (tpos >= t_kind.size() || t_kind[tpos] == K_E)) begin
        byp_avail = 4;
      end else if (active && hold_op == `NEL_OP_REG) begin
        drive_regular(ok);
        if (!ok) finish_run();
        passed++;
      end else if (active && hold_op == `NEL_OP_BYP) begin
        drive_bypass(byp_avail);
        if (byp_avail == 0) finish_run();
        passed++;
        // The core resolves one bin in the first bypass cycle after a regular bin
        if (perf) s2_byp_n = prev_reg ? 3'd1 : hold_n;
        else s2_byp_n = $urandom_range(hold_n, 1);
      end else if (active && hold_op != `NEL_OP_NONE) begin
        fail($sformatf("unexpected operation %0d", hold_op));
      end
      #(DRIVE_STEP);

      if (debug) begin
        $display(
            "%0t act=%0d phase=%0d s2=%0d/%0d/%0d fire=%0d bin=%0d bits=%b n=%0d used=%0d done=%0d c0=%0d/%0d/%0d c1=%0d/%0d/%0d tpos=%0d pre=%0d suf=%0d rice=%0d",
            $time, active, dut.phase_reg, hold_op, hold_ctx, hold_n, s2_fire, s2_bin, s2_byp_bits,
            s2_byp_n, byp_used, byp_done, c0_op, c0_ctx, c0_n, c1_op, c1_ctx, c1_n, tpos,
            dut.u_byp.prefix_reg, dut.u_byp.suffix_reg, dut.u_byp.rice_reg);
      end

      // Count the sub-blocks an injected block closes, and abort one to three cycles
      // after one of them when no cycle was drawn
      if (active && inject && dut.close_we) begin
        closes_seen++;
        if ((closes_seen == abort_after_close) && (abort_at < 0)) abort_at = cycles + abort_delay;
      end

      // Count the busy cycles of the unit
      if (active || starting) begin
        busy_cycles++;
        if (hold_op == `NEL_OP_NONE) none_cycles[hold_n]++;
        else if (hold_op == `NEL_OP_REG) reg_cycles++;
        else if (hold_op == `NEL_OP_BYP) byp_cycles++;
      end
      if (s2_fire) prev_reg = (hold_op == `NEL_OP_REG);

      // Check a wait with reason RECORD in a block without an error
      if (code_marks && active && expect_err == 0 && hold_op == `NEL_OP_NONE &&
          hold_n == {1'b0, `NEL_STALL_RECORD})
        check_record_wait();

      // Check the late independence of the candidates
      if (active && cand_early !== {c0_align, c0_op, c0_ctx, c0_n, c1_align, c1_op, c1_ctx, c1_n})
      begin
        fail("candidate changed with a late input");
      end

      // Check the alignment of the candidates up to the end of the block's trace
      check_align(active && !(expect_err != 0 && (tpos >= t_kind.size() || t_kind[tpos] == K_E)));

      // Collect record words
      if (rec_valid) begin
        got_words.push_back(rec_data);
        if (rec_last) records_seen++;
        if (expect_err == 0) begin
          if (exp_pos >= exp_words.size()) begin
            fail($sformatf("unexpected record word %016h", rec_data));
          end else begin
            if (rec_data !== exp_words[exp_pos]) begin
              fail($sformatf("record word %016h, expected %016h", rec_data, exp_words[exp_pos]));
            end else begin
              passed++;
            end
            exp_pos++;
          end
        end
      end

      // Handle errors and block ends
      if (res_err) begin
        if (expect_err == 0) begin
          fail($sformatf("error %0d raised on a good block", res_err_code));
        end else if (res_err_code != expect_err[7:0]) begin
          fail($sformatf("error %0d, expected %0d", res_err_code, expect_err));
        end else begin
          passed++;
        end
        // The error follows the last traced bin of its block, with no bin past it
        if (exact_error_bin && expect_err != 0) begin
          if (tpos < t_kind.size() && t_kind[tpos] != K_E)
            fail($sformatf("error %0d raised before trace entry %0d was decoded", res_err_code, tpos
                 ));
          else if (past_trace != 0)
            fail($sformatf(
                 "error %0d raised after %0d operations past the trace", res_err_code, past_trace));
          else passed++;
        end
        abort = 1'b1;
        active = 0;
        stat_synced = 0;
        err_blocks++;
        blocks++;
        while (tpos < t_kind.size() && t_kind[tpos] != K_E) tpos++;
        tpos++;
        hold_op = `NEL_OP_NONE;
        hold_n = {1'b0, `NEL_STALL_HANDOFF};
        gap = perf ? 0 : $urandom_range(3);
        idle_cycles = 0;
        continue;
      end
      if (ret_pending && !tb_done) begin
        fail("no tb_done with the HANDOFF NONE of a finished block in S2");
        finish_run();
      end
      if (tb_done) begin
        if (!active) fail("tb_done outside a block");
        if (hold_op != `NEL_OP_NONE || hold_n != {1'b0, `NEL_STALL_HANDOFF})
          fail("return without a HANDOFF NONE in S2");
        if (ret_pending) begin
          // The old block's trace end was checked before the handoff
          passed++;
        end else begin
          if (expect_err != 0) fail("block ended without its error");
          if (tpos >= t_kind.size() || t_kind[tpos] != K_E) begin
            fail("block returned before the end of its trace");
            while (tpos < t_kind.size() && t_kind[tpos] != K_E) tpos++;
          end else begin
            passed++;
          end
          tpos++;
          active = 0;
        end
        if (code_marks && (ret_pending || expect_err == 0)) begin
          wait_blocks++;
          wait_overflow_blocks += block_overflow[ret_pending ? ret_block : cur_block];
        end
        blocks++;
        if (blocks % 100 == 0) $display("res: %0d blocks, %0d checks passed", blocks, passed);
        hold_op = `NEL_OP_NONE;
        hold_n = {1'b0, `NEL_STALL_HANDOFF};
        idle_cycles = 0;
        if (!ret_pending) begin
          pick_gap();
          continue;
        end
      end

      // Advance the core model
      if (starting) active = 1;
      if (active && s2_fire) begin
        sel = 0;
        if (expect_err != 0 && (tpos >= t_kind.size() || t_kind[tpos] == K_E)) begin
          sel = (hold_op == `NEL_OP_BYP) ? byp_done : s2_bin;
          if (hold_op == `NEL_OP_REG || hold_op == `NEL_OP_BYP) past_trace++;
        end else if (hold_op == `NEL_OP_REG) begin
          sel = s2_bin;
          tpos++;
          bins_reg++;
          idle_cycles = 0;
        end else if (hold_op == `NEL_OP_BYP) begin
          take_bypass(byp_avail, expect_err != 0);
          bins_byp += byp_used;
          sel = byp_done;
          idle_cycles = 0;
        end
        take_candidate(sel);
        take_busy = rec_busy;
      end
    end
  end

endmodule
