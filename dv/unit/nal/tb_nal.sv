// NAL parser unit test

`timescale 1ns / 1ps

module tb_nal;

  localparam int AW = 40;
  localparam int HEADER_JOBS = 60;
  localparam int FEED_SEGMENTS = 120;
  localparam int TIMEOUT = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  int passed = 0;
  int failed = 0;
  int cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("FAIL %s", what);
    end
  endtask

  // Shared memory image
  logic [7:0] mem[bit [AW-1:0]];

  function automatic logic [7:0] mem_byte(input logic [AW-1:0] a);
    if (mem.exists(a)) return mem[a];
    return 8'hA5;
  endfunction

  // Random payload byte with many zeros and small values
  function automatic logic [7:0] rand_byte();
    int r;
    r = $urandom_range(0, 99);
    if (r < 40) return 8'h00;
    if (r < 50) return 8'h01;
    if (r < 55) return 8'h02;
    if (r < 65) return 8'h03;
    return 8'($urandom_range(4, 255));
  endfunction

  // Add emulation prevention to an RBSP, marking inserted bytes
  task automatic add_ep(input logic [7:0] rbsp[$], output logic [7:0] raw[$], output bit is_ep[$]);
    int zeros = 0;
    raw   = {};
    is_ep = {};
    foreach (rbsp[i]) begin
      if (zeros >= 2 && rbsp[i] <= 8'h03) begin
        raw.push_back(8'h03);
        is_ep.push_back(1'b1);
        zeros = 0;
      end
      raw.push_back(rbsp[i]);
      is_ep.push_back(1'b0);
      zeros = (rbsp[i] == 8'h00) ? zeros + 1 : 0;
    end
    // A unit never ends in a zero byte
    if (raw.size() > 0 && raw[$] == 8'h00) begin
      raw.push_back(8'h03);
      is_ep.push_back(1'b1);
    end
  endtask

  // ------------------------------------------------------------------
  // Header mode
  // ------------------------------------------------------------------

  logic          start = 1'b0;
  logic [AW-1:0] start_addr = '0;
  logic          h_rd_valid = 1'b0;
  logic          h_rd_ready;
  logic [ 127:0] h_rd_data = '0;
  logic [  15:0] h_rd_keep = '0;
  logic          h_rd_last = 1'b0;
  logic          h_rd_err = 1'b0;
  logic          nu_valid;
  logic          nu_ready = 1'b0;
  logic [   5:0] nu_type;
  logic [   5:0] nu_layer_id;
  logic [   2:0] nu_tid;
  logic [AW-1:0] nu_addr;
  logic [AW-1:0] nu_end;
  logic          nu_end_valid;
  logic          win_valid;
  logic [  31:0] win_data;
  logic [   2:0] win_count;
  logic [AW-1:0] win_addr;
  logic [   2:0] win_take = '0;
  logic          win_end;
  logic          skip = 1'b0;
  logic          au_done;
  logic          au_err;

  nel_nal #(
      .AXI_ADDR_WIDTH(AW)
  ) u_nal (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (start),
      .start_addr  (start_addr),
      .rd_valid    (h_rd_valid),
      .rd_ready    (h_rd_ready),
      .rd_data     (h_rd_data),
      .rd_keep     (h_rd_keep),
      .rd_last     (h_rd_last),
      .rd_err      (h_rd_err),
      .nu_valid    (nu_valid),
      .nu_ready    (nu_ready),
      .nu_type     (nu_type),
      .nu_layer_id (nu_layer_id),
      .nu_tid      (nu_tid),
      .nu_addr     (nu_addr),
      .nu_end      (nu_end),
      .nu_end_valid(nu_end_valid),
      .win_valid   (win_valid),
      .win_data    (win_data),
      .win_count   (win_count),
      .win_addr    (win_addr),
      .win_take    (win_take),
      .win_end     (win_end),
      .skip        (skip),
      .au_done     (au_done),
      .au_err      (au_err)
  );

  // Expected units of the access unit being tested
  logic [AW-1:0] exp_addr[$];
  logic [AW-1:0] exp_end[$];
  logic [7:0] exp_hdr0[$];
  logic [7:0] exp_hdr1[$];
  int exp_first[$];
  int exp_count[$];
  logic [7:0] exp_rbsp[$];
  logic [AW-1:0] exp_rbsp_addr[$];
  logic [AW-1:0] au_base;
  int au_len;
  int err_beat;
  int gap_percent;
  bit job_abandon;
  int abandon_after;
  bit end_empty;

  // Build one access unit in memory
  task automatic gen_au(input int unit_total, input int max_len, input bit long_units);
    logic [AW-1:0] a;
    logic [7:0] rbsp[$];
    logic [7:0] raw[$];
    bit is_ep[$];
    int len;
    int lead;
    exp_addr = {};
    exp_end = {};
    exp_hdr0 = {};
    exp_hdr1 = {};
    exp_first = {};
    exp_count = {};
    exp_rbsp = {};
    exp_rbsp_addr = {};
    mem.delete();
    au_base = AW'({$urandom_range(1, 1 << 20), 4'h0}) + AW'($urandom_range(0, 15));
    a = au_base;

    // Leading zero bytes
    lead = $urandom_range(0, 3);
    repeat (lead) begin
      mem[a] = 8'h00;
      a++;
    end
    for (int u = 0; u < unit_total; u++) begin
      logic [7:0] h0;
      logic [7:0] h1;
      int shape;

      shape = $urandom_range(0, 99);

      // Start code of three or four bytes
      if ($urandom_range(0, 1) == 1 && u > 0) begin
        mem[a] = 8'h00;
        a++;
      end
      mem[a]   = 8'h00;
      mem[a+1] = 8'h00;
      mem[a+2] = 8'h01;
      a += 3;
      h0   = {1'b0, 6'($urandom_range(0, 63)), 1'($urandom_range(0, 1))};
      h1   = {5'($urandom_range(0, 31)), 3'($urandom_range(1, 7))};
      rbsp = {};
      if (shape < 3) begin
        // Unit of one header byte only
        if (h0 == 8'h00) h0 = 8'h40;
        exp_addr.push_back(a);
        exp_hdr0.push_back(h0);
        exp_hdr1.push_back(8'h00);
        exp_first.push_back(exp_rbsp.size());
        exp_count.push_back(0);
        mem[a] = h0;
        a++;
        exp_end.push_back(a);
      end else begin
        if (long_units && shape < 30) len = $urandom_range(64, 600);
        else len = $urandom_range(0, max_len);
        repeat (len) rbsp.push_back(rand_byte());
        if (len > 0 && $urandom_range(0, 9) == 0) begin
          // Trailing bits end in a nonzero byte before cabac_zero_words
          if (rbsp[$] == 8'h00) rbsp[$] = 8'h80;
          rbsp.push_back(8'h00);
          rbsp.push_back(8'h00);
        end else if (len > 0 && rbsp[$] == 8'h00) begin
          rbsp[$] = 8'h80;
        end
        add_ep(rbsp, raw, is_ep);
        exp_addr.push_back(a);
        exp_hdr0.push_back(h0);
        exp_hdr1.push_back(h1);
        exp_first.push_back(exp_rbsp.size());
        mem[a]   = h0;
        mem[a+1] = h1;
        a += 2;
        foreach (raw[i]) begin
          mem[a] = raw[i];
          if (!is_ep[i]) begin
            exp_rbsp.push_back(raw[i]);
            exp_rbsp_addr.push_back(a);
          end
          a++;
        end
        exp_count.push_back(exp_rbsp.size() - exp_first[$]);
        exp_end.push_back(a);
      end

      // Trailing zero bytes
      repeat ($urandom_range(
          0, 3
      )) begin
        mem[a] = 8'h00;
        a++;
      end
    end

    // End with a start code and no unit header, half the time in the last byte of a beat
    if (end_empty) begin
      if ($urandom_range(0, 1) == 1) begin
        repeat (int'(4'(4'd13 - a[3:0]))) begin
          mem[a] = 8'h00;
          a++;
        end
      end
      mem[a]   = 8'h00;
      mem[a+1] = 8'h00;
      mem[a+2] = 8'h01;
      a += 3;
      exp_addr.push_back(a);
      exp_hdr0.push_back(8'h00);
      exp_hdr1.push_back(8'h00);
      exp_first.push_back(exp_rbsp.size());
      exp_count.push_back(0);
      exp_end.push_back(a);
    end
    au_len = int'(a - au_base);
  endtask

  // Stream the access unit as aligned beats
  task automatic drive_au();
    logic [AW-1:0] beat;
    logic [AW-1:0] au_stop;
    int n = 0;
    au_stop = au_base + au_len;
    beat = {au_base[AW-1:4], 4'h0};
    while (beat < au_stop) begin
      logic [127:0] d;
      logic [ 15:0] k;
      for (int i = 0; i < 16; i++) begin
        logic [AW-1:0] a;
        a = beat + i;
        k[i] = (a >= au_base) && (a < au_stop);
        d[8*i+:8] = k[i] ? mem_byte(a) : 8'($urandom);
      end
      while ($urandom_range(
          0, 99
      ) < gap_percent) begin
        h_rd_valid <= 1'b0;
        @(posedge clk);
      end
      if (job_abandon && n >= abandon_after) begin
        h_rd_valid <= 1'b0;
        return;
      end
      h_rd_valid <= 1'b1;
      h_rd_data  <= d;
      h_rd_keep  <= k;
      h_rd_err   <= (n == err_beat);
      h_rd_last  <= (beat + 16 >= au_stop) || (n == err_beat);
      @(posedge clk);
      while (!h_rd_ready) @(posedge clk);
      if (n == err_beat) break;
      n++;
      beat += 16;
    end
    h_rd_valid <= 1'b0;
    h_rd_err   <= 1'b0;
    h_rd_last  <= 1'b0;
  endtask

  // Wait for a condition at the falling edge, with a time limit
  int wait_count;

  // Play the header parser against the expected unit list
  task automatic consume_au(input int max_units, input bit expect_err, input bit all_units);
    int u;
    for (u = 0; u < max_units; u++) begin
      int consumed;
      int target;
      int count;
      bit full;
      logic [AW-1:0] len;

      // Offer of the next unit
      wait_count = 0;
      @(negedge clk);
      while (!nu_valid) begin
        check(!au_done, $sformatf("unit %0d: au_done before the unit", u));
        if (au_done) return;
        @(negedge clk);
        wait_count++;
        if (wait_count > TIMEOUT) begin
          check(0, $sformatf("unit %0d: no offer", u));
          return;
        end
      end
      repeat ($urandom_range(
          0, 2
      )) begin
        check(nu_valid, "nu_valid held");
        @(negedge clk);
      end
      check(nu_addr == exp_addr[u], $sformatf(
            "unit %0d: nu_addr %h expected %h", u, nu_addr, exp_addr[u]));
      check(nu_type == exp_hdr0[u][6:1], $sformatf("unit %0d: nu_type", u));
      check(nu_layer_id == {exp_hdr0[u][0], exp_hdr1[u][7:3]}, $sformatf("unit %0d: nu_layer_id", u
            ));
      check(nu_tid == exp_hdr1[u][2:0] - 3'd1, $sformatf("unit %0d: nu_tid", u));
      nu_ready <= 1'b1;
      @(negedge clk);
      nu_ready <= 1'b0;
      len = exp_end[u] - exp_addr[u];
      if (len <= 64) begin
        check(
            nu_end_valid && nu_end == exp_end[u], $sformatf(
            "unit %0d: short unit end %h valid %0d expected %h", u, nu_end, nu_end_valid, exp_end[u]
            ));
      end

      // Window bytes
      count = exp_count[u];
      full = ($urandom_range(0, 99) < 75);
      target = full ? count : $urandom_range(0, count);
      consumed = 0;
      wait_count = 0;
      while (consumed < target) begin
        int t;
        win_take <= 3'd0;
        if (win_valid) begin
          int avail;
          avail = int'(win_count);
          check(avail >= 1 && avail <= 4, "win_count range");
          check(
              win_addr == exp_rbsp_addr[exp_first[u]+consumed], $sformatf(
              "unit %0d: win_addr %h expected %h", u, win_addr, exp_rbsp_addr[exp_first[u]+consumed]
              ));
          for (int i = 0; i < avail && consumed + i < count; i++) begin
            check(win_data[31-8*i-:8] == exp_rbsp[exp_first[u]+consumed+i], $sformatf(
                  "unit %0d byte %0d: %h expected %h",
                  u,
                  consumed + i,
                  win_data[31-8*i-:8],
                  exp_rbsp[exp_first[u]+consumed+i]
                  ));
          end
          check(consumed + avail <= count, $sformatf("unit %0d: window past the unit", u));
          if (win_end) check(consumed + avail == count, $sformatf("unit %0d: early win_end", u));
          if ($urandom_range(0, 3) == 0) t = $urandom_range(0, avail);
          else t = avail;
          if (t > target - consumed) t = target - consumed;
          win_take <= 3'(t);
          consumed += t;
        end
        @(negedge clk);
        wait_count++;
        if (wait_count > TIMEOUT) begin
          check(0, $sformatf("unit %0d: window stalled", u));
          win_take <= 3'd0;
          return;
        end
      end
      win_take <= 3'd0;

      // An exhausted unit shows an empty window with win_end
      if (full) begin
        wait_count = 0;
        while (!(win_end && !win_valid)) begin
          @(negedge clk);
          wait_count++;
          if (wait_count > 1000) begin
            check(0, $sformatf("unit %0d: no end after the last byte", u));
            break;
          end
        end
        check(!win_valid, $sformatf("unit %0d: bytes after the end", u));
      end
      skip <= 1'b1;
      @(negedge clk);
      skip <= 1'b0;

      // The unit's end stays visible until the next transfer
      wait_count = 0;
      while (!nu_valid && !au_done) begin
        @(negedge clk);
        wait_count++;
        if (wait_count > TIMEOUT) begin
          check(0, $sformatf("unit %0d: no next offer", u));
          return;
        end
      end
      if (u < max_units - 1 || all_units) begin
        check(nu_end_valid && nu_end == exp_end[u], $sformatf(
              "unit %0d: end %h valid %0d expected %h", u, nu_end, nu_end_valid, exp_end[u]));
      end
    end
    if (all_units) begin
      check(!nu_valid, "no unit beyond the expected list");
      check(au_done && (au_err == expect_err), $sformatf("au_done %0d au_err %0d", au_done, au_err
            ));
    end
  endtask

  // One header-mode job
  task automatic run_header_job(input int unit_total, input int max_len, input bit long_units,
                                input bit with_err);
    int units_checked;
    gen_au(unit_total, max_len, long_units);
    err_beat = -1;
    units_checked = exp_addr.size();
    if (with_err) begin
      logic [AW-1:0] err_addr;
      err_beat = $urandom_range(1, (au_len + int'(au_base[3:0])) / 16);
      err_addr = {au_base[AW-1:4], 4'h0} + 16 * err_beat;
      units_checked = 0;
      while (units_checked < exp_addr.size() && exp_end[units_checked] + 3 <= err_addr)
        units_checked++;
    end
    @(negedge clk);
    start <= 1'b1;
    start_addr <= au_base;
    @(negedge clk);
    start <= 1'b0;
    fork
      drive_au();
      consume_au(units_checked, with_err, !with_err);
    join
    if (with_err) begin
      // Skip whatever the cut left and expect the error at the end
      wait_count = 0;
      while (!au_done && wait_count < TIMEOUT) begin
        @(negedge clk);
        if (nu_valid) begin
          nu_ready <= 1'b1;
          @(negedge clk);
          nu_ready <= 1'b0;
          skip <= 1'b1;
          @(negedge clk);
          skip <= 1'b0;
        end
        wait_count++;
      end
      check(au_done && au_err, "read error reported at the end");
    end
  endtask

  // Start a header-mode job whose bytes stop after a drawn number of beats
  task automatic start_abandoned_job(input int after_min, input int after_max);
    gen_au(8, 80, 1'b1);
    gap_percent = 0;
    job_abandon = 1'b1;
    abandon_after = $urandom_range(after_min, after_max);
    err_beat = -1;
    @(negedge clk);
    start <= 1'b1;
    start_addr <= au_base;
    @(negedge clk);
    start <= 1'b0;
    drive_au();
  endtask

  // Window rate on a long unit and skip rate on another
  task automatic run_rate_job();
    int cycles;
    int consumed;
    int count;
    gen_au(2, 10, 1'b0);
    mem.delete();
    begin
      logic [AW-1:0] a;
      logic [7:0] rbsp[$];
      logic [7:0] raw[$];
      bit is_ep[$];
      a = au_base;
      exp_addr = {};
      exp_end = {};
      exp_hdr0 = {};
      exp_hdr1 = {};
      exp_first = {};
      exp_count = {};
      exp_rbsp = {};
      exp_rbsp_addr = {};
      for (int u = 0; u < 3; u++) begin
        mem[a]   = 0;
        mem[a+1] = 0;
        mem[a+2] = 1;
        a += 3;
        exp_addr.push_back(a);
        exp_hdr0.push_back(8'h26);
        exp_hdr1.push_back(8'h01);
        mem[a]   = 8'h26;
        mem[a+1] = 8'h01;
        a += 2;
        rbsp = {};
        repeat (4000)
        rbsp.push_back((u == 0) ? (($urandom_range(0, 2) == 0) ? 8'h00 : 8'h03) : 8'($urandom));
        rbsp[$] = 8'h80;
        add_ep(rbsp, raw, is_ep);
        exp_first.push_back(exp_rbsp.size());
        foreach (raw[i]) begin
          mem[a] = raw[i];
          if (!is_ep[i]) begin
            exp_rbsp.push_back(raw[i]);
            exp_rbsp_addr.push_back(a);
          end
          a++;
        end
        exp_count.push_back(exp_rbsp.size() - exp_first[$]);
        exp_end.push_back(a);
      end
      au_len = int'(a - au_base);
    end
    gap_percent = 0;
    @(negedge clk);
    start <= 1'b1;
    start_addr <= au_base;
    @(negedge clk);
    start <= 1'b0;
    fork
      drive_au();
      begin
        for (int u = 0; u < 3; u++) begin
          while (!nu_valid) @(negedge clk);
          check(nu_addr == exp_addr[u], "rate unit address");
          nu_ready <= 1'b1;
          @(negedge clk);
          nu_ready <= 1'b0;
          cycles = 0;
          consumed = 0;
          count = exp_count[u];
          if (u < 2) begin
            // Take everything the window offers
            while (!win_valid) @(negedge clk);
            while (consumed < count) begin
              if (win_valid) begin
                for (int i = 0; i < int'(win_count); i++) begin
                  if (win_data[31-8*i-:8] != exp_rbsp[exp_first[u]+consumed+i]) begin
                    check(0, "rate unit byte");
                  end
                end
                consumed += int'(win_count);
                win_take <= win_count;
              end else begin
                win_take <= 3'd0;
              end
              @(negedge clk);
              cycles++;
            end
            win_take <= 3'd0;
            $display("tb_nal: unit %0d window rate %0.2f bytes per cycle", u,
                     real'(count) / real'(cycles));
            check(real'(count) / real'(cycles) >= 3.9, "window sustains four bytes per cycle");
          end
          skip <= 1'b1;
          @(negedge clk);
          skip <= 1'b0;
          cycles = 1;
          while (!nu_valid && !au_done) begin
            @(negedge clk);
            cycles++;
          end
          if (u == 2) begin
            $display("tb_nal: skip of %0d bytes took %0d cycles", exp_end[u] - exp_addr[u], cycles);
            check(cycles <= (exp_end[u] - exp_addr[u]) / 16 + 24,
                  "skip at sixteen bytes per cycle");
          end
        end
        check(au_done && !au_err, "rate job done");
      end
    join
  endtask

  // ------------------------------------------------------------------
  // Engine mode
  // ------------------------------------------------------------------

  logic          flush = 1'b0;
  logic          drop = 1'b0;
  logic          f_rd_valid = 1'b0;
  logic          f_rd_ready;
  logic [ 127:0] f_rd_data = '0;
  logic [  15:0] f_rd_keep = '0;
  logic          f_rd_last = 1'b0;
  logic          f_rd_err = 1'b0;
  logic          sub_valid = 1'b0;
  logic          sub_ready;
  logic [AW-1:0] sub_start = '0;
  logic [AW-1:0] sub_end = '0;
  logic          sub_final = 1'b0;
  logic          by_valid;
  logic          by_ready = 1'b0;
  logic [   7:0] by_data;
  logic          by_sub_last;
  logic          by_seg_last;
  logic          by_err;

  nel_nal_feed #(
      .AXI_ADDR_WIDTH(AW)
  ) u_feed (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .drop       (drop),
      .rd_valid   (f_rd_valid),
      .rd_ready   (f_rd_ready),
      .rd_data    (f_rd_data),
      .rd_keep    (f_rd_keep),
      .rd_last    (f_rd_last),
      .rd_err     (f_rd_err),
      .sub_valid  (sub_valid),
      .sub_ready  (sub_ready),
      .sub_start  (sub_start),
      .sub_end    (sub_end),
      .sub_final  (sub_final),
      .by_valid   (by_valid),
      .by_ready   (by_ready),
      .by_data    (by_data),
      .by_sub_last(by_sub_last),
      .by_seg_last(by_seg_last),
      .by_err     (by_err)
  );

  // Segment ranges, substream ends and expected bytes
  logic [AW-1:0] seg_start_q[$];
  logic [AW-1:0] seg_stop_q[$];
  logic [AW-1:0] sub_end_q[$];
  bit sub_final_q[$];
  logic [AW-1:0] sub_begin_q[$];
  logic [9:0] out_q[$];
  int corner_first_two = 0;
  int corner_end_on_ep = 0;
  int corner_end_after_ep = 0;
  int feed_ready_percent;

  // Build one segment with substream splits near emulation-prevention bytes
  task automatic gen_segment(input logic [AW-1:0] base);
    logic [7:0] rbsp[$];
    logic [7:0] raw[$];
    bit is_ep[$];
    int cuts[$];
    int n;
    int tries;
    int subs;
    bit ok;
    n = $urandom_range(4, 300);
    repeat (n) rbsp.push_back(rand_byte());
    if ($urandom_range(0, 3) == 0) begin
      if (rbsp[$] == 8'h00) rbsp[$] = 8'h80;
      rbsp.push_back(8'h00);
      rbsp.push_back(8'h00);
    end else if (rbsp[$] == 8'h00) begin
      rbsp[$] = 8'h81;
    end
    add_ep(rbsp, raw, is_ep);

    // Preceding byte of the slice header is nonzero
    mem[base-1] = 8'hC7;
    foreach (raw[i]) mem[base+i] = raw[i];

    // Choose cuts, many of them on or beside emulation-prevention bytes
    subs  = $urandom_range(1, 6);
    tries = 0;
    do begin
      int c;
      ok   = 1'b1;
      cuts = {};
      for (int s = 1; s < subs; s++) begin
        int eps[$];
        foreach (is_ep[i]) if (is_ep[i]) eps.push_back(i);
        if (eps.size() > 0 && $urandom_range(0, 2) != 0) begin
          c = eps[$urandom_range(0, eps.size()-1)] + $urandom_range(0, 3) - 1;
        end else begin
          c = $urandom_range(1, raw.size() - 1);
        end
        if (c < 1 || c >= raw.size()) c = $urandom_range(1, raw.size() - 1);
        cuts.push_back(c);
      end
      cuts.sort();
      cuts.push_front(0);
      cuts.push_back(raw.size());

      // Every substream needs one RBSP byte at least
      for (int s = 0; s + 1 < cuts.size(); s++) begin
        int r = 0;
        for (int i = cuts[s]; i < cuts[s+1]; i++) if (!is_ep[i]) r++;
        if (r == 0) ok = 1'b0;
      end
      tries++;
    end while (!ok && tries < 50);
    if (!ok) begin
      cuts = {0, raw.size()};
    end

    seg_start_q.push_back(base);
    seg_stop_q.push_back(base + raw.size());
    for (int s = 0; s + 1 < cuts.size(); s++) begin
      int last_rbsp = -1;
      sub_begin_q.push_back(base + cuts[s]);
      sub_end_q.push_back(base + cuts[s+1]);
      sub_final_q.push_back(s + 2 == cuts.size());
      if (cuts[s] > 0 && is_ep[cuts[s]]) corner_first_two++;
      if (cuts[s] > 0 && cuts[s] + 1 < raw.size() && is_ep[cuts[s]+1]) corner_first_two++;
      if (is_ep[cuts[s+1]-1]) corner_end_on_ep++;
      if (cuts[s+1] >= 2 && is_ep[cuts[s+1]-2]) corner_end_after_ep++;
      for (int i = cuts[s]; i < cuts[s+1]; i++) if (!is_ep[i]) last_rbsp = i;
      for (int i = cuts[s]; i < cuts[s+1]; i++) begin
        if (!is_ep[i]) begin
          out_q.push_back({s + 2 == cuts.size() && i == last_rbsp, i == last_rbsp, raw[i]});
        end
      end
    end
  endtask

  // Deliver the ranges of all queued segments, back to back
  bit feed_stop = 1'b0;
  int feed_err_at = -1;

  task automatic drive_feed_beats(input int segs);
    int beats = 0;
    for (int s = 0; s < segs; s++) begin
      logic [AW-1:0] b;
      b = {seg_start_q[s][AW-1:4], 4'h0};
      while (b < seg_stop_q[s]) begin
        logic [127:0] d;
        logic [ 15:0] k;
        for (int i = 0; i < 16; i++) begin
          k[i] = (b + i >= seg_start_q[s]) && (b + i < seg_stop_q[s]);
          d[8*i+:8] = k[i] ? mem_byte(b + i) : 8'($urandom);
        end
        while ($urandom_range(
            0, 99
        ) < gap_percent) begin
          f_rd_valid <= 1'b0;
          @(posedge clk);
        end
        if (feed_stop) begin
          f_rd_valid <= 1'b0;
          return;
        end
        f_rd_valid <= 1'b1;
        f_rd_data  <= d;
        f_rd_keep  <= k;
        f_rd_last  <= (b + 16 >= seg_stop_q[s]) || (beats == feed_err_at);
        f_rd_err   <= (beats == feed_err_at);
        @(posedge clk);
        while (!f_rd_ready && !feed_stop) @(posedge clk);
        if (feed_stop || beats == feed_err_at) begin
          f_rd_valid <= 1'b0;
          f_rd_err   <= 1'b0;
          return;
        end
        beats++;
        b += 16;
      end
    end
    f_rd_valid <= 1'b0;
  endtask

  task automatic push_subs();
    foreach (sub_end_q[i]) begin
      while ($urandom_range(
          0, 3
      ) == 0) begin
        sub_valid <= 1'b0;
        @(posedge clk);
      end
      if (feed_stop) break;
      sub_valid <= 1'b1;
      sub_start <= sub_begin_q[i];
      sub_end   <= sub_end_q[i];
      sub_final <= sub_final_q[i];
      @(posedge clk);
      while (!sub_ready && !feed_stop) @(posedge clk);
      if (feed_stop) break;
    end
    sub_valid <= 1'b0;
  endtask

  task automatic collect_bytes(input int limit);
    int got = 0;
    int stall = 0;
    while (got < limit) begin
      by_ready <= ($urandom_range(0, 99) < feed_ready_percent);
      @(posedge clk);
      if (by_valid && by_ready) begin
        logic [9:0] e;
        e = out_q[got];
        check({by_seg_last, by_sub_last, by_data} == e, $sformatf(
              "feed byte %0d: %h last %0d seg %0d expected %h last %0d seg %0d",
              got,
              by_data,
              by_sub_last,
              by_seg_last,
              e[7:0],
              e[8],
              e[9]
              ));
        got++;
        stall = 0;
      end else begin
        stall++;
        if (stall > 5000) begin
          check(0, $sformatf("feed stalled at byte %0d of %0d", got, limit));
          break;
        end
      end
    end
    by_ready <= 1'b0;
  endtask

  task automatic clear_feed_queues();
    seg_start_q = {};
    seg_stop_q = {};
    sub_end_q = {};
    sub_final_q = {};
    sub_begin_q = {};
    out_q = {};
  endtask

  // Random segments back to back, then a flush in mid-segment
  task automatic run_feed(input int segs, input int gaps, input int ready);
    logic [AW-1:0] base;
    clear_feed_queues();
    mem.delete();
    base = AW'($urandom_range(1, 1 << 16)) << 8;
    for (int s = 0; s < segs; s++) begin
      base += AW'($urandom_range(8, 64));
      gen_segment(base);
      base = seg_stop_q[$];
    end
    gap_percent = gaps;
    feed_ready_percent = ready;
    feed_stop = 1'b0;
    feed_err_at = -1;
    fork
      drive_feed_beats(segs);
      push_subs();
      collect_bytes(out_q.size());
    join
    repeat (4) @(posedge clk);
    check(!by_valid, "feed idle after its segments");
  endtask

  task automatic run_feed_flush();
    int cut;
    clear_feed_queues();
    mem.delete();
    gen_segment(AW'(40'h12345));
    cut = $urandom_range(0, out_q.size() - 1);
    gap_percent = 10;
    feed_ready_percent = 80;
    feed_stop = 1'b0;
    feed_err_at = -1;
    fork
      drive_feed_beats(1);
      push_subs();
      begin
        collect_bytes(cut);
        feed_stop = 1'b1;
        @(negedge clk);
        flush <= 1'b1;
        @(negedge clk);
        flush <= 1'b0;
      end
    join
    sub_valid  <= 1'b0;
    f_rd_valid <= 1'b0;
    repeat (3) @(posedge clk);
    check(!by_valid, "flush empties the feed");

    // A fresh segment decodes cleanly after the flush
    run_feed(2, 20, 70);
  endtask

  task automatic run_feed_error();
    int waited = 0;
    clear_feed_queues();
    mem.delete();
    gen_segment(AW'(40'h20000));
    gap_percent = 0;
    feed_ready_percent = 100;
    feed_stop = 1'b0;
    feed_err_at = 1;
    fork
      drive_feed_beats(1);
      push_subs();
    join_none
    by_ready <= 1'b1;
    while (!by_err && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    check(by_err, "read error seen by the feed");
    feed_stop = 1'b1;
    @(negedge clk);
    flush <= 1'b1;
    @(negedge clk);
    flush <= 1'b0;
    by_ready <= 1'b0;
    wait fork;
    sub_valid <= 1'b0;
    repeat (3) @(posedge clk);
    check(!by_err && !by_valid, "flush clears the read error");
  endtask

  // ------------------------------------------------------------------
  // Sequence
  // ------------------------------------------------------------------

  initial begin
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    $display("tb_nal: header mode, %0d random access units", HEADER_JOBS);
    for (int j = 0; j < HEADER_JOBS; j++) begin
      gap_percent = (j % 3 == 0) ? 0 : $urandom_range(0, 60);
      job_abandon = 1'b0;
      run_header_job($urandom_range(1, 12), (j % 4 == 0) ? 8 : 120, (j % 2 == 1), 1'b0);
      if (j % 10 == 9)
        $display("tb_nal: %0d access units, %0d passed, %0d failed", j + 1, passed, failed);
    end

    $display("tb_nal: header mode, read errors");
    for (int j = 0; j < 10; j++) begin
      gap_percent = $urandom_range(0, 40);
      run_header_job($urandom_range(2, 10), 60, 1'b0, 1'b1);
    end

    $display("tb_nal: header mode, access units ending in a start code");
    end_empty = 1'b1;
    for (int j = 0; j < 24; j++) begin
      gap_percent = $urandom_range(0, 40);
      run_header_job($urandom_range(1, 6), 60, 1'b0, 1'b0);
    end
    end_empty = 1'b0;

    $display("tb_nal: header mode, abandoned access unit then a fresh one");
    for (int j = 0; j < 6; j++) begin
      start_abandoned_job(1, 8);
      repeat ($urandom_range(0, 20)) @(negedge clk);
      job_abandon = 1'b0;
      gap_percent = 20;
      run_header_job($urandom_range(1, 8), 100, 1'b1, 1'b0);
    end

    $display("tb_nal: header mode, reset of one or two cycles in mid access unit, then a fresh one");
    for (int j = 0; j < 6; j++) begin
      start_abandoned_job(7, 12);

      // Reset while the first unit waits to be taken
      wait_count = 0;
      @(negedge clk);
      while (!nu_valid && wait_count < TIMEOUT) begin
        @(negedge clk);
        wait_count++;
      end
      check(nu_valid, "a unit waits at the reset");
      @(posedge clk);
      rst_n <= 1'b0;
      repeat (1 + j % 2) @(posedge clk);
      rst_n <= 1'b1;
      job_abandon = 1'b0;
      gap_percent = 20;
      run_header_job($urandom_range(1, 8), 100, 1'b1, 1'b0);
    end

    $display("tb_nal: header mode, window and skip rates");
    run_rate_job();

    $display("tb_nal: engine mode, %0d random segments", FEED_SEGMENTS);
    for (int j = 0; j < FEED_SEGMENTS / 4; j++) begin
      run_feed(4, (j % 2 == 0) ? 0 : 30, (j % 3 == 0) ? 100 : 60);
    end
    $display(
        "tb_nal: engine mode, cuts at a substream's first two bytes %0d, on an emulation-prevention byte %0d, after one %0d",
        corner_first_two, corner_end_on_ep, corner_end_after_ep);
    check(corner_first_two > 0 && corner_end_on_ep > 0 && corner_end_after_ep > 0,
          "engine corner cases reached");

    $display("tb_nal: engine mode, flush in mid-segment");
    for (int j = 0; j < 8; j++) run_feed_flush();

    $display("tb_nal: engine mode, read error");
    run_feed_error();
    run_feed(2, 0, 100);

    // Full byte rate with no gaps
    begin
      int first_cycle;
      int bytes;
      int subs;
      clear_feed_queues();
      mem.delete();
      while (out_q.size() < 200) begin
        clear_feed_queues();
        gen_segment(AW'(40'h40000));
      end
      bytes = out_q.size();
      subs = sub_end_q.size();
      gap_percent = 0;
      feed_ready_percent = 100;
      feed_stop = 1'b0;
      feed_err_at = -1;
      fork
        drive_feed_beats(1);
        push_subs();
        begin
          while (!by_valid) @(posedge clk);
          first_cycle = cycle;
          collect_bytes(bytes);
          $display("tb_nal: engine mode, %0d bytes in %0d substreams took %0d cycles", bytes, subs,
                   cycle - first_cycle);
          check(cycle - first_cycle <= bytes + 2 * subs + 4,
                "feed delivers one RBSP byte per cycle");
        end
      join
    end

    repeat (10) @(posedge clk);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("tb_nal: failures");
    $finish;
  end

endmodule
