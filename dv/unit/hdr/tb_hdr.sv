// Header path unit testbench
`timescale 1ns / 1ps
`include "nel_defs.vh"

module tb;

  localparam AW = 40;
  parameter MAX_PIC_WIDTH = 8192;
  parameter MAX_PIC_HEIGHT = 4320;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1 clk = ~clk;

  // Job script
  int unsigned job_addr[$];
  int unsigned job_len[$];
  int unsigned job_nal_first[$];
  int unsigned job_nal_count[$];
  int unsigned nal_type[$];
  int unsigned nal_layer[$];
  int unsigned nal_tid[$];
  longint unsigned nal_addr[$];
  longint unsigned nal_end[$];
  int unsigned nal_first_byte[$];
  int unsigned nal_bytes[$];
  longint unsigned byte_addr[$];
  byte unsigned byte_value[$];

  // Expected results
  int unsigned exp_err[$];
  int unsigned exp_segs[$];
  int unsigned exp_len[$];
  int unsigned exp_first[$];
  int unsigned exp_count[$];
  longint unsigned exp_word[$];

  int reset_job = -1;
  int reset_cycles = 4;
  bit from_reset = 0;
  bit empty_job = 0;
  int passed = 0;
  int failed = 0;
  int seed = 1;
  int backpressure = 1;
  int stall = 0;
  string jobs_file;
  string exp_file;

  task automatic load_files();
    int fd;
    int code;
    string tag;
    longint unsigned a;
    longint unsigned b;
    int unsigned t;
    int unsigned l;
    int unsigned d;
    int unsigned n;
    fd = $fopen(jobs_file, "r");
    if (fd == 0) begin
      $error("cannot open %s", jobs_file);
      $finish;
    end
    forever begin
      code = $fscanf(fd, "%s", tag);
      if (code != 1 || tag == "X") break;
      if (tag == "R") begin
        code = $fscanf(fd, "%d %d", reset_job, reset_cycles);
      end else if (tag == "J") begin
        code = $fscanf(fd, "%h %h %d", a, b, n);
        job_addr.push_back(a);
        job_len.push_back(b);
        job_nal_first.push_back(nal_type.size());
        job_nal_count.push_back(n);
      end else if (tag == "N") begin
        code = $fscanf(fd, "%d %d %d %h %h %d", t, l, d, a, b, n);
        nal_type.push_back(t);
        nal_layer.push_back(l);
        nal_tid.push_back(d);
        nal_addr.push_back(a);
        nal_end.push_back(b);
        nal_first_byte.push_back(byte_addr.size());
        nal_bytes.push_back(n);
        for (int i = 0; i < n; i++) begin
          code = $fscanf(fd, "%h %h", a, b);
          byte_addr.push_back(a);
          byte_value.push_back(b[7:0]);
        end
      end
    end
    $fclose(fd);
    fd = $fopen(exp_file, "r");
    if (fd == 0) begin
      $error("cannot open %s", exp_file);
      $finish;
    end
    forever begin
      code = $fscanf(fd, "%s", tag);
      if (code != 1 || tag == "X") break;
      if (tag == "J") begin
        code = $fscanf(fd, "%h %d %d", t, n, l);
        exp_err.push_back(t);
        exp_segs.push_back(n);
        exp_len.push_back(l);
        exp_first.push_back(exp_word.size());
        exp_count.push_back(l / 8);
      end else if (tag == "#") begin
        void'($fgets(tag, fd));
      end else begin
        code = $sscanf(tag, "%h", a);
        exp_word.push_back(a);
      end
    end
    $fclose(fd);
  endtask

  // DUT connections
  reg           job_valid;
  wire          job_ready;
  reg  [AW-1:0] job_bs_addr;
  reg  [  31:0] job_bs_len;
  reg  [AW-1:0] job_rec_addr;
  reg  [  31:0] job_rec_size;
  reg  [   4:0] job_slot;
  wire          hdr_done_valid;
  wire [   4:0] hdr_done_slot;
  wire [   7:0] hdr_done_error;
  wire [  31:0] hdr_done_bytes;
  wire [  31:0] hdr_done_hdr_len;
  wire [   9:0] hdr_done_seg_count;
  wire          hdr_busy;
  wire          rq_valid;
  reg           rq_ready;
  wire [AW-1:0] rq_addr;
  wire [  31:0] rq_len;
  wire          fl_req;
  wire          nal_start;
  wire [AW-1:0] nal_start_addr;
  reg           nu_valid;
  wire          nu_ready;
  reg  [   5:0] nu_type;
  reg  [   5:0] nu_layer_id;
  reg  [   2:0] nu_tid;
  reg  [AW-1:0] nu_addr;
  reg  [AW-1:0] nu_end;
  reg           nu_end_valid;
  reg           win_valid;
  reg  [  31:0] win_data;
  reg  [   2:0] win_count;
  reg  [AW-1:0] win_addr;
  reg           win_end;
  wire [   2:0] win_take;
  wire          skip;
  reg           au_done;
  reg           au_err;
  wire          rs_valid;
  reg           rs_ready;
  wire [   1:0] rs_kind;
  wire [  63:0] rs_data;
  wire          rs_last;
  wire [AW-1:0] rs_base;
  wire [  31:0] rs_size;
  wire [  31:0] rs_offset;

  nel_hdr #(
      .AXI_ADDR_WIDTH(AW),
      .MAX_PIC_WIDTH (MAX_PIC_WIDTH),
      .MAX_PIC_HEIGHT(MAX_PIC_HEIGHT),
      .NUM_SPS       (16),
      .NUM_PPS       (64)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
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
      .hdr_busy          (hdr_busy),
      .rq_valid          (rq_valid),
      .rq_ready          (rq_ready),
      .rq_addr           (rq_addr),
      .rq_len            (rq_len),
      .fl_req            (fl_req),
      .fl_busy           (1'b0),
      .nal_start         (nal_start),
      .nal_start_addr    (nal_start_addr),
      .nu_valid          (nu_valid),
      .nu_ready          (nu_ready),
      .nu_type           (nu_type),
      .nu_layer_id       (nu_layer_id),
      .nu_tid            (nu_tid),
      .nu_addr           (nu_addr),
      .nu_end            (nu_end),
      .nu_end_valid      (nu_end_valid),
      .win_valid         (win_valid),
      .win_data          (win_data),
      .win_count         (win_count),
      .win_addr          (win_addr),
      .win_end           (win_end),
      .win_take          (win_take),
      .skip              (skip),
      .au_done           (au_done),
      .au_err            (au_err),
      .rs_valid          (rs_valid),
      .rs_ready          (rs_ready),
      .rs_kind           (rs_kind),
      .rs_data           (rs_data),
      .rs_last           (rs_last),
      .rs_base           (rs_base),
      .rs_size           (rs_size),
      .rs_offset         (rs_offset)
  );

  // Header-mode nel_nal model
  int          cur_job;
  int          nal_idx;
  int          nal_stop;
  int          pos;
  int          unit_bytes;
  int          unit_first;
  int          end_delay;
  int          chunk;
  bit          unit_active;
  bit          unit_offered;
  bit          started;
  bit          end_pending;

  reg          m_nu_valid;
  reg [   5:0] m_nu_type;
  reg [   5:0] m_nu_layer_id;
  reg [   2:0] m_nu_tid;
  reg [AW-1:0] m_nu_addr;
  reg [AW-1:0] m_nu_end;
  reg          m_nu_end_valid;
  reg          m_win_valid;
  reg [  31:0] m_win_data;
  reg [   2:0] m_win_count;
  reg [AW-1:0] m_win_addr;
  reg          m_win_end;

  function automatic void show_window();
    int n;
    n = unit_bytes - pos;
    if (n > chunk) n = chunk;
    m_win_valid = unit_active && (n > 0);
    m_win_count = n[2:0];
    m_win_addr  = (n > 0) ? byte_addr[unit_first+pos] : '0;
    m_win_data  = '0;
    for (int i = 0; i < 4; i++) begin
      if (i < n) m_win_data[31-8*i-:8] = byte_value[unit_first+pos+i];
    end
    m_win_end = unit_active && (pos + n == unit_bytes);

    // Withhold bytes that are left, as a slow fetch does
    if (m_win_valid && stall != 0 && $urandom_range(0, 99) < stall) begin
      m_win_valid = 1'b0;
      m_win_end   = 1'b0;
    end
  endfunction

  function automatic void offer_next();
    m_nu_valid = 1'b0;
    if (nal_idx < nal_stop) begin
      m_nu_valid    = 1'b1;
      m_nu_type     = nal_type[nal_idx][5:0];
      m_nu_layer_id = nal_layer[nal_idx][5:0];
      m_nu_tid      = nal_tid[nal_idx][2:0];
      m_nu_addr     = nal_addr[nal_idx];
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      started        = 1'b0;
      unit_active    = 1'b0;
      end_pending    = 1'b0;
      m_nu_valid     = 1'b0;
      m_nu_end_valid = 1'b0;
      m_win_valid    = 1'b0;
      au_done <= 1'b0;
      au_err  <= 1'b0;
    end else begin
      au_done <= 1'b0;
      if (nal_start && empty_job) begin
        // The read stream returns no beat for an empty range, so the access unit never ends
        $error("empty job: bitstream read started");
        failed++;
      end else if (nal_start) begin
        started     = 1'b1;
        nal_idx     = job_nal_first[cur_job];
        nal_stop    = nal_idx + job_nal_count[cur_job];
        end_pending = 1'b0;
        offer_next();
      end else if (started) begin
        // Accept a unit
        if (nu_valid && nu_ready) begin
          unit_first     = nal_first_byte[nal_idx];
          unit_bytes     = nal_bytes[nal_idx];
          pos            = 0;
          chunk          = 1 + $urandom_range(0, 3);
          unit_active    = 1'b1;
          end_pending    = (nal_end[nal_idx] - nal_addr[nal_idx]) > 64;
          end_delay      = $urandom_range(0, 20);
          m_nu_end       = nal_end[nal_idx];
          m_nu_end_valid = !end_pending;
          nal_idx        = nal_idx + 1;
          m_nu_valid     = 1'b0;

          // Scramble the unit fields, which hold only while the unit is offered
          m_nu_type      = 6'($urandom);
          m_nu_layer_id  = 6'($urandom);
          m_nu_tid       = 3'($urandom);
          m_nu_addr      = AW'({$urandom, $urandom});
        end
        // Consume window bytes
        if (win_valid && win_take != 0) begin
          if (win_take > win_count) begin
            $error("win_take %0d above win_count %0d", win_take, win_count);
            failed++;
          end
          pos   = pos + win_take;
          chunk = 1 + $urandom_range(0, 3);
        end
        if (skip) begin
          unit_active = 1'b0;
        end
        // Report the end of a long unit later
        if (end_pending && !unit_active) begin
          if (end_delay == 0) begin
            m_nu_end       = nal_end[nal_idx-1];
            m_nu_end_valid = 1'b1;
            end_pending    = 1'b0;
          end else begin
            end_delay = end_delay - 1;
          end
        end else if (!unit_active && !m_nu_valid && !end_pending && !(nu_valid && nu_ready)) begin
          if (nal_idx < nal_stop) begin
            offer_next();
          end else begin
            au_done <= 1'b1;
            started        = 1'b0;
            m_nu_end_valid = 1'b0;
          end
        end
      end
      show_window();
    end
    nu_valid     <= m_nu_valid;
    nu_type      <= m_nu_type;
    nu_layer_id  <= m_nu_layer_id;
    nu_tid       <= m_nu_tid;
    nu_addr      <= m_nu_addr;
    nu_end       <= m_nu_end;
    nu_end_valid <= m_nu_end_valid;
    win_valid    <= m_win_valid;
    win_data     <= m_win_data;
    win_count    <= m_win_count;
    win_addr     <= m_win_addr;
    win_end      <= m_win_end;
  end

  // Record collection
  longint unsigned got_word[$];
  bit got_open;
  bit got_close;
  always @(posedge clk) begin
    if (rst_n && rs_valid && rs_ready) begin
      case (rs_kind)
        2'd1: begin
          got_open = 1'b1;
          got_word.delete();
          if (rs_base != job_rec_addr || rs_size != job_rec_size || rs_offset != 0) begin
            $error("OPEN fields wrong");
            failed++;
          end
        end
        2'd0: got_word.push_back(rs_data);
        2'd2: got_close = 1'b1;
        default: begin
          $error("unexpected DROP");
          failed++;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    rq_ready <= (backpressure == 0) || ($urandom_range(0, 3) != 0);
    rs_ready <= (backpressure == 0) || ($urandom_range(0, 3) != 0);
  end

  // No requester offers an empty range
  always @(posedge clk) begin
    if (rst_n && rq_valid && (rq_len == 32'd0)) begin
      $error("read request of length 0");
      failed++;
    end
  end

  // A job with no bitstream bytes completes with no slice segment and no bytes scanned
  task automatic run_empty_job(logic [AW-1:0] addr);
    int waited;
    empty_job = 1'b1;
    got_open  = 0;
    got_close = 0;
    @(posedge clk);
    job_valid <= 1'b1;
    job_bs_addr <= addr;
    job_bs_len <= 32'd0;
    job_slot <= 5'd31;
    @(posedge clk iff job_ready);
    job_valid <= 1'b0;
    waited = 0;
    while (!hdr_done_valid && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    @(negedge clk);
    if (waited >= 20000) begin
      $error("empty job: no hdr_done in 20000 cycles");
      failed++;
    end else if (hdr_done_error != `NEL_ERR_HDR_NO_SLICE || hdr_done_slot != 5'd31 ||
                 hdr_done_seg_count != 0 || hdr_done_bytes != 0 || !got_open || !got_close) begin
      $error("empty job: error %02x slot %0d segments %0d bytes %0d open %0d close %0d",
             hdr_done_error, hdr_done_slot, hdr_done_seg_count, hdr_done_bytes, got_open,
             got_close);
      failed++;
    end else begin
      passed++;
      $display("empty job done: error %02x", hdr_done_error);
    end
    empty_job = 1'b0;
  endtask

  // Compare one job
  task automatic check_job(int j);
    int e;
    int bad;
    bad = 0;
    if (hdr_done_error != exp_err[j]) begin
      $display("job %0d: error %02x, expected %02x", j, hdr_done_error, exp_err[j]);
      bad = 1;
    end
    if (hdr_done_slot != j[4:0]) begin
      $display("job %0d: slot %0d", j, hdr_done_slot);
      bad = 1;
    end
    if (exp_err[j] == 0) begin
      if (hdr_done_seg_count != exp_segs[j]) begin
        $display("job %0d: %0d slice segments, expected %0d", j, hdr_done_seg_count, exp_segs[j]);
        bad = 1;
      end
      if (hdr_done_hdr_len != exp_len[j] || got_word.size() != exp_count[j]) begin
        $display("job %0d: header length %0d (%0d words), expected %0d", j, hdr_done_hdr_len,
                 got_word.size(), exp_len[j]);
        bad = 1;
      end
      e = exp_first[j];
      for (int i = 0; i < got_word.size() && i < exp_count[j]; i++) begin
        if (got_word[i] != exp_word[e+i]) begin
          $display("job %0d word %0d: %016x, expected %016x", j, i, got_word[i], exp_word[e+i]);
          bad = 1;
        end
      end
    end
    if (bad) failed++;
    else passed++;
  endtask

  initial begin
    if (!$value$plusargs("JOBS=%s", jobs_file)) jobs_file = "hdr.jobs";
    if (!$value$plusargs("EXP=%s", exp_file)) exp_file = "hdr.exp";
    void'($value$plusargs("BACKPRESSURE=%d", backpressure));
    void'($value$plusargs("STALL=%d", stall));
    load_files();
    $display("tb_hdr: %0d jobs, %0d NAL units from %s, window withheld %0d%% of cycles",
             job_addr.size(), nal_type.size(), jobs_file, stall);
    job_valid = 1'b0;
    job_slot = 0;
    job_rec_addr = 40'h80_0000_0000 >> 1;
    job_rec_size = 32'h10000;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    for (int j = 0; j < job_addr.size(); j++) begin
      // After a reset the next job is presented in the first cycle out of reset
      if (!from_reset) @(posedge clk);
      from_reset = 1'b0;
      cur_job = j;
      got_open = 0;
      got_close = 0;
      job_valid <= 1'b1;
      job_bs_addr <= job_addr[j];
      job_bs_len <= job_len[j];
      job_slot <= j[4:0];
      @(posedge clk iff job_ready);
      job_valid <= 1'b0;
      if (j == reset_job) begin
        repeat ($urandom_range(30, 300)) @(posedge clk);
        rst_n <= 1'b0;
        repeat (reset_cycles) @(posedge clk);
        rst_n <= 1'b1;
        from_reset = 1'b1;
        passed++;
        $display("job %0d: %0d-cycle reset in mid-job", j, reset_cycles);
        continue;
      end
      fork
        begin
          @(posedge clk iff hdr_done_valid);
        end
        begin
          repeat (400000) @(posedge clk);
          $error("job %0d: no hdr_done", j);
          failed++;
          $display("%0d passed, %0d failed", passed, failed);
          $finish;
        end
      join_any
      disable fork;
      // Check after the edge, once the CLOSE of the same cycle is collected
      @(negedge clk);
      if (!got_close) begin
        $error("job %0d: hdr_done before CLOSE", j);
        failed++;
      end
      check_job(j);
      $display("job %0d done: error %02x, %0d segments, %0d bytes", j, hdr_done_error,
               hdr_done_seg_count, hdr_done_hdr_len);

      // Put an empty job between the first two jobs
      if (j == 0 && job_addr.size() > 1) begin
        run_empty_job(job_addr[1]);
        if (failed != 0) begin
          $display("%0d passed, %0d failed", passed, failed);
          $finish;
        end
      end
    end
    repeat (20) @(posedge clk);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("tb_hdr failed");
    $finish;
  end

endmodule
