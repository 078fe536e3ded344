// Record writer unit testbench
`timescale 1ns / 1ps
module tb #(
    parameter NUM_ENGINES = 4
);

  `include "nel_defs.vh"

  localparam NSRC = 1 + NUM_ENGINES;
  localparam A = 40;
  localparam IDW = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic [NSRC-1:0] rs_valid;
  logic [NSRC-1:0] rs_ready;
  logic [NSRC*2-1:0] rs_kind;
  logic [NSRC*64-1:0] rs_data;
  logic [NSRC-1:0] rs_last;
  logic [NSRC*A-1:0] rs_base;
  logic [NSRC*32-1:0] rs_size;
  logic [NSRC*32-1:0] rs_offset;
  logic [NSRC-1:0] rs_stall;
  logic [NSRC-1:0] done_valid;
  logic [NSRC*32-1:0] done_bytes;
  logic [NSRC*8-1:0] done_error;
  logic m_axi_awvalid;
  logic m_axi_awready;
  logic [IDW-1:0] m_axi_awid;
  logic [A-1:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic m_axi_wvalid;
  logic m_axi_wready;
  logic [127:0] m_axi_wdata;
  logic [15:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_bvalid;
  logic m_axi_bready;
  logic [IDW-1:0] m_axi_bid;
  logic [1:0] m_axi_bresp;

  nel_out #(
      .NUM_ENGINES   (NUM_ENGINES),
      .AXI_ADDR_WIDTH(A),
      .AXI_ID_WIDTH  (IDW)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .rs_valid     (rs_valid),
      .rs_ready     (rs_ready),
      .rs_kind      (rs_kind),
      .rs_data      (rs_data),
      .rs_last      (rs_last),
      .rs_base      (rs_base),
      .rs_size      (rs_size),
      .rs_offset    (rs_offset),
      .rs_stall     (rs_stall),
      .done_valid   (done_valid),
      .done_bytes   (done_bytes),
      .done_error   (done_error),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp)
  );

  // Test settings from plusargs
  int jobs_per_source;
  int b_latency;
  int error_mod;
  int small_pct;
  int midreset_cycle;
  int midreset_cycles;
  bit midreset_held;
  bit refuse_beats;
  longint cycle;
  int passed;
  int failed;

  function automatic void fail(string msg);
    failed++;
    if (failed <= 20) $error("%0t: %s", $time, msg);
  endfunction

  function automatic bit err_block(longint a);
    longint b;
    if (error_mod == 0) return 0;
    b = ((a >> 8) * 64'd40503) >> 3;
    return (b % error_mod) == 0;
  endfunction

  // Expected image, written image and write counts
  logic [7:0] expect_mem[longint];
  logic [7:0] mem[longint];
  int write_count[longint];

  // Source item streams built ahead, with their expected reports
  typedef struct packed {
    logic [1:0]   kind;
    logic [63:0]  data;
    logic         last;
    logic [A-1:0] base;
    logic [31:0]  size;
    logic [31:0]  offset;
  } item_t;
  typedef struct packed {
    longint bytes;
    logic [7:0] error;
    logic [7:0] alt_error;
  } report_t;
  item_t items[NSRC][$];
  report_t reports[NSRC][$];
  int jobs_done[NSRC];
  int overflow_jobs;
  int axi_error_jobs;
  bit long_case;

  function automatic logic [63:0] word_value(int s, int job, int rec, int w);
    logic [63:0] v;
    v = {8'(s), 12'(job), 20'(rec), 8'(w), 16'hA5C3};
    return v ^ (v << 29) ^ (v >> 17);
  endfunction

  // The first word of a record carries the number of words that follow it
  function automatic logic [63:0] record_word(int s, int job, int rec, int w, int len);
    logic [63:0] v;
    v = word_value(s, job, rec, w);
    if (w == 0) v[19:8] = 12'(len - 1);
    return v;
  endfunction

  function automatic item_t make_item(logic [1:0] kind, logic [63:0] data, logic last);
    item_t it;
    it = '0;
    it.kind = kind;
    it.data = data;
    it.last = last;
    return it;
  endfunction

  // Build one job: records, drops, overflow and the expected bytes
  task automatic build_job(int s, int job);
    item_t it;
    report_t rep;
    longint base;
    longint size;
    longint offset;
    longint cursor;
    longint stop;
    longint bytes;
    bit overflow;
    bit axi_err;
    int records;
    base   = (longint'(s) << 28) | (longint'(job) << 20) | (longint'($urandom_range(0, 15)) << 6);
    offset = (s == 0) ? 0 : 8 * $urandom_range(0, 40);
    if ($urandom_range(0, 99) < small_pct) size = 8 * $urandom_range(0, 120);
    else size = offset + 8 * $urandom_range(500, 2000);
    it = '0;
    it.kind = `NEL_RK_OPEN;
    it.base = A'(base);
    it.size = 32'(size);
    it.offset = 32'(offset);
    items[s].push_back(it);
    cursor = base + offset;
    stop = base + size;
    bytes = 0;
    overflow = 0;
    axi_err = 0;
    records = $urandom_range(10, 150);
    if (s == 0 && job == 0) begin
      long_case = 1;
      // A short record, then a header record longer than the packing buffer that does not fit
      size = offset + 8 * 90;
      stop = base + size;
      it.size = 32'(size);
      items[s][items[s].size()-1] = it;
      records = 2;
    end
    for (int r = 0; r < records; r++) begin
      int len;
      int mode;
      int sent;
      len  = $urandom_range(1, 8);
      mode = $urandom_range(0, 99);
      if (s == 0 && mode < 5) begin
        len  = $urandom_range(9, 120);
        mode = 99;
      end
      if (s == 0 && job == 0) begin
        len  = (r == 0) ? 5 : 100;
        mode = 99;
      end
      if (mode < 10 || (r == records - 1 && mode < 20)) begin
        // Unfinished record, dropped or cut off by the close
        sent = $urandom_range(0, len - 1);
        for (int w = 0; w < sent; w++)
        items[s].push_back(make_item(`NEL_RK_WORD, record_word(s, job, r, w, len), 1'b0));
        if (!overflow && sent > 0 && cursor + 8 * len > stop) overflow = 1;
        if (r != records - 1 || mode < 10) items[s].push_back(make_item(`NEL_RK_DROP, 64'd0, 1'b0));
      end else begin
        for (int w = 0; w < len; w++)
        items[s].push_back(make_item(`NEL_RK_WORD, record_word(s, job, r, w, len), w == len - 1));
        if (!overflow && cursor + 8 * len <= stop) begin
          for (int w = 0; w < len; w++) begin
            logic [63:0] v;
            v = record_word(s, job, r, w, len);
            for (int b = 0; b < 8; b++) begin
              expect_mem[cursor+8*w+b] = v[8*b+:8];
              if (err_block(cursor + 8 * w + b)) axi_err = 1;
            end
          end
          cursor += 8 * len;
          bytes += 8 * len;
        end else begin
          overflow = 1;
        end
      end
    end
    items[s].push_back(make_item(`NEL_RK_CLOSE, 64'd0, 1'b0));
    rep.bytes = bytes;
    rep.error = overflow ? `NEL_ERR_REC_OVERFLOW : axi_err ? `NEL_ERR_AXI_WRITE : `NEL_ERR_NONE;
    rep.alt_error = (overflow && axi_err) ? `NEL_ERR_AXI_WRITE : rep.error;
    reports[s].push_back(rep);
  endtask

  // Drive the sources and check their reports
  always @(posedge clk) begin
    if (!rst_n) begin
      rs_valid <= '0;
    end else begin
      for (int s = 0; s < NSRC; s++) begin
        if (rs_valid[s] && rs_ready[s]) void'(items[s].pop_front());
        if (rs_stall[s] != (rs_valid[s] && !rs_ready[s])) fail("rs_stall mismatch");
        if ((!rs_valid[s] || rs_ready[s])) begin
          item_t it;
          if (items[s].size() > 0 && $urandom_range(0, 99) < 75) begin
            it = items[s][0];
            rs_valid[s] <= 1'b1;
            rs_kind[s*2+:2] <= it.kind;
            rs_data[s*64+:64] <= it.data;
            rs_last[s] <= it.last;
            rs_base[s*A+:A] <= it.base;
            rs_size[s*32+:32] <= it.size;
            rs_offset[s*32+:32] <= it.offset;
          end else begin
            rs_valid[s] <= 1'b0;
          end
        end
        if (done_valid[s]) begin
          if (reports[s].size() == 0) begin
            fail($sformatf("source %0d: report with no job closed", s));
          end else begin
            report_t rep;
            rep = reports[s].pop_front();
            if (longint'(done_bytes[s*32+:32]) != rep.bytes ||
                (done_error[s*8+:8] != rep.error && done_error[s*8+:8] != rep.alt_error)) begin
              fail($sformatf(
                   "source %0d job %0d: done %0d bytes error %h, expected %0d %h",
                   s,
                   jobs_done[s],
                   done_bytes[s*32+:32],
                   done_error[s*8+:8],
                   rep.bytes,
                   rep.error
                   ));
            end else begin
              passed++;
              if (s == 0 && jobs_done[s] == 0 && long_case)
                $display("tb_out: long header record past the buffer end left out, %0d bytes",
                         done_bytes[31:0]);
            end
            if (done_error[s*8+:8] == `NEL_ERR_REC_OVERFLOW) overflow_jobs++;
            if (done_error[s*8+:8] == `NEL_ERR_AXI_WRITE) axi_error_jobs++;
            jobs_done[s]++;
          end
        end
      end
    end
  end

  // AXI write slave
  typedef struct packed {
    longint addr;
    int id;
    int len;
  } aw_t;
  typedef struct packed {
    longint due;
    int id;
    logic [1:0] resp;
  } b_t;
  aw_t aw_q[$];
  b_t b_q[$];
  int w_beat;
  bit w_err;
  int b_cur;

  always @(posedge clk) begin
    if (!rst_n) begin
      m_axi_awready <= 1'b0;
      m_axi_wready  <= 1'b0;
      m_axi_bvalid  <= 1'b0;
      aw_q.delete();
      b_q.delete();
      w_beat = 0;
      w_err  = 0;
      b_cur  = -1;
    end else begin
      // Data beats follow the accepted addresses in order
      if (m_axi_wvalid && m_axi_wready) begin
        if (aw_q.size() == 0) begin
          fail("write data with no address");
        end else begin
          longint beat_addr;
          beat_addr = aw_q[0].addr + 16 * w_beat;
          for (int i = 0; i < 16; i++) begin
            if (m_axi_wstrb[i]) begin
              longint a;
              a = beat_addr + i;
              mem[a] = m_axi_wdata[8*i+:8];
              if (write_count.exists(a)) write_count[a]++;
              else write_count[a] = 1;
              if (err_block(a)) w_err = 1;
            end
          end
          if (m_axi_wlast != (w_beat == aw_q[0].len - 1)) fail("WLAST on the wrong beat");
          w_beat++;
          if (m_axi_wlast) begin
            b_t b;
            b.due  = cycle + b_latency;
            b.id   = aw_q[0].id;
            b.resp = w_err ? 2'b10 : 2'b00;
            b_q.push_back(b);
            void'(aw_q.pop_front());
            w_beat = 0;
            w_err  = 0;
          end
        end
      end
      if (m_axi_awvalid && m_axi_awready) begin
        aw_t aw;
        aw.addr = longint'(m_axi_awaddr);
        aw.id   = int'(m_axi_awid);
        aw.len  = int'(m_axi_awlen) + 1;
        if (int'(m_axi_awaddr[31:28]) != aw.id) fail("burst outside its source's buffers");
        aw_q.push_back(aw);
      end
      m_axi_awready <= !refuse_beats && ($urandom_range(0, 3) != 0);
      m_axi_wready  <= !refuse_beats && ($urandom_range(0, 3) != 0);

      // Responses in order per ID, interleaved across IDs
      if (m_axi_bvalid && m_axi_bready) begin
        b_q.delete(b_cur);
        b_cur = -1;
        m_axi_bvalid <= 1'b0;
      end
      if (b_cur < 0) begin
        int cands[ $];
        bit seen [16];
        cands.delete();
        for (int i = 0; i < 16; i++) seen[i] = 0;
        for (int i = 0; i < b_q.size(); i++) begin
          if (!seen[b_q[i].id]) begin
            seen[b_q[i].id] = 1;
            if (b_q[i].due <= cycle) cands.push_back(i);
          end
        end
        if (cands.size() > 0) begin
          b_cur = cands[$urandom_range(0, cands.size()-1)];
          m_axi_bvalid <= 1'b1;
          m_axi_bid <= IDW'(b_q[b_cur].id);
          m_axi_bresp <= b_q[b_cur].resp;
        end
      end
    end
  end

  // Run, then compare the memory image
  int idle;
  initial begin
    if (!$value$plusargs("jobs=%d", jobs_per_source)) jobs_per_source = 12;
    if (!$value$plusargs("blat=%d", b_latency)) b_latency = 200;
    if (!$value$plusargs("errmod=%d", error_mod)) error_mod = 211;
    if (!$value$plusargs("small=%d", small_pct)) small_pct = 25;
    if (!$value$plusargs("midreset=%d", midreset_cycle)) midreset_cycle = 0;
    if (!$value$plusargs("midreset_cycles=%d", midreset_cycles)) midreset_cycles = 3;
    midreset_held = $test$plusargs("midreset_held");
    $display("tb_out: %0d sources, %0d jobs each, B latency %0d, error 1/%0d blocks", NSRC,
             jobs_per_source, b_latency, error_mod);
    passed = 0;
    failed = 0;
    cycle = 0;
    overflow_jobs = 0;
    axi_error_jobs = 0;
    for (int s = 0; s < NSRC; s++) begin
      jobs_done[s] = 0;
      for (int j = 0; j < jobs_per_source; j++) build_job(s, j);
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    forever begin
      @(posedge clk);
      cycle++;
      if (midreset_cycle > 0 && cycle == midreset_cycle) begin
        // Land the reset on a data beat that waits, and refuse it again at the first reset edge
        if (midreset_held) begin
          int waited;
          waited = 0;
          do begin
            @(negedge clk);
            waited++;
          end while (!(m_axi_wvalid && !m_axi_wready) && waited < 10000);
          if (waited == 10000) fail("no waiting data beat for the reset to land on");
          refuse_beats = 1'b1;
          @(posedge clk);
          cycle++;
        end

        // Restart every source on fresh buffers
        $display("tb_out: %0d-cycle reset at cycle %0d with traffic in flight", midreset_cycles,
                 cycle);
        rst_n <= 1'b0;
        @(posedge clk);
        for (int s = 0; s < NSRC; s++) begin
          items[s].delete();
          reports[s].delete();
          jobs_done[s] = 0;
        end
        long_case = 0;
        expect_mem.delete();
        mem.delete();
        write_count.delete();
        for (int s = 0; s < NSRC; s++) begin
          for (int j = 0; j < jobs_per_source; j++) build_job(s, j + 64);
        end
        refuse_beats = 1'b0;
        repeat (midreset_cycles - 1) @(posedge clk);
        rst_n <= 1'b1;
      end
      if (cycle % 20000 == 0) begin
        int total;
        total = 0;
        for (int s = 0; s < NSRC; s++) total += jobs_done[s];
        $display("tb_out: cycle %0d, %0d jobs reported", cycle, total);
      end
      idle = 0;
      for (int s = 0; s < NSRC; s++) if (jobs_done[s] == jobs_per_source) idle++;
      if (idle == NSRC) break;
      if (cycle > 3000000) begin
        fail("time-out with jobs still open");
        break;
      end
    end
    repeat (20) @(posedge clk);

    // Every expected byte once, nothing else
    foreach (write_count[a]) begin
      if (!expect_mem.exists(a)) begin
        fail($sformatf("byte 0x%0h written outside the committed records", a));
      end else if (write_count[a] != 1) begin
        fail($sformatf("byte 0x%0h written %0d times", a, write_count[a]));
      end else if (mem[a] != expect_mem[a]) begin
        fail($sformatf("byte 0x%0h is %h, expected %h", a, mem[a], expect_mem[a]));
      end
    end
    foreach (expect_mem[a]) begin
      if (!write_count.exists(a)) fail($sformatf("byte 0x%0h never written", a));
    end
    if (failed == 0) passed++;
    $display("tb_out: %0d bytes expected, %0d written, %0d jobs overflowed, %0d write errors",
             expect_mem.num(), write_count.num(), overflow_jobs, axi_error_jobs);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("tb_out failed");
    $finish;
  end

endmodule
