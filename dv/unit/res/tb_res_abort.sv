// Residual coding abort sweep testbench
`include "nel_defs.vh"

module tb_res_abort #(
    parameter int TAIL_OVERLAP = 1
);

  localparam int MAX_CYCLES = 20000;
  localparam int DRAIN_CYCLES = 8;

  `include "tb_res_harness.svh"

  int runs;
  int window_before;
  int window_after;
  int fire_pct;
  int afull_pct;
  int seed;
  bit fire_at_abort;
  int halt_cycles;
  bit every_sub_block;
  bit debug;

  // Groups that can hold the last bin of a sub-block
  localparam int CLOSE_SIGN = 0;
  localparam int CLOSE_REMAINING = 1;
  localparam int CLOSE_MIXED = 2;
  localparam int CLOSE_REGULAR = 3;
  localparam int CLOSE_KINDS = 4;

  // Aborts at the close of a sub-block: one cycle before its closing cycle, in it and in the
  // cycle after it (the read error in the closing cycle), with the runs that kept its record
  int edge_runs[3];
  int edge_kept[3];
  int read_error_kind[CLOSE_KINDS];
  int read_error_escape;
  int read_error_block_end;

  function automatic string fail_context();
    return "";
  endfunction

  task automatic finish_run();
    $display("res_abort: %0d blocks, %0d coded sub-blocks, %0d runs", block_start.size(),
             sb_pos.size(), runs);
    if (halt_cycles == 0) begin
      $display(
          "res_abort: aborts one cycle before the closing cycle %0d (%0d kept), in it %0d (%0d kept), after it %0d (%0d kept)",
          edge_runs[0], edge_kept[0], edge_runs[1], edge_kept[1], edge_runs[2], edge_kept[2]);
      $display(
          "res_abort: read error in the closing cycle: %0d sign groups, %0d remaining-level groups, %0d mixed groups, %0d regular bins, %0d with escape codes, %0d closing their block",
          read_error_kind[CLOSE_SIGN], read_error_kind[CLOSE_REMAINING],
          read_error_kind[CLOSE_MIXED], read_error_kind[CLOSE_REGULAR], read_error_escape,
          read_error_block_end);
    end
    report_align("res_abort", 0);
    // The counter ports are tied off, so no counter is ever written
    if (stat_writes_up + stat_writes_down != 0) begin
      $display("FAIL: %0d StatCoeff writes without persistent Rice adaptation",
               stat_writes_up + stat_writes_down);
      failed++;
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("test_res_abort failed");
    $finish;
  endtask

  // Stimulus draws from a generator that restarts for every run of a block
  logic [31:0] draw_state;

  function automatic int draw(input int range);
    draw_state = draw_state ^ (draw_state << 13);
    draw_state = draw_state ^ (draw_state >> 17);
    draw_state = draw_state ^ (draw_state << 5);
    return int'(draw_state % range);
  endfunction

  // Results of a run: the cycle in which each coded sub-block's last bin fired, with the trace
  // position and the operation of that cycle, the record words written and the trace position
  // reached before the abort
  int close_at[$];
  int close_from[$];
  logic [3:0] close_op[$];
  longint unsigned got[$];
  int done_pos;
  int sweep_runs;

  // Run one block from tb_valid (cycle 0); abort at cycle abort_at, or never if it is negative
  task automatic run_block(input int block, input int abort_at);
    int rel, avail, first_sb, count, quiet_at, from;
    logic [3:0] op;
    bit active, aborted, returned, ok;

    first_sb = block_first_sb[block];
    count = block_sb_count[block];
    close_at.delete();
    close_from.delete();
    close_op.delete();
    for (int k = 0; k < count; k++) begin
      close_at.push_back(-1);
      close_from.push_back(-1);
      close_op.push_back(`NEL_OP_NONE);
    end
    got.delete();
    draw_state = 32'h9E37_79B9 ^ (seed * 32'd7919) ^ (block * 32'd104729);
    if (draw_state == 0) draw_state = 1;
    tpos = block_start[block];
    hold_op = `NEL_OP_NONE;
    hold_ctx = 8'd0;
    hold_n = {1'b0, `NEL_STALL_HANDOFF};
    active = 0;
    aborted = 0;
    returned = 0;
    done_pos = -1;
    quiet_at = -1;
    rel = 0;
    repeat (2) @(posedge clk);

    forever begin
      @(posedge clk);
      #(DRIVE_STEP);
      if (stop_requested) finish_run();

      // Drive the early signals of this cycle
      abort = 1'b0;
      tb_valid = 1'b0;
      if (rel == 0) begin
        drive_block();
        active = 1;
      end
      if (rel == abort_at) begin
        abort = 1'b1;
        aborted = 1;
        done_pos = tpos;
      end
      rec_afull = (draw(100) < afull_pct);
      s2_op = hold_op;
      if (!active) s2_fire = 1'b0;
      else if (hold_op == `NEL_OP_NONE) s2_fire = 1'b1;
      else s2_fire = (draw(100) < fire_pct);
      // The core returns S2 to idle at the abort, so nothing fires in that cycle, and after its
      // own error (OVERRUN) it fires nothing from the detection cycle on
      if (abort && !fire_at_abort) s2_fire = 1'b0;
      if (abort_at >= 0 && rel < abort_at && rel >= abort_at - halt_cycles) s2_fire = 1'b0;

      // Drive garbage on the late inputs, then the values from the trace
      s2_bin = draw(2);
      s2_byp_bits = draw(16);
      s2_byp_n = draw(4) + 1;
      #(DRIVE_STEP);
      avail = 0;
      if (active && hold_op == `NEL_OP_REG) begin
        drive_regular(ok);
        if (!ok) finish_run();
      end else if (active && hold_op == `NEL_OP_BYP) begin
        drive_bypass(avail);
        if (avail == 0) finish_run();
        s2_byp_n = draw(int'(hold_n)) + 1;
      end else if (active && hold_op != `NEL_OP_NONE) begin
        fail($sformatf("block %0d: unexpected operation %0d", block, hold_op));
      end
      #(DRIVE_STEP);
      check_align(active && !abort);

      if (debug)
        $display(
            "%0t rel=%0d act=%0d s2=%0d/%0d/%0d fire=%0d abort=%0d used=%0d done=%0d tpos=%0d",
            $time,
            rel,
            active,
            hold_op,
            hold_ctx,
            hold_n,
            s2_fire,
            abort,
            byp_used,
            byp_done,
            tpos
        );

      if (rec_valid) got.push_back(rec_data);
      if (res_err) fail($sformatf("block %0d: error %0d on a good block", block, res_err_code));

      // After the abort the engine ends the segment in the first cycle with no record word and
      // res_rec_busy low, so every record kept must be covered by res_rec_busy until its last word
      if (aborted || (returned && abort_at < 0)) begin
        active  = 0;
        hold_op = `NEL_OP_NONE;
        if (rec_valid && quiet_at >= 0)
          fail($sformatf(
               "block %0d, abort at cycle %0d: record word at cycle %0d after res_rec_busy fell at %0d",
               block,
               abort_at,
               rel,
               quiet_at
               ));
        if (!rec_busy && !rec_valid && quiet_at < 0) quiet_at = rel;
        if (quiet_at >= 0 && rel >= quiet_at + DRAIN_CYCLES) break;
      end else if (active && tb_done) begin
        if (hold_op != `NEL_OP_NONE || t_kind[tpos] != K_E)
          fail($sformatf("block %0d: returned at trace entry %0d", block, tpos));
        active   = 0;
        returned = 1;
        hold_op  = `NEL_OP_NONE;
      end else if (active && s2_fire) begin
        from = tpos;
        op   = hold_op;
        if (hold_op == `NEL_OP_REG) begin
          tpos++;
          take_candidate(s2_bin);
        end else if (hold_op == `NEL_OP_BYP) begin
          take_bypass(avail, 0);
          take_candidate(byp_done);
        end else begin
          take_candidate(1'b0);
        end
        for (int k = 0; k < count; k++) begin
          if (close_at[k] < 0 && sb_pos[first_sb+k] <= tpos) begin
            close_at[k]   = rel;
            close_from[k] = from;
            close_op[k]   = op;
          end
        end
      end
      rel++;
      if (rel > MAX_CYCLES) begin
        fail($sformatf("block %0d: no end after %0d cycles", block, MAX_CYCLES));
        finish_run();
      end
    end
    if (!aborted) done_pos = tpos;
  endtask

  // Compare the words written with the records of the sub-blocks whose last bin fired before
  // the abort cycle, that is in the read error cycle at the latest
  task automatic check_words(input int block, input int abort_at);
    longint unsigned want[$];
    int first_sb;
    int kept;
    first_sb = block_first_sb[block];
    kept = 0;
    for (int k = 0; k < block_sb_count[block]; k++) begin
      if (sb_pos[first_sb+k] <= done_pos) begin
        kept++;
        for (int w = 0; w < sb_words[first_sb+k]; w++)
        want.push_back(exp_words[sb_rec_start[first_sb+k]+w]);
      end
    end
    if (got.size() != want.size()) begin
      fail($sformatf(
           "block %0d, abort at cycle %0d: %0d record words written, %0d expected (%0d of %0d sub-blocks closed)",
           block,
           abort_at,
           got.size(),
           want.size(),
           kept,
           block_sb_count[block]
           ));
      return;
    end
    foreach (want[i]) begin
      if (got[i] !== want[i]) begin
        fail($sformatf(
             "block %0d, abort at cycle %0d: record word %0d is %016h, expected %016h",
             block,
             abort_at,
             i,
             got[i],
             want[i]
             ));
        return;
      end
    end
    passed++;
  endtask

  // Name the group that held the last bin of coded sub-block s
  function automatic int close_kind(input int s, input int from, input logic [3:0] op);
    if (op == `NEL_OP_REG) return CLOSE_REGULAR;
    if (sb_remaining[s] == 0) return CLOSE_SIGN;
    if (from >= sb_pos[s] - sb_remaining[s]) return CLOSE_REMAINING;
    return CLOSE_MIXED;
  endfunction

  // Count an abort next to the closing cycle of sub-block k, and check that the run closed the
  // sub-block exactly when the abort came after its closing cycle
  task automatic count_edge(input int block, input int k, input int d, input int abort_at,
                            input int kind);
    int s;
    bit kept;
    s = block_first_sb[block] + k;
    kept = sb_pos[s] <= done_pos;
    if (kept != (d > 0) || (kept && close_at[k] != abort_at - 1)) begin
      fail($sformatf(
           "block %0d, sub-block %0d, abort at cycle %0d: closed at cycle %0d in the run, %0d cycles from the closing cycle",
           block,
           k,
           abort_at,
           close_at[k],
           d
           ));
      return;
    end
    edge_runs[d+1]++;
    edge_kept[d+1] += kept;
    if (d > 0) begin
      read_error_kind[kind]++;
      read_error_escape += sb_escape[s];
      read_error_block_end += (k == block_sb_count[block] - 1);
    end
  endtask

  initial begin
    string trace_path, rec_path;
    int ref_close[$];
    int ref_kind [$];
    int swept;
    int at;
    passed = 0;
    failed = 0;
    runs = 0;
    sweep_runs = 0;
    foreach (edge_runs[i]) edge_runs[i] = 0;
    foreach (edge_kept[i]) edge_kept[i] = 0;
    foreach (read_error_kind[i]) read_error_kind[i] = 0;
    read_error_escape = 0;
    read_error_block_end = 0;
    if (!$value$plusargs("trace=%s", trace_path)) trace_path = "abort.trace";
    if (!$value$plusargs("records=%s", rec_path)) rec_path = "abort.hex";
    if (!$value$plusargs("fire_pct=%d", fire_pct)) fire_pct = 85;
    if (!$value$plusargs("afull_pct=%d", afull_pct)) afull_pct = 10;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("before=%d", window_before)) window_before = 3;
    if (!$value$plusargs("after=%d", window_after)) window_after = 4;
    fire_at_abort   = $test$plusargs("fire_at_abort");
    every_sub_block = $test$plusargs("every_sub_block");
    if (!$value$plusargs("halt=%d", halt_cycles)) halt_cycles = 0;
    debug = $test$plusargs("debug");
    read_trace(trace_path);
    read_records(rec_path);
    lower_from_tu_records();
    foreach (block_err[b]) begin
      if (block_err[b]) begin
        $display("FAIL: block %0d of %s has an error, the sweep takes good blocks only", b,
                 trace_path);
        $fatal(1);
      end
    end
    foreach (sb_remaining[s]) begin
      if (sb_remaining[s] < 0) begin
        $display("FAIL: sub-block mark %0d of %s gives no remaining-level bins", s, trace_path);
        $fatal(1);
      end
    end
    swept = 0;
    foreach (sb_escape[k]) if (sb_escape[k] || every_sub_block) swept++;
    $display(
        "res_abort: %0d sub-blocks %0s, aborts from %0d cycles before to %0d after their close",
        swept, every_sub_block ? "in all" : "with escape codes", window_before, window_after);
    $display(
        "res_abort: %0d blocks, %0d coded sub-blocks, %0d record words from %s, TAIL_OVERLAP %0d",
        block_start.size(), sb_pos.size(), exp_words.size(), trace_path, TAIL_OVERLAP);

    reset_unit();

    foreach (block_start[block]) begin
      // Find the close cycles without an abort, and check every record
      run_block(block, -1);
      runs++;
      check_words(block, -1);
      ref_close = close_at;
      ref_kind.delete();
      foreach (close_at[k])
      ref_kind.push_back(close_kind(block_first_sb[block] + k, close_from[k], close_op[k]));
      if (ref_close.size() != block_sb_count[block])
        fail($sformatf(
             "block %0d: %0d close cycles for %0d coded sub-blocks",
             block,
             ref_close.size(),
             block_sb_count[block]
             ));
      foreach (ref_close[k]) begin
        if (ref_close[k] < 0) fail($sformatf("block %0d: sub-block %0d never closed", block, k));
      end

      // Abort at every cycle of the window around each close of a chosen sub-block
      swept = 0;
      foreach (ref_close[k]) begin
        if (!sb_escape[block_first_sb[block]+k] && !every_sub_block) continue;
        for (int d = -window_before; d <= window_after; d++) begin
          at = ref_close[k] + d;
          if (at < 1) continue;
          run_block(block, at);
          runs++;
          swept++;
          sweep_runs++;
          // The run must match the reference run up to the abort
          foreach (close_at[j])
          if (close_at[j] >= 0 && close_at[j] != ref_close[j])
            fail($sformatf("block %0d: run with abort at %0d is not the reference run", block, at));
          check_words(block, at);
          if (halt_cycles == 0 && d >= -1 && d <= 1) count_edge(block, k, d, at, ref_kind[k]);
        end
      end
      if ((block + 1) % 10 == 0)
        $display("res_abort: %0d blocks, %0d runs, %0d checks passed", block + 1, runs, passed);
    end
    if (sweep_runs == 0) fail("no run aborted a block");
    if (halt_cycles == 0 && window_before >= 1 && window_after >= 1) begin
      if (edge_runs[2] == 0) fail("no abort in the cycle after a closing cycle");
      if (every_sub_block) begin
        if (read_error_kind[CLOSE_SIGN] == 0) fail("no read error at a sign group that closes");
        if (read_error_kind[CLOSE_REMAINING] == 0)
          fail("no read error at a remaining-level group that closes");
        if (read_error_kind[CLOSE_MIXED] == 0)
          fail("no read error at a group of sign and remaining-level bins that closes");
        if (read_error_escape == 0) fail("no read error at the close of an escape code");
        if (read_error_block_end == 0) fail("no read error at the close of a block");
      end
    end
    finish_run();
  end

endmodule
