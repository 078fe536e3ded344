// Fetch unit testbench
`timescale 1ns / 1ps
module tb #(
    parameter NUM_ENGINES = 4
);

  localparam NS = 1 + 2 * NUM_ENGINES;
  localparam A = 40;
  localparam IDW = 4;
  localparam FIRST_DESC = 1 + NUM_ENGINES;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic [NS-1:0] rq_valid;
  logic [NS-1:0] rq_ready;
  logic [NS*A-1:0] rq_addr;
  logic [NS*32-1:0] rq_len;
  logic [NS-1:0] rd_valid;
  logic [NS-1:0] rd_ready;
  logic [NS*128-1:0] rd_data;
  logic [NS*16-1:0] rd_keep;
  logic [NS-1:0] rd_last;
  logic [NS-1:0] rd_err;
  logic [NS-1:0] fl_req;
  logic [NS-1:0] fl_busy;
  logic m_axi_arvalid;
  logic m_axi_arready;
  logic [IDW-1:0] m_axi_arid;
  logic [A-1:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic m_axi_rvalid;
  logic m_axi_rready;
  logic [IDW-1:0] m_axi_rid;
  logic [127:0] m_axi_rdata;
  logic [1:0] m_axi_rresp;
  logic m_axi_rlast;

  nel_fetch #(
      .NUM_ENGINES   (NUM_ENGINES),
      .AXI_ADDR_WIDTH(A),
      .AXI_ID_WIDTH  (IDW)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .rq_valid     (rq_valid),
      .rq_ready     (rq_ready),
      .rq_addr      (rq_addr),
      .rq_len       (rq_len),
      .rd_valid     (rd_valid),
      .rd_ready     (rd_ready),
      .rd_data      (rd_data),
      .rd_keep      (rd_keep),
      .rd_last      (rd_last),
      .rd_err       (rd_err),
      .fl_req       (fl_req),
      .fl_busy      (fl_busy),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast)
  );

  // Test settings from plusargs
  int latency;
  int ranges_per_stream;
  int error_mod;
  int flush_rate;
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

  // Memory contents and error regions
  function automatic logic [7:0] mem_byte(longint a);
    longint h;
    h = (a * 64'd2654435761) ^ (a >> 7) ^ (a >> 15);
    return h[15:8] ^ h[7:0];
  endfunction

  function automatic bit err_block(longint a);
    longint b;
    if (error_mod == 0) return 0;
    b = ((a >> 8) * 64'd40503) >> 3;
    return (b % error_mod) == 0;
  endfunction

  // AXI read slave
  typedef struct packed {
    longint addr;
    longint due;
    int id;
    int len;
    int beat;
  } burst_t;
  burst_t bursts[$];
  int cur;

  function automatic logic [127:0] beat_data(longint addr);
    logic [127:0] d;
    for (int i = 0; i < 16; i++) d[8*i+:8] = mem_byte(addr + i);
    return d;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      bursts.delete();
      m_axi_arready <= 1'b0;
      m_axi_rvalid  <= 1'b0;
      cur = -1;
    end else begin
      // Accept bursts
      if (m_axi_arvalid && m_axi_arready) begin
        burst_t b;
        b.addr = longint'(m_axi_araddr);
        b.id   = int'(m_axi_arid);
        b.len  = int'(m_axi_arlen) + 1;
        b.beat = 0;
        b.due  = cycle + ((latency > 0) ? latency : 1 + int'($urandom_range(0, 400)));
        bursts.push_back(b);
      end
      m_axi_arready <= ($urandom_range(0, 99) < 70);

      // Retire the beat taken this cycle
      if (m_axi_rvalid && m_axi_rready) begin
        bursts[cur].beat++;
        if (bursts[cur].beat == bursts[cur].len) bursts.delete(cur);
        cur = -1;
        m_axi_rvalid <= 1'b0;
      end

      // Offer a beat of a random due burst, oldest first per ID
      if (cur < 0 && $urandom_range(0, 99) < 80) begin
        int cands[ $];
        bit seen [16];
        cands.delete();
        for (int i = 0; i < 16; i++) seen[i] = 0;
        for (int i = 0; i < bursts.size(); i++) begin
          if (!seen[bursts[i].id]) begin
            seen[bursts[i].id] = 1;
            if (bursts[i].due <= cycle) cands.push_back(i);
          end
        end
        if (cands.size() > 0) begin
          longint addr;
          cur  = cands[$urandom_range(0, cands.size()-1)];
          addr = bursts[cur].addr + 16 * bursts[cur].beat;
          m_axi_rvalid <= 1'b1;
          m_axi_rid <= IDW'(bursts[cur].id);
          m_axi_rdata <= beat_data(addr);
          m_axi_rresp <= err_block(addr) ? 2'b10 : 2'b00;
          m_axi_rlast <= (bursts[cur].beat == bursts[cur].len - 1);
        end
      end
    end
  end

  // Requesters and expected ranges
  typedef struct packed {
    longint addr;
    longint len;
    longint next;
  } range_t;
  range_t expect_q[NS][$];
  int issued[NS];
  int completed[NS];
  int dropped[NS];
  int errors_seen[NS];

  function automatic longint pick_len(int s);
    int r;
    r = $urandom_range(0, 99);
    if (s >= FIRST_DESC) return (r < 30) ? $urandom_range(1, 16) : $urandom_range(17, 600);
    if (r < 15) return $urandom_range(1, 16);
    if (r < 55) return $urandom_range(17, 400);
    return $urandom_range(401, 3000);
  endfunction

  task automatic check_beat(int s);
    range_t r;
    longint beat_addr;
    longint stop;
    logic [15:0] keep;
    bit last;
    if (expect_q[s].size() == 0) begin
      fail($sformatf("stream %0d: beat with no range open", s));
      return;
    end
    r = expect_q[s][0];
    beat_addr = r.next & ~64'hF;
    stop = (r.addr + r.len < beat_addr + 16) ? r.addr + r.len : beat_addr + 16;
    keep = '0;
    for (longint a = r.next; a < stop; a++) keep[a-beat_addr] = 1'b1;
    last = (stop == r.addr + r.len);

    // Error beat drops the stream's ranges
    if (err_block(beat_addr)) begin
      if (!rd_err[s] || !rd_last[s]) begin
        fail($sformatf("stream %0d: missing error at 0x%0h", s, beat_addr));
      end else begin
        passed++;
      end
      dropped[s] += expect_q[s].size();
      errors_seen[s]++;
      expect_q[s].delete();
      return;
    end
    if (rd_err[s]) begin
      fail($sformatf("stream %0d: unexpected error at 0x%0h", s, beat_addr));
      expect_q[s].delete();
      return;
    end
    if (rd_keep[s*16+:16] !== keep || rd_last[s] !== last) begin
      fail($sformatf(
           "stream %0d: beat 0x%0h keep %h last %b, expected %h %b",
           s,
           beat_addr,
           rd_keep[s*16+:16],
           rd_last[s],
           keep,
           last
           ));
    end
    for (int i = 0; i < 16; i++) begin
      if (keep[i] && rd_data[s*128+8*i+:8] !== mem_byte(beat_addr + i)) begin
        fail($sformatf(
             "stream %0d: byte 0x%0h is %h, expected %h",
             s,
             beat_addr + i,
             rd_data[s*128+8*i+:8],
             mem_byte(
                 beat_addr + i
             )
             ));
        break;
      end
    end
    expect_q[s][0].next = stop;
    if (last) begin
      void'(expect_q[s].pop_front());
      completed[s]++;
      passed++;
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      rq_valid <= '0;
      rd_ready <= '0;
      fl_req   <= '0;
      for (int s = 0; s < NS; s++) expect_q[s].delete();
    end else begin
      for (int s = 0; s < NS; s++) begin
        // Take accepted ranges into the model
        if (rq_valid[s] && rq_ready[s]) begin
          range_t r;
          r.addr = longint'(rq_addr[s*A+:A]);
          r.len  = longint'(rq_len[s*32+:32]);
          r.next = r.addr;
          if (r.len != 0) expect_q[s].push_back(r);
          issued[s]++;
          rq_valid[s] <= 1'b0;
        end

        // Check delivered beats
        if (rd_valid[s] && rd_ready[s]) check_beat(s);

        // A flush drops every open range
        if (fl_req[s]) begin
          dropped[s] += expect_q[s].size();
          expect_q[s].delete();
        end

        // Offer the next range
        if ((!rq_valid[s] || rq_ready[s]) && issued[s] < ranges_per_stream && $urandom_range(
                0, 99
            ) < 30) begin
          rq_valid[s] <= 1'b1;
          rq_addr[s*A+:A] <= A'($urandom_range(0, 32'hFFFFF)) + (A'(s) << 24);
          rq_len[s*32+:32] <= ($urandom_range(0, 199) == 0) ? 32'd0 : 32'(pick_len(s));
        end

        rd_ready[s] <= !refuse_beats && ($urandom_range(0, 99) < 80);
        fl_req[s]   <= !refuse_beats && (flush_rate > 0) && ($urandom_range(0, flush_rate - 1) == 0);
      end
    end
  end

  // Run, then wait for every stream to drain
  int done_streams;
  initial begin
    if (!$value$plusargs("lat=%d", latency)) latency = 200;
    if (!$value$plusargs("ranges=%d", ranges_per_stream)) ranges_per_stream = 100;
    if (!$value$plusargs("errmod=%d", error_mod)) error_mod = 97;
    if (!$value$plusargs("flush=%d", flush_rate)) flush_rate = 4000;
    if (!$value$plusargs("midreset=%d", midreset_cycle)) midreset_cycle = 0;
    if (!$value$plusargs("midreset_cycles=%d", midreset_cycles)) midreset_cycles = 3;
    midreset_held = $test$plusargs("midreset_held");
    $display("tb_fetch: latency %0d (0 random), %0d ranges per stream, error 1/%0d blocks",
             latency, ranges_per_stream, error_mod);
    passed = 0;
    failed = 0;
    cycle  = 0;
    for (int s = 0; s < NS; s++) begin
      issued[s] = 0;
      completed[s] = 0;
      dropped[s] = 0;
      errors_seen[s] = 0;
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    forever begin
      @(posedge clk);
      cycle++;
      if (midreset_cycle > 0 && cycle == midreset_cycle) begin
        // Land the reset on a beat that waits, and refuse it again at the first reset edge
        if (midreset_held) begin
          int waited;
          waited = 0;
          do begin
            @(negedge clk);
            waited++;
          end while ((rd_valid & ~rd_ready & ~fl_req) == '0 && waited < 10000);
          if (waited == 10000) fail("no waiting beat for the reset to land on");
          refuse_beats = 1'b1;
          @(posedge clk);
          cycle++;
        end
        $display("tb_fetch: %0d-cycle reset at cycle %0d with traffic in flight", midreset_cycles,
                 cycle);
        rst_n <= 1'b0;
        repeat (midreset_cycles) @(posedge clk);
        refuse_beats = 1'b0;
        rst_n <= 1'b1;
      end
      if (cycle % 20000 == 0) begin
        int total;
        total = 0;
        for (int s = 0; s < NS; s++) total += completed[s];
        $display("tb_fetch: cycle %0d, %0d ranges completed", cycle, total);
      end
      done_streams = 0;
      for (int s = 0; s < NS; s++) begin
        if (issued[s] >= ranges_per_stream && expect_q[s].size() == 0 && !fl_busy[s]
            && !rq_valid[s])
          done_streams++;
      end
      if (done_streams == NS) break;
      if (cycle > 2000000) begin
        fail("time-out with ranges still open");
        break;
      end
    end

    // Expect the data path to be idle and summarize
    repeat (50) @(posedge clk);
    for (int s = 0; s < NS; s++) begin
      if (rd_valid[s]) fail($sformatf("stream %0d: beat left over", s));
      $display("tb_fetch: stream %0d: %0d issued, %0d completed, %0d dropped, %0d errors", s,
               issued[s], completed[s], dropped[s], errors_seen[s]);
    end
    if (bursts.size() != 0) fail("bursts left in the memory model");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("tb_fetch failed");
    $finish;
  end

endmodule
