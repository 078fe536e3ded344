// Engine test against the reference model

`timescale 1ns / 1ps
`include "nel_defs.vh"

// Byte memory shared by both read streams
class eng_memory;
  byte unsigned bytes[longint unsigned];

  function byte unsigned read(longint unsigned address);
    if (bytes.exists(address)) return bytes[address];
    return 8'h00;
  endfunction

  function void write(longint unsigned address, byte unsigned value);
    bytes[address] = value;
  endfunction

  function void write_word(longint unsigned address, longint unsigned value);
    for (int i = 0; i < 8; i++) bytes[address+i] = value[8*i+:8];
  endfunction

  function void clear();
    bytes.delete();
  endfunction
endclass

// One read stream of the fetch unit: ranges, latency, random gaps and flush
class eng_stream;
  string name;
  eng_memory mem;
  int latency_min = 4;
  int latency_max = 40;
  int gap_pct = 20;
  int flush_max = 24;

  // Ranges held, the first one current
  longint unsigned range_addr[$];
  longint unsigned range_end[$];
  longint range_time[$];
  longint unsigned beat_addr;
  bit beat_started;
  int busy_left;
  longint now;

  // Error responses on beats err_beat to err_beat + err_len - 1 offered, none when err_beat is 0
  int err_beat;
  int err_len = 1;
  int err_count;
  // Cycle, address and range start of each error response taken
  longint err_times[$];
  longint unsigned err_addrs[$];
  longint unsigned err_ranges[$];
  int beats;
  int ranges;
  int flushes;

  // Outputs of the cycle
  bit rq_ready;
  bit rd_valid;
  bit [127:0] rd_data;
  bit [15:0] rd_keep;
  bit rd_last;
  bit rd_err;
  bit fl_busy;

  function new(string name, eng_memory mem);
    this.name = name;
    this.mem  = mem;
    reset();
  endfunction

  function void reset();
    range_addr.delete();
    err_beat  = 0;
    err_count = 0;
    err_times.delete();
    err_addrs.delete();
    err_ranges.delete();
    range_end.delete();
    range_time.delete();
    beat_started = 1'b0;
    busy_left = 0;
    rq_ready = 1'b0;
    rd_valid = 1'b0;
    rd_last = 1'b0;
    rd_err = 1'b0;
    fl_busy = 1'b0;
  endfunction

  function void drop_all();
    range_addr.delete();
    range_end.delete();
    range_time.delete();
    beat_started = 1'b0;
  endfunction

  // Advance one clock edge from the values sampled before it
  function void tick(bit rq_valid, longint unsigned rq_addr, int unsigned rq_len, bit rd_ready,
                     bit fl_req);
    bit taken;
    now++;
    taken = rd_valid && rd_ready;

    // Take a new range
    if (rq_valid && rq_ready) begin
      range_addr.push_back(rq_addr);
      range_end.push_back(rq_addr + rq_len);
      range_time.push_back(now + $urandom_range(latency_max, latency_min));
      ranges++;
    end

    // Retire the beat taken
    if (taken) begin
      beats++;
      if (rd_err) begin
        err_times.push_back(now);
        err_addrs.push_back(beat_addr);
        err_ranges.push_back(range_addr[0]);
        drop_all();
        busy_left = $urandom_range(flush_max, 1);
      end else if (rd_last) begin
        void'(range_addr.pop_front());
        void'(range_end.pop_front());
        void'(range_time.pop_front());
        beat_started = 1'b0;
      end else begin
        beat_addr += 16;
      end
    end

    // Flush drops every range and keeps the stream busy while bursts drain
    if (fl_req) begin
      drop_all();
      busy_left = $urandom_range(flush_max, 1);
      flushes++;
    end else if (busy_left > 0) begin
      busy_left--;
    end
    fl_busy  = busy_left > 0;
    rq_ready = !fl_busy && (range_addr.size() < 2);

    // A beat offered and not taken stays as it is
    if (rd_valid && !taken && !fl_req) return;

    rd_valid = 1'b0;
    rd_err   = 1'b0;
    while ((range_addr.size() > 0) && (range_end[0] <= range_addr[0])) begin
      void'(range_addr.pop_front());
      void'(range_end.pop_front());
      void'(range_time.pop_front());
    end
    if (fl_busy || (range_addr.size() == 0) || (now < range_time[0])) return;
    if ($urandom_range(99, 0) < gap_pct) return;
    if (!beat_started) begin
      beat_addr = range_addr[0] & ~longint'(15);
      beat_started = 1'b1;
    end
    rd_valid = 1'b1;
    rd_last  = (beat_addr + 16) >= range_end[0];
    for (int i = 0; i < 16; i++) begin
      rd_data[8*i+:8] = mem.read(beat_addr + i);
      rd_keep[i] = (beat_addr + i >= range_addr[0]) && (beat_addr + i < range_end[0]);
    end
    err_count++;
    if ((err_beat != 0) && (err_count >= err_beat) && (err_count < err_beat + err_len)) begin
      rd_err  = 1'b1;
      rd_last = 1'b1;
      rd_keep = '0;
    end
  endfunction
endclass

// One picture of a stream
class eng_job;
  int index;
  longint unsigned rec_base;
  int hdr_len;
  int seg_count;
  int exp_error;
  bit [31:0] exp_err_ctu;
  longint exp_bins;
  longint unsigned exp_words[$];
  longint unsigned got_words[$];
  longint unsigned hdr_words[$];
  // Access unit in memory, and the model's picture bin count at each CTU-section record
  longint unsigned au_lo;
  longint unsigned au_hi;
  longint exp_dates[$];
  bit opened;
  bit closed;
  bit done;
  int got_error;
  bit [31:0] got_err_ctu;
  longint got_bins;
  longint got_cycles;
  // Descriptor stream cycle of the first slice end record with a segment error, -1 if none
  longint damage_time = -1;
  // cabac_bypass_alignment_enabled_flag of the picture record
  bit bypass_align;
endclass

// Where a bitstream read error stopped its segment, against the model's coefficient records
class eng_read_stop_cover;
  bit at_close;
  bit between;
  bit before_first;

  covergroup read_stop_cg;
    corner_read_error_at_sub_block_close: coverpoint at_close {bins yes = {1};}
    cp_read_error_between_records: coverpoint between {bins yes = {1};}
    cp_read_error_before_first_record: coverpoint before_first {bins yes = {1};}
  endgroup

  function new();
    read_stop_cg = new();
  endfunction

  function void sample(bit at_close, bit between, bit before_first);
    this.at_close = at_close;
    this.between = between;
    this.before_first = before_first;
    read_stop_cg.sample();
  endfunction
endclass

// Aligned bypass groups at the core's S2, one event a sample
class eng_align_cover;
  localparam int EVENTS = 7;
  localparam int ESCAPE_CYCLES = 0;
  localparam int ABORT_SEGMENT = 1;
  localparam int ABORT_READ = 2;
  localparam int OFFSET = 3;
  localparam int AFTER_GREATER2 = 4;
  localparam int AFTER_GREATER1 = 5;
  localparam int FOUR_FIRST = 6;
  bit escape_cycles;
  bit abort_segment;
  bit abort_read;
  bit offset;
  bit after_greater2;
  bit after_greater1;
  bit four_first;
  int counts[EVENTS];

  covergroup align_cg;
    corner_align_escape_over_cycles: coverpoint escape_cycles {bins yes = {1};}
    corner_align_abort_segment_error: coverpoint abort_segment {bins yes = {1};}
    corner_align_abort_read_error: coverpoint abort_read {bins yes = {1};}
    cp_align_offset: coverpoint offset {bins yes = {1};}
    cp_align_after_greater2: coverpoint after_greater2 {bins yes = {1};}
    cp_align_after_greater1: coverpoint after_greater1 {bins yes = {1};}
    corner_align_four_first: coverpoint four_first {bins yes = {1};}
  endgroup

  function new();
    align_cg = new();
  endfunction

  function void sample(int kind);
    escape_cycles = kind == ESCAPE_CYCLES;
    abort_segment = kind == ABORT_SEGMENT;
    abort_read = kind == ABORT_READ;
    offset = kind == OFFSET;
    after_greater2 = kind == AFTER_GREATER2;
    after_greater1 = kind == AFTER_GREATER1;
    four_first = kind == FOUR_FIRST;
    counts[kind]++;
    align_cg.sample();
  endfunction

  function string summary();
    return $sformatf(
        "escape code over cycles %0d, abort on a segment error %0d, abort on a read error %0d, ALIGN_OFFSET %0d, after greater-2 %0d, after greater-1 %0d, four bins in the first cycle %0d",
        counts[ESCAPE_CYCLES], counts[ABORT_SEGMENT], counts[ABORT_READ], counts[OFFSET],
        counts[AFTER_GREATER2], counts[AFTER_GREATER1], counts[FOUR_FIRST]);
  endfunction
endclass

module tb_eng_model;

  localparam int AW = 40;
  localparam longint unsigned BS_BASE = 40'h01_2345_6005;
  localparam longint unsigned REC_BASE = 40'h40_0000_0000;
  localparam longint unsigned REC_STRIDE = 40'h00_0100_0000;
  localparam int REC_SIZE = 32'h0100_0000;
  localparam int MAX_WIDTH = 8192;
  localparam int MAX_HEIGHT = 4320;
  localparam int PIC_W2_BYPASS_ALIGN = 45;

  import "DPI-C" function void nelmodel_stream_reset();
  import "DPI-C" function void nelmodel_stream_push(int value);
  import "DPI-C" function int nelmodel_decode(
    longint base,
    int max_width,
    int max_height
  );
  import "DPI-C" function int nelmodel_job_error(int j);
  import "DPI-C" function int nelmodel_job_err_ctu(int j);
  import "DPI-C" function longint nelmodel_job_bins(int j);
  import "DPI-C" function int nelmodel_job_words(
    int j,
    int section
  );
  import "DPI-C" function longint nelmodel_job_word(
    int j,
    int section,
    int index
  );
  import "DPI-C" function int nelmodel_job_start(int j);
  import "DPI-C" function int nelmodel_job_length(int j);
  import "DPI-C" function longint nelmodel_job_word_bins(
    int j,
    int index
  );
  import "DPI-C" function longint nelmodel_job_aligned_groups(int j);

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  // Run at the rated clock of 450 MHz
  localparam realtime CLK_PERIOD = 2.222;

  always #(CLK_PERIOD / 2) clk = ~clk;

  int passed = 0;
  int failed = 0;
  int stream_failed;

  task automatic check(input bit ok, input string what);
    if (ok) passed++;
    else begin
      failed++;
      stream_failed++;
      $error("FAIL %s", what);
    end
  endtask

  // Engine ports
  logic disp_valid = 1'b0;
  logic disp_ready;
  logic [4:0] disp_slot = '0;
  logic [AW-1:0] disp_rec_addr = '0;
  logic [31:0] disp_rec_size = '0;
  logic [31:0] disp_hdr_len = '0;
  logic [9:0] disp_seg_count = '0;
  logic eng_done_valid;
  logic [4:0] eng_done_slot;
  logic [7:0] eng_done_error;
  logic [31:0] eng_done_err_ctu;
  logic [31:0] eng_done_bins;
  logic [31:0] eng_done_cycles;
  logic eng_busy;
  logic bs_rq_valid;
  logic bs_rq_ready = 1'b0;
  logic [AW-1:0] bs_rq_addr;
  logic [31:0] bs_rq_len;
  logic bs_rd_valid = 1'b0;
  logic bs_rd_ready;
  logic [127:0] bs_rd_data = '0;
  logic [15:0] bs_rd_keep = '0;
  logic bs_rd_last = 1'b0;
  logic bs_rd_err = 1'b0;
  logic bs_fl_req;
  logic bs_fl_busy = 1'b0;
  logic ds_rq_valid;
  logic ds_rq_ready = 1'b0;
  logic [AW-1:0] ds_rq_addr;
  logic [31:0] ds_rq_len;
  logic ds_rd_valid = 1'b0;
  logic ds_rd_ready;
  logic [127:0] ds_rd_data = '0;
  logic [15:0] ds_rd_keep = '0;
  logic ds_rd_last = 1'b0;
  logic ds_rd_err = 1'b0;
  logic ds_fl_req;
  logic ds_fl_busy = 1'b0;
  logic rs_valid;
  logic rs_ready = 1'b0;
  logic [1:0] rs_kind;
  logic [63:0] rs_data;
  logic rs_last;
  logic [AW-1:0] rs_base;
  logic [31:0] rs_size;
  logic [31:0] rs_offset;
  logic cnt_busy;
  logic cnt_reg;
  logic [2:0] cnt_byp;
  logic cnt_trm;
  logic cnt_pf_stall;
  logic cnt_fd_stall;
  logic cnt_rc_stall;

  nel_eng #(
      .ENGINE_ID     (0),
      .AXI_ADDR_WIDTH(AW),
      .MAX_PIC_WIDTH (MAX_WIDTH),
      .MAX_PIC_HEIGHT(MAX_HEIGHT)
  ) u_eng (
      .clk             (clk),
      .rst_n           (rst_n),
      .disp_valid      (disp_valid),
      .disp_ready      (disp_ready),
      .disp_slot       (disp_slot),
      .disp_rec_addr   (disp_rec_addr),
      .disp_rec_size   (disp_rec_size),
      .disp_hdr_len    (disp_hdr_len),
      .disp_seg_count  (disp_seg_count),
      .eng_done_valid  (eng_done_valid),
      .eng_done_slot   (eng_done_slot),
      .eng_done_error  (eng_done_error),
      .eng_done_err_ctu(eng_done_err_ctu),
      .eng_done_bins   (eng_done_bins),
      .eng_done_cycles (eng_done_cycles),
      .eng_busy        (eng_busy),
      .bs_rq_valid     (bs_rq_valid),
      .bs_rq_ready     (bs_rq_ready),
      .bs_rq_addr      (bs_rq_addr),
      .bs_rq_len       (bs_rq_len),
      .bs_rd_valid     (bs_rd_valid),
      .bs_rd_ready     (bs_rd_ready),
      .bs_rd_data      (bs_rd_data),
      .bs_rd_keep      (bs_rd_keep),
      .bs_rd_last      (bs_rd_last),
      .bs_rd_err       (bs_rd_err),
      .bs_fl_req       (bs_fl_req),
      .bs_fl_busy      (bs_fl_busy),
      .ds_rq_valid     (ds_rq_valid),
      .ds_rq_ready     (ds_rq_ready),
      .ds_rq_addr      (ds_rq_addr),
      .ds_rq_len       (ds_rq_len),
      .ds_rd_valid     (ds_rd_valid),
      .ds_rd_ready     (ds_rd_ready),
      .ds_rd_data      (ds_rd_data),
      .ds_rd_keep      (ds_rd_keep),
      .ds_rd_last      (ds_rd_last),
      .ds_rd_err       (ds_rd_err),
      .ds_fl_req       (ds_fl_req),
      .ds_fl_busy      (ds_fl_busy),
      .rs_valid        (rs_valid),
      .rs_ready        (rs_ready),
      .rs_kind         (rs_kind),
      .rs_data         (rs_data),
      .rs_last         (rs_last),
      .rs_base         (rs_base),
      .rs_size         (rs_size),
      .rs_offset       (rs_offset),
      .cnt_busy        (cnt_busy),
      .cnt_reg         (cnt_reg),
      .cnt_byp         (cnt_byp),
      .cnt_trm         (cnt_trm),
      .cnt_pf_stall    (cnt_pf_stall),
      .cnt_fd_stall    (cnt_fd_stall),
      .cnt_rc_stall    (cnt_rc_stall)
  );

  eng_memory mem = new();
  eng_stream bs = new("bitstream", mem);
  eng_stream ds = new("descriptor", mem);
  int rs_ready_pct = 80;

  // Drive both read streams from their models
  // The models sample at the rising edge and drive at the falling edge, because Verilator let the
  // engine see a registered valid with the data of the cycle before when both moved at one edge.
  bit rs_ready_next;

  always @(posedge clk) begin
    if (!rst_n) begin
      bs.reset();
      ds.reset();
    end else begin
      bs.tick(bs_rq_valid, bs_rq_addr, bs_rq_len, bs_rd_ready, bs_fl_req);
      ds.tick(ds_rq_valid, ds_rq_addr, ds_rq_len, ds_rd_ready, ds_fl_req);
    end
    rs_ready_next = rst_n && ($urandom_range(99, 0) < rs_ready_pct);
  end

  always @(negedge clk) begin
    bs_rq_ready = bs.rq_ready;
    bs_rd_valid = bs.rd_valid;
    bs_rd_data  = bs.rd_data;
    bs_rd_keep  = bs.rd_keep;
    bs_rd_last  = bs.rd_last;
    bs_rd_err   = bs.rd_err;
    bs_fl_busy  = bs.fl_busy;
    ds_rq_ready = ds.rq_ready;
    ds_rd_valid = ds.rd_valid;
    ds_rd_data  = ds.rd_data;
    ds_rd_keep  = ds.rd_keep;
    ds_rd_last  = ds.rd_last;
    ds_rd_err   = ds.rd_err;
    ds_fl_busy  = ds.fl_busy;
    rs_ready    = rs_ready_next;
  end

  // Jobs of the stream being run, in dispatch order
  eng_job jobs[$];
  int open_job;
  int close_count;
  int done_count;
  longint unsigned pending[$];

  // Collect the record stream
  always @(posedge clk) begin
    if (rst_n && rs_valid && rs_ready) begin
      case (rs_kind)
        `NEL_RK_OPEN: begin
          check(open_job < 0, "OPEN while a picture is open");
          open_job = close_count;
          if (open_job < jobs.size()) begin
            check(rs_base == jobs[open_job].rec_base[AW-1:0], $sformatf(
                  "job %0d OPEN base %h", jobs[open_job].index, rs_base));
            check(rs_size == REC_SIZE, $sformatf(
                  "job %0d OPEN size %0d", jobs[open_job].index, rs_size));
            check(rs_offset == jobs[open_job].hdr_len, $sformatf(
                  "job %0d OPEN offset %0d, header %0d",
                  jobs[open_job].index,
                  rs_offset,
                  jobs[open_job].hdr_len
                  ));
            jobs[open_job].opened = 1'b1;
          end else begin
            check(1'b0, "OPEN with no job dispatched");
          end
          pending.delete();
        end
        `NEL_RK_WORD: begin
          check(open_job >= 0, "WORD outside a picture");
          pending.push_back(rs_data);
          if (rs_last && (open_job >= 0) && (open_job < jobs.size())) begin
            // Note when the picture's first segment error leaves the engine
            if ((pending[0][7:0] == `NEL_REC_SLICE_END) && (pending[0][37:30] != 8'd0) &&
                (pending[0][37:30] != `NEL_ERR_AXI_READ) && (jobs[open_job].damage_time < 0)) begin
              jobs[open_job].damage_time = ds.now;
            end
            foreach (pending[i]) jobs[open_job].got_words.push_back(pending[i]);
            pending.delete();
          end
        end
        `NEL_RK_DROP: begin
          pending.delete();
        end
        default: begin
          check(open_job >= 0, "CLOSE outside a picture");
          check(pending.size() == 0, "CLOSE inside a record");
          if ((open_job >= 0) && (open_job < jobs.size())) jobs[open_job].closed = 1'b1;
          pending.delete();
          open_job = -1;
          close_count++;
        end
      endcase
    end
  end

  // Collect completions
  always @(posedge clk) begin
    if (rst_n && eng_done_valid) begin
      if (done_count < jobs.size()) begin
        check(eng_done_slot == 5'(done_count), $sformatf(
              "completion slot %0d, expected %0d", eng_done_slot, done_count));
        jobs[done_count].done = 1'b1;
        jobs[done_count].got_error = eng_done_error;
        jobs[done_count].got_err_ctu = eng_done_err_ctu;
        jobs[done_count].got_bins = eng_done_bins;
        jobs[done_count].got_cycles = eng_done_cycles;
        check(jobs[done_count].closed, $sformatf(
              "job %0d completes after its CLOSE", jobs[done_count].index));
      end else begin
        check(1'b0, "completion with no job dispatched");
      end
      done_count++;
    end
  end

  // Counter events and NONE cycles by reason
  longint count_busy;
  longint count_bins;
  longint count_reg;
  longint count_byp;
  longint count_trm;
  longint count_pf;
  longint count_fd;
  longint count_rc;
  longint none_reason [8];
  longint byp_cycles;
  longint init_cycles;

  // Throughput targets of the default-GOP sets, picked by stream name suffix
  localparam int PERF_SETS = 2;
  localparam string PERF_SUFFIX[PERF_SETS] = '{"_q22_gop", "_q37_gop"};
  localparam real PERF_MIN_RATE[PERF_SETS] = '{1.0, 0.8};
  localparam bit PERF_PF_TARGET[PERF_SETS] = '{1'b1, 1'b0};
  localparam real PERF_MAX_PF_SHARE = 0.10;
  localparam int STALL_ROWS = 12;
  longint set_busy[PERF_SETS];
  longint set_bins[PERF_SETS];
  longint set_pf[PERF_SETS];
  int set_streams[PERF_SETS];
  real set_low_rate[PERF_SETS];
  real set_high_pf[PERF_SETS];

  function automatic int perf_set(input string name);
    foreach (PERF_SUFFIX[k]) begin
      int at = name.len() - PERF_SUFFIX[k].len();
      if ((at >= 0) && (name.substr(at, name.len() - 1) == PERF_SUFFIX[k])) return k;
    end
    return -1;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      count_busy += cnt_busy;
      count_reg += cnt_reg;
      count_byp += cnt_byp;
      count_trm += cnt_trm;
      count_bins += cnt_reg + cnt_byp + cnt_trm;
      count_pf += cnt_pf_stall;
      count_fd += cnt_fd_stall;
      count_rc += cnt_rc_stall;
      if (eng_busy && (u_eng.s2_op == `NEL_OP_NONE)) none_reason[u_eng.u_bin.s2_n_reg]++;
      if (eng_busy && (u_eng.s2_op == `NEL_OP_BYP)) byp_cycles++;
      if (eng_busy && (u_eng.s2_op == `NEL_OP_INIT)) init_cycles++;
    end
  end

  // Start-up cycles: dispatch to the picture's first bin, and segment record to the segment's first bin
  bit startup_mode;
  bit pic_wait;
  bit seg_wait;
  longint cycle;
  longint pic_mark;
  longint seg_mark;
  longint pic_startup[$];
  longint seg_startup[$];

  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      if ((cnt_reg || (cnt_byp != 3'd0) || cnt_trm) && pic_wait) begin
        pic_startup.push_back(cycle - pic_mark);
        pic_wait = 1'b0;
      end
      if ((cnt_reg || (cnt_byp != 3'd0) || cnt_trm) && seg_wait) begin
        seg_startup.push_back(cycle - seg_mark);
        seg_wait = 1'b0;
      end
      if (disp_valid && disp_ready) begin
        pic_mark = cycle;
        pic_wait = 1'b1;
      end
      if (u_eng.u_seq.seg_begin) begin
        seg_mark = cycle;
        seg_wait = 1'b1;
      end
    end
  end

  // Read a list of beats such as 46:60
  function automatic void beat_list(input string text, ref int beats[$]);
    int value = 0;
    beats.delete();
    for (int i = 0; i <= text.len(); i++) begin
      if ((i == text.len()) || (text[i] == ":")) begin
        beats.push_back(value);
        value = 0;
      end else begin
        value = 10 * value + int'(text[i]) - int'("0");
      end
    end
  endfunction

  function automatic string startup_text(ref longint samples[$], input int first);
    longint total = 0;
    longint most = 0;
    for (int i = first; i < samples.size(); i++) begin
      total += samples[i];
      if (samples[i] > most) most = samples[i];
    end
    if (samples.size() <= first) return "none";
    return $sformatf(
        "%0d, average %0.1f, largest %0d",
        samples.size() - first,
        real'(total) / real'(samples.size() - first),
        most
    );
  endfunction

  // Align bit of the operation in S2: the selected candidate's bit enters S2 with the operation at
  // every edge where S2 fires, and abort leaves NONE
  logic [`NEL_OP_W-1:0] s2_op_model;
  logic s2_align;
  bit s2_model_valid;
  longint s2_model_misses;

  always @(posedge clk) begin
    logic select;
    if (!rst_n || u_eng.u_bin.abort) begin
      s2_align <= 1'b0;
      s2_model_valid <= 1'b0;
    end else if (u_eng.u_bin.s2_fire) begin
      select = (u_eng.s2_op == `NEL_OP_BYP) ? u_eng.u_bin.byp_done :
          ((u_eng.s2_op == `NEL_OP_REG) || (u_eng.s2_op == `NEL_OP_TRM)) ? u_eng.s2_bin : 1'b0;
      s2_op_model <= select ? u_eng.u_bin.c1_op : u_eng.u_bin.c0_op;
      s2_align <= select ? u_eng.u_bin.c1_align : u_eng.u_bin.c0_align;
      s2_model_valid <= 1'b1;
    end
  end

  // Check that S2 holds the candidate the model of S2 selected
  always @(posedge clk) begin
    if (rst_n && s2_model_valid && (u_eng.s2_op != s2_op_model)) s2_model_misses++;
  end

  // Optional bin trace in the reference model's format
  int trace_fd;
  bit trace_in_group;

  always @(posedge clk) begin
    if (rst_n && (trace_fd != 0) && u_eng.s2_fire) begin
      case (u_eng.s2_op)
        `NEL_OP_REG: $fdisplay(trace_fd, "R %0d %0d", u_eng.u_bin.s2_ctx_reg, u_eng.s2_bin);
        `NEL_OP_BYP: begin
          if (s2_align && !trace_in_group) $fdisplay(trace_fd, "L");
          for (int i = 0; i < 4; i++)
          if (i < u_eng.byp_used) $fdisplay(trace_fd, "B %0d", u_eng.s2_byp_bits[3-i]);
        end
        `NEL_OP_TRM: $fdisplay(trace_fd, "T %0d %0d", u_eng.u_bin.s2_ctx_reg, u_eng.s2_bin);
        `NEL_OP_RAW:
        $fdisplay(trace_fd, "P %0d %0d", u_eng.u_bin.s2_ctx_reg[3:0] + 1, u_eng.s2_raw);
        `NEL_OP_INIT: $fdisplay(trace_fd, "I");
        `NEL_OP_AINIT: $fdisplay(trace_fd, "A");
        `NEL_OP_WPP_SAVE: $fdisplay(trace_fd, "W save wpp");
        `NEL_OP_WPP_LOAD: $fdisplay(trace_fd, "W load wpp");
        `NEL_OP_DEP_SAVE: $fdisplay(trace_fd, "W save dep");
        `NEL_OP_DEP_LOAD: $fdisplay(trace_fd, "W load dep");
        default: ;
      endcase
      if (u_eng.s2_op != `NEL_OP_NONE) trace_in_group = (u_eng.s2_op == `NEL_OP_BYP) && s2_align;
    end
    if (!rst_n || u_eng.u_bin.abort) trace_in_group = 1'b0;
  end

  // Model bin trace followed through the operations that fire in S2. Each segment that the engine
  // starts is looked up in the trace by job and segment index, and every operation must take the
  // next lines. An L line must be followed by a bypass operation whose align bit is set, and that bit
  // stays set up to the last B line of the group.
  int bt_fd;
  string bt_stream;
  string bt_text;
  byte bt_kind;
  int bt_a;
  int bt_b;
  int bt_x[9];
  int bt_line;
  bit bt_held;
  int bt_job;
  int bt_seg;
  bit bt_live;
  int bt_seg_job;
  longint bt_ops;
  longint bt_total_ops;
  bit bt_in_group;
  int bt_last_ctx;
  string bt_diff[int];
  string bt_short[int];
  int bt_over[int];
  int bt_trace_groups[int];
  int eng_groups[int];
  int eng_pic;
  bit eng_in_group;
  eng_align_cover align_cover = new();

  // Residual syntax of the trace, read to find where the signs of a sub-block end
  int rp_fields[9];
  bit rp_ts;
  bit rp_explicit;
  int rp_phase;
  bit rp_first;
  bit rp_is_last;
  bit rp_csbf;
  int rp_lines;
  int rp_ones;
  int rp_top;
  int rp_bottom;
  int rp_greater1;
  int rp_greater1_ones;
  bit rp_greater2;
  bit rp_open;
  bit rp_aligned;
  bit rp_escape;
  int rp_signs;
  int rp_index;
  longint rp_code_op;
  bit rp_found;
  bit bt_pic_align[int];
  longint rp_groups;
  int rp_misses;
  string rp_miss_text;
  int rp_rule_misses;
  string rp_rule_text;

  function automatic string op_name(input logic [`NEL_OP_W-1:0] op);
    case (op)
      `NEL_OP_NONE: return "NONE";
      `NEL_OP_REG: return "REG";
      `NEL_OP_BYP: return "BYP";
      `NEL_OP_TRM: return "TRM";
      `NEL_OP_RAW: return "RAW";
      `NEL_OP_INIT: return "INIT";
      `NEL_OP_AINIT: return "AINIT";
      `NEL_OP_WPP_SAVE: return "WPP_SAVE";
      `NEL_OP_WPP_LOAD: return "WPP_LOAD";
      `NEL_OP_DEP_SAVE: return "DEP_SAVE";
      `NEL_OP_DEP_LOAD: return "DEP_LOAD";
      default: return $sformatf("op %0d", op);
    endcase
  endfunction

  // Read the next line of the trace into bt_kind and its fields; bt_kind is 0 at the end
  function automatic void bt_read();
    string s;
    forever begin
      bt_kind = 8'd0;
      bt_text = "the end of the trace";
      if (bt_fd == 0) return;
      s = "";
      if ($fgets(s, bt_fd) == 0) return;
      bt_line++;
      while ((s.len() > 0) && ((s[s.len()-1] == "\n") || (s[s.len()-1] == "\r"))) begin
        s = s.substr(0, s.len() - 2);
      end
      if (s.len() == 0) continue;
      bt_text = s;
      bt_kind = s[0];
      bt_a = 0;
      bt_b = 0;
      case (bt_kind)
        "B": bt_a = (s.len() == 3) ? int'(s[2]) - int'("0") : -1;
        "R", "T", "P": begin
          if ((s.len() < 3) || ($sscanf(s.substr(2, s.len() - 1), "%d %d", bt_a, bt_b) != 2)) begin
            bt_kind = "?";
          end
        end
        "S", "C": begin
          if ((s.len() < 3) || ($sscanf(s.substr(2, s.len() - 1), "%d", bt_a) != 1)) bt_kind = "?";
        end
        "X": begin
          if ($sscanf(
                  s,
                  "X %d %d %d %d %d %d %d %d %d",
                  bt_x[0],
                  bt_x[1],
                  bt_x[2],
                  bt_x[3],
                  bt_x[4],
                  bt_x[5],
                  bt_x[6],
                  bt_x[7],
                  bt_x[8]
              ) != 9) begin
            bt_kind = "?";
          end
        end
        "W": begin
          if (s == "W save wpp") bt_a = `NEL_OP_WPP_SAVE;
          else if (s == "W load wpp") bt_a = `NEL_OP_WPP_LOAD;
          else if (s == "W save dep") bt_a = `NEL_OP_DEP_SAVE;
          else if (s == "W load dep") bt_a = `NEL_OP_DEP_LOAD;
          else bt_kind = "?";
        end
        "#": begin
          // Keep the job headers and pass over other comments
          if ((s.len() < 7) || (s.substr(0, 5) != "# job ")) continue;
          if ($sscanf(s.substr(6, s.len() - 1), "%d", bt_a) != 1) bt_kind = "?";
        end
        "I", "A", "L", "E": ;
        default: bt_kind = "?";
      endcase
      return;
    end
  endfunction

  function automatic bit bt_segment_over();
    return (bt_kind == 8'd0) || (bt_kind == "S") || (bt_kind == "#");
  endfunction

  // Start a sub-block of the residual syntax
  function automatic void rp_sub_block(input bit csbf);
    rp_is_last = rp_first;
    rp_first = 1'b0;
    rp_csbf = csbf;
    rp_lines = 0;
    rp_ones = 0;
    rp_greater1 = 0;
    rp_greater1_ones = 0;
    rp_greater2 = 1'b0;
    rp_phase = 1;
  endfunction

  // Follow a regular bin of the residual syntax
  function automatic void rp_regular(input int ctx, input int bin);
    bt_last_ctx = ctx;
    if ((ctx >= `NEL_CTX_TS) && (ctx < `NEL_CTX_LAST_X)) rp_ts = bin[0];
    else if ((ctx >= `NEL_CTX_RDPCM) && (ctx < `NEL_CTX_RDPCM_DIR)) rp_explicit = bin[0];
    else if ((ctx >= `NEL_CTX_LAST_X) && (ctx < `NEL_CTX_CSBF)) rp_phase = 0;
    else if ((ctx >= `NEL_CTX_CSBF) && (ctx < `NEL_CTX_SIG)) begin
      rp_sub_block(1'b1);
      if (!bin[0]) rp_phase = 0;
    end else if (((ctx >= `NEL_CTX_SIG) && (ctx < `NEL_CTX_GT1)) ||
                 ((ctx >= `NEL_CTX_SIG_TS) && (ctx < `NEL_CTX_RDPCM))) begin
      if (rp_phase != 1) rp_sub_block(1'b0);
      if (bin[0]) begin
        if (rp_ones == 0) rp_top = rp_lines;
        rp_bottom = rp_lines;
        rp_ones++;
      end
      rp_lines++;
    end else if ((ctx >= `NEL_CTX_GT1) && (ctx < `NEL_CTX_GT2)) begin
      if ((rp_phase != 1) && (rp_phase != 2)) rp_sub_block(1'b0);
      rp_phase = 2;
      rp_greater1++;
      rp_greater1_ones += bin;
    end else if ((ctx >= `NEL_CTX_GT2) && (ctx < `NEL_CTX_CBF_CHROMA4)) begin
      rp_phase = 2;
      rp_greater2 = bin[0];
    end
  endfunction

  // Open the sign group of a sub-block (ITU-T H.265, 7.3.8.11): count the coded significance
  // flags, the last position or an inferred DC and a hidden sign, and find whether a remaining
  // level follows
  function automatic void rp_group_start(input bit aligned);
    int count;
    int high;
    int low;
    bit hidden;
    rp_open = 1'b1;
    rp_aligned = aligned;
    rp_index = 0;
    rp_found = 1'b0;
    rp_code_op = -1;
    rp_phase = 3;
    if (rp_is_last) begin
      count = rp_ones + 1;
      high  = rp_lines;
      low   = (rp_ones > 0) ? rp_lines - 1 - rp_bottom : rp_lines;
    end else if (rp_csbf && (rp_ones == 0)) begin
      count = 1;
      high  = 0;
      low   = 0;
    end else begin
      count = rp_ones;
      high  = 15 - rp_top;
      low   = 15 - rp_bottom;
    end
    hidden = (rp_fields[5] != 0) && (rp_fields[4] == 0) && !rp_explicit &&
        !((rp_fields[8] != 0) && rp_ts) && (high - low > 3);
    rp_signs = count - int'(hidden);
    rp_escape = (rp_greater1_ones > 1) || rp_greater2 || (count > 8);
    if (rp_greater1 != ((count < 8) ? count : 8)) begin
      rp_misses++;
      if (rp_miss_text == "") begin
        rp_miss_text = $sformatf("%s trace line %0d: %0d greater-1 flags for %0d coefficients",
                                 bt_stream, bt_line, rp_greater1, count);
      end
    end
  endfunction

  // Follow a bypass bin: the first code of an aligned group starts after the signs
  function automatic void rp_bypass(input int bin);
    if (rp_phase == 2) rp_group_start(1'b0);
    if (!rp_open) return;
    if (rp_aligned && !rp_found) begin
      if (rp_index == rp_signs) rp_code_op = bt_total_ops;
      if ((rp_index >= rp_signs) && (bin == 0)) begin
        rp_found = 1'b1;
        if (rp_code_op != bt_total_ops) align_cover.sample(eng_align_cover::ESCAPE_CYCLES);
      end
    end
    rp_index++;
  endfunction

  // Close a sign group at the line after its last bin. It holds exactly the signs unless it has a
  // remaining level, and it is aligned exactly when it has one in a picture with the flag.
  function automatic void rp_group_end(input bit whole);
    bit flag = bt_pic_align.exists(bt_seg_job) && bt_pic_align[bt_seg_job];
    if (rp_open && whole) begin
      rp_groups++;
      if (rp_escape ? (rp_index <= rp_signs) : (rp_index != rp_signs)) begin
        rp_misses++;
        if (rp_miss_text == "") begin
          rp_miss_text = $sformatf("%s trace line %0d: sign group of %0d bins, %0d signs%s", bt_stream,
                                   bt_line, rp_index, rp_signs, rp_escape ? " and remaining levels" : "");
        end
      end
      if (rp_aligned != (rp_escape && flag)) begin
        rp_rule_misses++;
        if (rp_rule_text == "") begin
          rp_rule_text = $sformatf("%s trace line %0d: sign group %s, %s remaining levels, flag %0d",
                                   bt_stream, bt_line, rp_aligned ? "aligned" : "not aligned",
                                   rp_escape ? "with" : "without", flag);
        end
      end
    end
    rp_open = 1'b0;
    bt_in_group = 1'b0;
  endfunction

  // Hold the next line that an operation or a segment start must take, following the residual
  // markers on the way
  function automatic void bt_peek();
    forever begin
      if (!bt_held) begin
        bt_read();
        bt_held = 1'b1;
        if ((bt_kind != "B") && (rp_open || bt_in_group)) begin
          rp_group_end(bt_live && !bt_segment_over() && (bt_kind != "?"));
        end
      end
      case (bt_kind)
        "X": begin
          rp_fields = bt_x;
          rp_ts = 1'b0;
          rp_explicit = 1'b0;
          rp_phase = 0;
          rp_first = 1'b1;
          bt_held = 1'b0;
        end
        "E": begin
          rp_phase = 0;
          bt_held = 1'b0;
        end
        "C": bt_held = 1'b0;
        "S", "#": begin
          rp_phase = 0;
          return;
        end
        default: return;
      endcase
    end
  endfunction

  // Note the first difference of a model job and stop comparing its segment
  function automatic void bt_differs(input string what);
    if (!bt_diff.exists(bt_seg_job)) begin
      bt_diff[bt_seg_job] = $sformatf("segment %0d, trace line %0d '%s': %s", bt_seg, bt_line, bt_text,
                                      what);
    end
    bt_live = 1'b0;
  endfunction

  // Note a model line that the engine did not decode
  function automatic void bt_skipped();
    if ((bt_job >= 0) && !bt_short.exists(bt_job)) begin
      bt_short[bt_job] = $sformatf("segment %0d, trace line %0d '%s' not decoded", bt_seg, bt_line,
                                   bt_text);
    end
  endfunction

  // Move the trace to segment seg of model job job, passing over what the engine did not decode
  function automatic void bt_seek(input int job, input int seg);
    bt_live = 1'b0;
    rp_group_end(1'b0);
    bt_seg_job = job;
    if ((job < bt_job) || ((job == bt_job) && (seg <= bt_seg))) begin
      bt_diff[job] = $sformatf("segment %0d starts in the engine, but the trace is past it at line %0d",
                               seg, bt_line);
      return;
    end
    forever begin
      bt_peek();
      if (bt_kind == 8'd0) begin
        if (!bt_diff.exists(job)) begin
          bt_diff[job] = $sformatf("segment %0d starts in the engine, but the trace has no such segment",
                                   seg);
        end
        return;
      end
      if (bt_kind == "#") begin
        if (bt_a > job) begin
          if (!bt_diff.exists(job)) begin
            bt_diff[job] = $sformatf("segment %0d starts in the engine, but the trace has no such segment",
                                     seg);
          end
          return;
        end
        bt_job = bt_a;
        bt_seg = -1;
        bt_held = 1'b0;
        continue;
      end
      if ((bt_kind == "S") && (bt_job == job) && (bt_a >= seg)) begin
        if (bt_a > seg) begin
          if (!bt_diff.exists(job)) begin
            bt_diff[job] = $sformatf("segment %0d starts in the engine, but the trace has no such segment",
                                     seg);
          end
          return;
        end
        bt_seg = seg;
        bt_held = 1'b0;
        bt_live = 1'b1;
        return;
      end
      if (bt_kind == "S") bt_seg = bt_a;
      else bt_skipped();
      bt_held = 1'b0;
    end
  endfunction

  // Pass over the rest of the trace at the end of a stream
  function automatic void bt_finish();
    bt_live = 1'b0;
    forever begin
      bt_peek();
      if (bt_kind == 8'd0) return;
      if (bt_kind == "#") begin
        bt_job = bt_a;
        bt_seg = -1;
      end else if (bt_kind == "S") begin
        bt_seg = bt_a;
      end else begin
        bt_skipped();
      end
      bt_held = 1'b0;
    end
  endfunction

  // The engine fired past the model's last bin of the segment
  function automatic void bt_overrun();
    if (bt_over.exists(bt_seg_job)) bt_over[bt_seg_job]++;
    else bt_over[bt_seg_job] = 1;
    bt_live = 1'b0;
  endfunction

  // Follow one operation that fired in S2
  function automatic void bt_follow(input logic [`NEL_OP_W-1:0] op, input int ctx, input bit bin,
                                    input logic [3:0] bits, input int used, input int raw,
                                    input bit align);
    bit start;
    if (!bt_live || (op == `NEL_OP_NONE)) return;
    bt_ops++;
    bt_total_ops++;
    bt_peek();
    if (bt_segment_over()) begin
      if ((op != `NEL_OP_DEP_SAVE) && (op != `NEL_OP_WPP_SAVE)) bt_overrun();
      return;
    end
    if (bt_kind == "?") begin
      bt_differs("unknown trace line");
      return;
    end
    if (op == `NEL_OP_BYP) begin
      start = 1'b0;
      if (bt_kind == "L") begin
        if (bt_in_group) begin
          bt_differs("alignment inside an aligned group");
          return;
        end
        start = 1'b1;
        if (bt_trace_groups.exists(bt_seg_job)) bt_trace_groups[bt_seg_job]++;
        else bt_trace_groups[bt_seg_job] = 1;
        if ((bt_last_ctx >= `NEL_CTX_GT2) && (bt_last_ctx < `NEL_CTX_CBF_CHROMA4)) begin
          align_cover.sample(eng_align_cover::AFTER_GREATER2);
        end else if ((bt_last_ctx >= `NEL_CTX_GT1) && (bt_last_ctx < `NEL_CTX_GT2)) begin
          align_cover.sample(eng_align_cover::AFTER_GREATER1);
        end
        if (rp_phase == 2) rp_group_start(1'b1);
        else bt_differs("alignment after no greater-1 or greater-2 flag");
        bt_held = 1'b0;
        bt_peek();
        bt_in_group = 1'b1;
      end
      if (align != bt_in_group) begin
        bt_differs($sformatf("BYP of %0d bins with align %0d, %s", used, align,
                             bt_in_group ? "the trace aligns this group" : "the trace has no alignment here"));
        return;
      end
      for (int i = 0; i < used; i++) begin
        bt_peek();
        if (bt_segment_over()) begin
          bt_overrun();
          return;
        end
        if ((bt_kind != "B") || (bt_a != int'(bits[3-i]))) begin
          bt_differs($sformatf("BYP bin %0d of %0d is %0d", i + 1, used, bits[3-i]));
          return;
        end
        rp_bypass(bt_a);
        bt_held = 1'b0;
      end
      if (start && (used == 4)) align_cover.sample(eng_align_cover::FOUR_FIRST);
      return;
    end
    case (op)
      `NEL_OP_REG: begin
        if ((bt_kind != "R") || (bt_a != ctx) || (bt_b != int'(bin))) begin
          bt_differs($sformatf("REG of context %0d gives %0d", ctx, bin));
          return;
        end
        rp_regular(bt_a, bt_b);
      end
      `NEL_OP_TRM: begin
        if ((bt_kind != "T") || (bt_a != ctx) || (bt_b != int'(bin))) begin
          bt_differs($sformatf("TRM of kind %0d gives %0d", ctx, bin));
          return;
        end
      end
      `NEL_OP_RAW: begin
        if ((bt_kind != "P") || (bt_a != (ctx % 16) + 1) || (bt_b != raw)) begin
          bt_differs($sformatf("RAW of %0d bits gives %0d", (ctx % 16) + 1, raw));
          return;
        end
      end
      `NEL_OP_INIT, `NEL_OP_AINIT: begin
        if (bt_kind != ((op == `NEL_OP_INIT) ? "I" : "A")) begin
          bt_differs(op_name(op));
          return;
        end
      end
      `NEL_OP_WPP_SAVE, `NEL_OP_WPP_LOAD, `NEL_OP_DEP_SAVE, `NEL_OP_DEP_LOAD: begin
        // A DEP_SAVE that the model does not write is no difference
        if ((bt_kind != "W") || (bt_a != int'(op))) begin
          if (op != `NEL_OP_DEP_SAVE) bt_differs(op_name(op));
          return;
        end
      end
      default: begin
        bt_differs(op_name(op));
        return;
      end
    endcase
    bt_held = 1'b0;
  endfunction

  // Follow the engine's segments and operations, and count its aligned groups per picture
  int abort_cause;
  bit abort_sampled;
  bit cause_new;
  bit abort_last;
  bit core_err_last;

  always @(posedge clk) begin
    if (rst_n && (bt_fd != 0)) begin
      if (u_eng.u_seq.seg_start) begin
        eng_pic = -1;
        foreach (jobs[k]) if (jobs[k].rec_base[AW-1:0] == u_eng.u_seq.cur_base) eng_pic = jobs[k].index;
        check(eng_pic >= 0, $sformatf("segment %0d starts in a picture at %h, which no job has",
                                      u_eng.u_seq.seg_index, u_eng.u_seq.cur_base));
        if (eng_pic >= 0) bt_seek(eng_pic, int'(u_eng.u_seq.seg_index));
        abort_cause = 0;
      end

      // Note what stops the segment, and whether an aligned BYP is in S2 when the error arrives or
      // when the abort does. nel_res raises its error in the cycle in which the failing aligned BYP
      // fires, so S2 holds NONE at the abort that follows.
      cause_new = 1'b0;
      if (abort_cause == 0) begin
        if (u_eng.u_seq.core_err) abort_cause = 3;
        else if (u_eng.u_seq.seg_err || u_eng.u_seq.res_err) abort_cause = 1;
        else if (u_eng.u_seq.by_err || u_eng.u_seq.read_err) abort_cause = 2;
        cause_new = abort_cause != 0;
        abort_sampled = 1'b0;
      end
      if (cause_new || (u_eng.u_bin.abort && !abort_last)) begin
        if ((u_eng.s2_op == `NEL_OP_BYP) && s2_align && !abort_sampled) begin
          if (abort_cause == 1) align_cover.sample(eng_align_cover::ABORT_SEGMENT);
          if (abort_cause == 2) align_cover.sample(eng_align_cover::ABORT_READ);
          abort_sampled = (abort_cause == 1) || (abort_cause == 2);
        end
      end

      // The operation that fails in the core does not fire, but the model writes its line
      if (u_eng.u_bin.core_err && !core_err_last && bt_live) begin
        bt_peek();
        case (u_eng.s2_op)
          `NEL_OP_BYP: if (bt_kind == (s2_align ? "L" : "B")) bt_held = 1'b0;
          `NEL_OP_TRM: if (bt_kind == "T") bt_held = 1'b0;
          `NEL_OP_REG: if (bt_kind == "R") bt_held = 1'b0;
          `NEL_OP_RAW: if (bt_kind == "P") bt_held = 1'b0;
          `NEL_OP_INIT: if (bt_kind == "I") bt_held = 1'b0;
          `NEL_OP_AINIT: if (bt_kind == "A") bt_held = 1'b0;
          default: ;
        endcase
      end

      // ALIGN_OFFSET comes from an aligned BYP that does not fire
      if (u_eng.u_bin.core_err && (u_eng.u_bin.core_err_code == `NEL_ERR_ALIGN_OFFSET) && !core_err_last) begin
        align_cover.sample(eng_align_cover::OFFSET);
        check((u_eng.s2_op == `NEL_OP_BYP) && s2_align && !u_eng.s2_fire, $sformatf(
              "ALIGN_OFFSET with %s in S2, align %0d, fire %0d", op_name(u_eng.s2_op), s2_align,
              u_eng.s2_fire));
      end

      if (u_eng.s2_fire && (u_eng.s2_op != `NEL_OP_NONE)) begin
        if ((u_eng.s2_op == `NEL_OP_BYP) && s2_align && !eng_in_group && (eng_pic >= 0)) begin
          if (eng_groups.exists(eng_pic)) eng_groups[eng_pic]++;
          else eng_groups[eng_pic] = 1;
        end
        eng_in_group = (u_eng.s2_op == `NEL_OP_BYP) && s2_align;
        bt_follow(u_eng.s2_op, int'(u_eng.u_bin.s2_ctx_reg), u_eng.s2_bin, u_eng.s2_byp_bits,
                  int'(u_eng.byp_used), int'(u_eng.s2_raw), s2_align);
      end
    end
    abort_last  = rst_n && u_eng.u_bin.abort;
    core_err_last = rst_n && u_eng.u_bin.core_err;
    if (!rst_n || u_eng.u_bin.abort) eng_in_group = 1'b0;
  end

  // Record type and CTU of a word index in a word list
  function automatic string word_place(ref longint unsigned words[$], input int index);
    int at = 0;
    longint unsigned head;
    while (at < words.size()) begin
      head = words[at];
      if (index <= at + int'(head[19:8])) begin
        return $sformatf("record type %02h word %0d (CTU field %0d)", head[7:0], index - at,
                         head[37:20]);
      end
      at += int'(head[19:8]) + 1;
    end
    return "past the end";
  endfunction

  // Dump a word list for a diff
  task automatic dump_words(input string path, ref longint unsigned words[$]);
    int fd = $fopen(path, "w");
    if (fd == 0) return;
    foreach (words[i]) $fdisplay(fd, "%016h", words[i]);
    $fclose(fd);
  endtask

  eng_read_stop_cover read_stop_cover;

  // Transform-skip cover points, from the header section given to the engine and its CTU records.
  // The object is made at the start, so a run that meets no tool still reports its bins unhit.
  nel_ts_cov_pkg::nel_ts_cover ts_cover = new();

  function automatic void sample_ts(eng_job job);
    logic [63:0] words[$];
    foreach (job.hdr_words[w]) words.push_back(job.hdr_words[w]);
    if (!nel_ts_cov_pkg::nel_ts_cover::wants(words)) return;
    foreach (job.got_words[w]) words.push_back(job.got_words[w]);
    ts_cover.sample_job(words);
  endfunction
  int read_stop_placements;
  int read_stop_failures;
  int read_stop_at_close;

  // Judge a segment stopped by a bitstream read error against the model (nel_record_pkg)
  task automatic check_read_stop(eng_job job, input string tag);
    nel_record_pkg::stop_got.delete();
    nel_record_pkg::stop_exp.delete();
    foreach (job.got_words[w]) nel_record_pkg::stop_got.push_back(job.got_words[w]);
    foreach (job.exp_words[w]) nel_record_pkg::stop_exp.push_back(job.exp_words[w]);
    nel_record_pkg::stop_dates = job.exp_dates;
    nel_record_pkg::stop_judge(tag, longint'(job.got_bins));
    foreach (nel_record_pkg::stop_oks[v])
      check(nel_record_pkg::stop_oks[v], nel_record_pkg::stop_whats[v]);
    if (!nel_record_pkg::stop_judged) return;

    // Decoding was over before the error arrived: the model's records and bins
    if (!nel_record_pkg::stop_stopped) begin
      int first = -1;
      for (int w = 0; w < job.exp_words.size(); w++) begin
        longint unsigned expected = job.exp_words[w];
        if ((w == job.exp_words.size() - 1) && (expected[7:0] == `NEL_REC_PICTURE_END))
          expected[27:20] = `NEL_ERR_AXI_READ;
        if ((first < 0) && ((w >= job.got_words.size()) || (job.got_words[w] != expected))) first = w;
      end
      $display("%s: bitstream read error after the last segment, %0d bins, model %0d", tag,
               job.got_bins, job.exp_bins);
      check((first < 0) && (job.got_words.size() == job.exp_words.size()), $sformatf(
            "%s: no segment stopped, so every record is the model's, first difference at word %0d",
            tag, first));
      check(job.got_bins == job.exp_bins, $sformatf(
            "%s: no segment stopped, bins %0d, model %0d", tag, job.got_bins, job.exp_bins));
      return;
    end
    if (!nel_record_pkg::stop_finished) return;

    // The picture ends with its status
    begin
      int last = 0;
      int at = 0;
      while (at < job.got_words.size()) begin
        last = at;
        at += int'(job.got_words[at][19:8]) + 1;
      end
      check((job.got_words.size() > 0) && (job.got_words[last][7:0] == `NEL_REC_PICTURE_END) &&
            (job.got_words[last][27:20] == `NEL_ERR_AXI_READ), $sformatf(
            "%s: picture end record with status AXI_READ", tag));
    end

    read_stop_placements++;
    if (!nel_record_pkg::stop_in_range()) read_stop_failures++;
    if (nel_record_pkg::stop_at_close()) read_stop_at_close++;
    if (read_stop_cover == null) read_stop_cover = new();
    read_stop_cover.sample(nel_record_pkg::stop_at_close(),
                           (nel_record_pkg::stop_coef_written > 0) &&
                           (nel_record_pkg::stop_counted > nel_record_pkg::stop_lower) &&
                           (nel_record_pkg::stop_counted < nel_record_pkg::stop_upper),
                           (nel_record_pkg::stop_coef_written == 0) &&
                           (nel_record_pkg::stop_counted < nel_record_pkg::stop_upper));
  endtask

  // Whether a read error of the run fell in a picture's access unit or its record buffer
  function automatic bit job_read_hit(eng_job job);
    foreach (bs.err_ranges[e]) begin
      if ((bs.err_ranges[e] >= job.au_lo) && (bs.err_ranges[e] < job.au_hi)) return 1'b1;
    end
    foreach (ds.err_addrs[e]) begin
      if ((ds.err_addrs[e] >= job.rec_base) && (ds.err_addrs[e] < job.rec_base + REC_STRIDE)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Run one stream file through the model and the engine
  task automatic run_stream(input string path, input string name, input string dump_dir,
                            input int ds_err_beat, input int ds_err_len, input int expect_error,
                            input bit damage_first, input int bs_err_beat);
    int fd;
    int value;
    int size = 0;
    int count;
    int skipped = 0;
    longint timeout;
    longint start_busy;
    longint start_bins;
    longint start_cycle;
    longint start_pf;
    longint start_fd;
    longint start_rc;
    longint start_none[8];
    longint start_byp;
    longint start_init;
    longint model_bins = 0;
    longint busy;
    int set;
    string tag;
    string trace_path;
    bit dispatched;
    int trace_groups = 0;
    int aligned_groups = 0;
    int over_ops = 0;

    int read_failed = 0;
    int bs_failed = 0;
    int given_up = 0;
    int pic_first = pic_startup.size();
    int seg_first = seg_startup.size();
    stream_failed = 0;
    ds.err_beat = ds_err_beat;
    ds.err_len = ds_err_len;
    ds.err_count = 0;
    ds.err_times.delete();
    ds.err_addrs.delete();
    ds.err_ranges.delete();
    bs.err_beat = bs_err_beat;
    bs.err_len = 1;
    bs.err_count = 0;
    bs.err_times.delete();
    bs.err_addrs.delete();
    bs.err_ranges.delete();
    fd = $fopen(path, "rb");
    check(fd != 0, $sformatf("%s opens", path));
    if (fd == 0) return;
    mem.clear();
    nelmodel_stream_reset();
    value = $fgetc(fd);
    while (value >= 0) begin
      mem.write(BS_BASE + size, value[7:0]);
      nelmodel_stream_push(value);
      size++;
      value = $fgetc(fd);
    end
    $fclose(fd);
    count = nelmodel_decode(longint'(BS_BASE), MAX_WIDTH, MAX_HEIGHT);
    check(count > 0, $sformatf("%s: model finds access units", name));

    // Place each dispatched picture's header section in its record buffer
    jobs.delete();
    for (int j = 0; j < count; j++) begin
      eng_job job = new();
      int words = nelmodel_job_words(j, 0);
      int error = nelmodel_job_error(j);
      int at = 0;
      if ((words == 0) || ((error >= 8'h11) && (error <= 8'h18))) begin
        skipped++;
        continue;
      end
      job.index = j;
      job.rec_base = REC_BASE + REC_STRIDE * jobs.size();
      job.hdr_len = 8 * words;
      job.exp_error = error;
      if (expect_error >= 0) begin
        check(error == expect_error, $sformatf(
              "%s job %0d: model error %02h, stream built for %02h", name, j, error, expect_error));
      end
      job.exp_err_ctu = 32'(nelmodel_job_err_ctu(j));
      job.exp_bins = nelmodel_job_bins(j);
      job.au_lo = BS_BASE + nelmodel_job_start(j);
      job.au_hi = job.au_lo + nelmodel_job_length(j);
      model_bins += job.exp_bins;
      for (int w = 0; w < words; w++) begin
        longint unsigned word = nelmodel_job_word(j, 0, w);
        mem.write_word(job.rec_base + 8 * w, word);
        job.hdr_words.push_back(word);
        if (w == at) begin
          if (word[7:0] == `NEL_REC_SLICE) job.seg_count++;
          if ((word[7:0] == `NEL_REC_PICTURE) && (w + 2 < words)) begin
            job.bypass_align = nelmodel_job_word(j, 0, w + 2) >> PIC_W2_BYPASS_ALIGN;
          end
          at += int'(word[19:8]) + 1;
        end
      end
      words = nelmodel_job_words(j, 1);
      at = 0;
      for (int w = 0; w < words; w++) begin
        longint unsigned word = nelmodel_job_word(j, 1, w);
        job.exp_words.push_back(word);
        if (w == at) begin
          job.exp_dates.push_back(nelmodel_job_word_bins(j, w));
          at += int'(word[19:8]) + 1;
        end
      end
      jobs.push_back(job);
    end
    $display("%s: %0d bytes, %0d pictures, %0d dispatched, %0d bins in the model", name, size,
             count, jobs.size(), model_bins);

    // Open the model's bin trace, which is written beside the stream
    if ((path.len() > 4) && (path.substr(path.len() - 4, path.len() - 1) == ".bin")) begin
      trace_path = {path.substr(0, path.len() - 5), ".trace"};
    end else begin
      trace_path = {path, ".trace"};
    end
    bt_stream = name;
    bt_line = 0;
    bt_held = 1'b0;
    bt_job = -1;
    bt_seg = -1;
    bt_live = 1'b0;
    bt_seg_job = -1;
    bt_ops = 0;
    bt_in_group = 1'b0;
    bt_last_ctx = -1;
    bt_diff.delete();
    bt_short.delete();
    bt_over.delete();
    bt_trace_groups.delete();
    eng_groups.delete();
    eng_pic = -1;
    eng_in_group = 1'b0;
    rp_phase = 0;
    rp_first = 1'b0;
    rp_open = 1'b0;
    bt_pic_align.delete();
    foreach (jobs[k]) bt_pic_align[jobs[k].index] = jobs[k].bypass_align;
    bt_fd = $fopen(trace_path, "r");
    check(bt_fd != 0, $sformatf("%s: bin trace %s opens", name, trace_path));

    start_busy = count_busy;
    start_bins = count_bins;
    start_pf = count_pf;
    start_fd = count_fd;
    start_rc = count_rc;
    start_none = none_reason;
    start_byp = byp_cycles;
    start_init = init_cycles;
    start_cycle = ds.now;
    open_job = -1;
    close_count = 0;
    done_count = 0;
    timeout = 200000 + 40 * model_bins;
    nel_stall_pkg::clear();

    // Dispatch every picture as soon as the engine takes it
    fork
      begin
        foreach (jobs[k]) begin
          // Dispatch to an idle engine only, so that no pending picture hides the start-up
          while (startup_mode && (done_count < k)) @(posedge clk);
          @(negedge clk);
          disp_valid = 1'b1;
          disp_slot = 5'(k);
          disp_rec_addr = jobs[k].rec_base[AW-1:0];
          disp_rec_size = REC_SIZE;
          disp_hdr_len = jobs[k].hdr_len;
          disp_seg_count = 10'(jobs[k].seg_count);
          @(posedge clk);
          while (!disp_ready) @(posedge clk);
          @(negedge clk);
          disp_valid = 1'b0;
        end
      end
      begin
        longint waited = 0;
        while ((done_count < jobs.size()) && (waited < timeout)) begin
          @(posedge clk);
          waited++;
        end
      end
    join
    repeat (20) @(posedge clk);
    check(done_count == jobs.size(), $sformatf(
          "%s: %0d of %0d pictures complete", name, done_count, jobs.size()));
    check(!eng_busy, $sformatf("%s: engine idle at the end", name));

    // Compare records and completions
    foreach (jobs[k]) begin
      eng_job job = jobs[k];
      int n = (job.got_words.size() < job.exp_words.size()) ? job.got_words.size() :
          job.exp_words.size();
      int first = -1;
      bit hit;
      bit read_first;
      longint err_time;
      longint unsigned err_addr;
      longint distance;
      string order;
      tag = $sformatf("%s job %0d", name, job.index);
      for (int w = 0; w < n; w++) begin
        if (job.got_words[w] != job.exp_words[w]) begin
          first = w;
          break;
        end
      end
      if ((first < 0) && (job.got_words.size() != job.exp_words.size())) first = n;

      // A bitstream read error in the picture's access unit stops its decoding
      hit = 0;
      foreach (bs.err_ranges[e]) begin
        if ((bs.err_ranges[e] >= job.au_lo) && (bs.err_ranges[e] < job.au_hi)) hit = 1;
      end
      if (hit) begin
        bs_failed++;
        check(job.exp_error == 0, $sformatf("%s: stream for bitstream read errors decodes cleanly",
                                            tag));
        check(job.opened && job.closed && job.done, $sformatf("%s: opened, closed and completed",
                                                              tag));
        check(job.got_error == `NEL_ERR_AXI_READ, $sformatf(
              "%s: error %02h after a bitstream read error", tag, job.got_error));
        check(job.got_err_ctu == 32'hFFFFFFFF, $sformatf(
              "%s: error CTU %h after a bitstream read error", tag, job.got_err_ctu));
        check_read_stop(job, tag);
        continue;
      end

      // A descriptor read error marks the picture AXI_READ unless an error came before it
      hit = 0;
      foreach (ds.err_addrs[e]) begin
        if (!hit && (ds.err_addrs[e] >= job.rec_base) && (ds.err_addrs[e] < job.rec_base + REC_STRIDE)) begin
          hit = 1;
          err_time = ds.err_times[e];
          err_addr = ds.err_addrs[e];
        end
      end
      if (hit) begin
        read_failed++;
        // Give the distance from the first segment error, or from the start without one
        if (job.damage_time < 0) begin
          order = "into the run, without";
          distance = err_time - start_cycle;
        end else if (err_time > job.damage_time) begin
          order = "after";
          distance = err_time - job.damage_time;
        end else begin
          order = "before";
          distance = job.damage_time - err_time;
        end
        $display("%s: first read error at header word %0d, %0d cycles %s its first segment error",
                 tag, (err_addr - job.rec_base) / 8, distance, order);
        // A segment error already written out came first, so the read error cannot be the first.
        // Otherwise either can be first, unless the model has no segment error.
        read_first = !((job.exp_error != 0) && (job.damage_time >= 0) &&
                       (job.damage_time < err_time));
        if (damage_first) begin
          check(!read_first, $sformatf(
                "%s: the segment error leaves the engine before the first read error", tag));
        end
        read_first = read_first && ((job.exp_error == 0) || (job.got_error == `NEL_ERR_AXI_READ));
        if (read_first) begin
          job.exp_error   = `NEL_ERR_AXI_READ;
          job.exp_err_ctu = 32'hFFFFFFFF;
        end
        if (read_first && (job.exp_words.size() > 0) &&
            (job.exp_words[$][7:0] == `NEL_REC_PICTURE_END)) begin
          if (job.exp_words[$][27:20] != 8'd0) begin
            $display("%s: picture end status AXI_READ in place of the model's %02h", tag,
                     job.exp_words[$][27:20]);
          end
          job.exp_words[$][27:20] = `NEL_ERR_AXI_READ;
          if ((first == job.exp_words.size() - 1) && (job.got_words[first] == job.exp_words[first])) begin
            first = -1;
          end
        end

        // A picture whose reads are given up ends early with its picture end record
        if ((first >= 0) && (ds_err_len > 3)) begin
          longint unsigned last_word = (job.got_words.size() > 0) ? job.got_words[$] : 0;
          given_up++;
          check(job.opened && job.closed && job.done, $sformatf(
                "%s: opened, closed and completed", tag));
          check(
              (last_word[7:0] == `NEL_REC_PICTURE_END) && (last_word[27:20] == job.exp_error[7:0]),
              $sformatf(
              "%s: picture end status %02h after the read is given up, expected %02h",
              tag,
              last_word[27:20],
              job.exp_error
              ));
          check(job.got_error == job.exp_error, $sformatf(
                "%s: error %02h after the read is given up, expected %02h",
                tag,
                job.got_error,
                job.exp_error
                ));
          check(job.got_err_ctu == job.exp_err_ctu, $sformatf(
                "%s: error CTU %h, expected %h", tag, job.got_err_ctu, job.exp_err_ctu));
          continue;
        end
      end
      check(first < 0, $sformatf(
            "%s: CTU section differs at word %0d of %0d (engine %0d words), %s: engine %h model %h",
            tag,
            first,
            job.exp_words.size(),
            job.got_words.size(),
            word_place(
                job.exp_words, first
            ),
            (first < job.got_words.size()) ? job.got_words[first] : 0,
            (first < job.exp_words.size()) ? job.exp_words[first] : 0
            ));
      if (first < 0) sample_ts(job);
      if ((first >= 0) && (dump_dir != "")) begin
        dump_words($sformatf("%s/%s_job%0d.got", dump_dir, name, job.index), job.got_words);
        dump_words($sformatf("%s/%s_job%0d.exp", dump_dir, name, job.index), job.exp_words);
      end
      check(job.opened && job.closed && job.done, $sformatf("%s: opened, closed and completed", tag
            ));
      check(job.got_error == job.exp_error, $sformatf(
            "%s: error %02h, model %02h", tag, job.got_error, job.exp_error));
      check(job.got_err_ctu == job.exp_err_ctu, $sformatf(
            "%s: error CTU %h, model %h", tag, job.got_err_ctu, job.exp_err_ctu));
      check(job.got_bins == job.exp_bins, $sformatf(
            "%s: bins %0d, model %0d", tag, job.got_bins, job.exp_bins));
    end

    // Judge the bin trace of each picture. Where a read error stops a picture, the engine decodes a
    // prefix of its trace. The engine can fire operations past the model's last bin of a segment that
    // ends in an error, and it counts none of them.
    if (bt_fd != 0) begin
      bt_finish();
      $fclose(bt_fd);
      bt_fd = 0;
      foreach (jobs[k]) begin
        eng_job job = jobs[k];
        bit read_hit = job_read_hit(job);
        int engine = eng_groups.exists(job.index) ? eng_groups[job.index] : 0;
        longint model = nelmodel_job_aligned_groups(job.index);
        tag = $sformatf("%s job %0d", name, job.index);
        if (bt_trace_groups.exists(job.index)) trace_groups += bt_trace_groups[job.index];
        aligned_groups += engine;
        if (bt_over.exists(job.index)) over_ops += bt_over[job.index];
        check(!bt_diff.exists(job.index), $sformatf("%s: bin trace differs at %s", tag,
                                                     bt_diff.exists(job.index) ? bt_diff[job.index] : ""));
        if (read_hit) continue;
        check(!bt_short.exists(job.index), $sformatf("%s: bin trace left at %s", tag,
                                                      bt_short.exists(job.index) ? bt_short[job.index] : ""));
        check(!bt_over.exists(job.index) || (job.exp_error != 0), $sformatf(
              "%s: %0d operations past the end of a segment of a picture without an error", tag,
              bt_over.exists(job.index) ? bt_over[job.index] : 0));
        if (job.exp_error == 0) begin
          check(engine == model, $sformatf("%s: %0d aligned groups, model %0d", tag, engine, model));
        end
      end
      foreach (bt_short[j]) begin
        dispatched = 1'b0;
        foreach (jobs[k]) if (jobs[k].index == j) dispatched = 1'b1;
        check(dispatched, $sformatf("%s job %0d: bins in the trace of a picture not dispatched, %s", name,
                                    j, bt_short[j]));
      end
      $display("%s: bin trace followed over %0d operations, %0d aligned groups in the trace, %0d in the engine, %0d operations past a failing segment's last bin",
               name, bt_ops, trace_groups, aligned_groups, over_ops);
    end

    if (bs_err_beat != 0) begin
      check(bs_failed == 1, $sformatf(
            "%s: one picture takes the bitstream read error on beat %0d, %0d did", name, bs_err_beat,
            bs_failed));
    end
    if (ds_err_beat != 0) begin
      check(read_failed >= 1, $sformatf(
            "%s: %0d pictures take the injected read errors", name, read_failed));
      check((given_up == 1) == (ds_err_len > 3), $sformatf(
            "%s: %0d pictures given up after %0d errors in a row", name, given_up, ds_err_len));
    end

    // Report throughput and stall reasons
    busy = count_busy - start_busy;
    // Hold each stream of a target set to the set's targets
    set  = perf_set(name);
    if (set >= 0) begin
      real rate = (busy > 0) ? real'(count_bins - start_bins) / real'(busy) : 0.0;
      real share = (busy > 0) ? real'(count_pf - start_pf) / real'(busy) : 1.0;
      set_busy[set] += busy;
      set_bins[set] += count_bins - start_bins;
      set_pf[set] += count_pf - start_pf;
      if ((set_streams[set] == 0) || (rate < set_low_rate[set])) set_low_rate[set] = rate;
      if ((set_streams[set] == 0) || (share > set_high_pf[set])) set_high_pf[set] = share;
      set_streams[set]++;
      check(rate >= PERF_MIN_RATE[set], $sformatf(
            "%s: %0.3f bins per busy cycle, target at least %0.1f", name, rate, PERF_MIN_RATE[set]
            ));
      if (PERF_PF_TARGET[set]) begin
        check(share < PERF_MAX_PF_SHARE, $sformatf(
              "%s: prefetch stalls %0.1f%% of busy cycles, target under %0.0f%%",
              name,
              100.0 * share,
              100.0 * PERF_MAX_PF_SHARE
              ));
      end
    end

    $display(
        "perf: %s busy %0d bins %0d bins/cycle %0.3f pf_stall %0d fd_stall %0d rc_stall %0d none: prefetch %0d handoff %0d record %0d idle %0d bypass_cycles %0d init_cycles %0d",
        name, busy, count_bins - start_bins,
        (busy > 0) ? real'(count_bins - start_bins) / real'(busy) : 0.0, count_pf - start_pf,
        count_fd - start_fd, count_rc - start_rc,
        none_reason[`NEL_STALL_PREFETCH] - start_none[`NEL_STALL_PREFETCH],
        none_reason[`NEL_STALL_HANDOFF] - start_none[`NEL_STALL_HANDOFF],
        none_reason[`NEL_STALL_RECORD] - start_none[`NEL_STALL_RECORD],
        none_reason[7] - start_none[7], byp_cycles - start_byp, init_cycles - start_init);

    // Break the prefetch stalls down by syntax point
    check(nel_stall_pkg::stall_total + nel_stall_pkg::open_total == count_pf - start_pf, $sformatf(
          "%s: stall monitor counts %0d stalls, counter %0d",
          name,
          nel_stall_pkg::stall_total + nel_stall_pkg::open_total,
          count_pf - start_pf
          ));
    if (set >= 0) nel_stall_pkg::report(name, busy, STALL_ROWS);
    if (startup_mode) begin
      $display("startup: %s pictures %s", name, startup_text(pic_startup, pic_first));
    end
    $display("startup: %s segments %s", name, startup_text(seg_startup, seg_first));
    $display(
        "stream %s: %s, %0d pictures, %0d skipped by the header path, %0d cycles, %0d descriptor beats",
        name, (stream_failed == 0) ? "passed" : "FAILED", jobs.size(), skipped,
        ds.now - start_cycle, ds.err_count);
  endtask

  initial begin
    string manifest;
    string trace_path;
    string dump_dir = "";
    string line;
    string path;
    string name;
    string option;
    int fd;
    int fields;
    int err_beat;
    int err_len;
    int expect_error;
    int damage_first;
    int beat3;
    int len3;
    int placements;
    int beats;
    int beat;
    int listed[$];
    string run;
    int seed = 1;
    int streams = 0;

    void'($value$plusargs("SEED=%d", seed));
    void'($urandom(seed));
    void'($value$plusargs("DUMP=%s", dump_dir));
    if ($value$plusargs("GAP=%d", bs.gap_pct)) ds.gap_pct = bs.gap_pct;
    if ($value$plusargs("LATENCY=%d", bs.latency_max)) begin
      ds.latency_max = bs.latency_max;
      bs.latency_min = bs.latency_max;
      ds.latency_min = bs.latency_max;
    end
    void'($value$plusargs("RS_READY=%d", rs_ready_pct));
    startup_mode = $test$plusargs("STARTUP");
    trace_fd = 0;
    if ($value$plusargs("BINTRACE=%s", trace_path)) trace_fd = $fopen(trace_path, "w");
    if (!$value$plusargs("MANIFEST=%s", manifest)) begin
      $error("FAIL no +MANIFEST given");
      $display("0 passed, 1 failed");
      $finish;
    end

    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (5) @(posedge clk);

    fd = $fopen(manifest, "r");
    check(fd != 0, $sformatf("manifest %s opens", manifest));
    while ((fd != 0) && ($fgets(
        line, fd
    ) > 0)) begin
      if ((line.len() < 2) || (line.substr(0, 0) == "#")) continue;
      fields = $sscanf(line, "%s %s", name, path);
      // Read the option alone, since Verilator returns -1 when a conversion finds no input
      if ((fields == 2) && ($sscanf(line, "%s %s %s", name, path, option) == 3)) fields = 3;
      if (fields < 2) continue;
      err_beat = 0;
      err_len = 1;
      damage_first = 0;
      expect_error = -1;
      if ((fields == 3) && ($sscanf(option, "dserr=%d:%d", err_beat, err_len) != 2)) begin
        err_beat = 0;
      end
      // A third number marks a run whose segment error is written out before the read error
      if ((fields == 3) && ($sscanf(
              option, "dserr=%d:%d:%d", beat3, len3, damage_first
          ) != 3)) begin
        damage_first = 0;
      end
      if ((fields == 3) && ($sscanf(option, "expect=%h", expect_error) != 1)) begin
        expect_error = -1;
      end
      placements = 0;
      if ((fields == 3) && ($sscanf(option, "bserr=%d", placements) != 1)) placements = 0;
      // Take listed beats in place of drawn ones
      listed.delete();
      if ((fields == 3) && (option.len() > 7) && (option.substr(0, 6) == "bserr=@")) begin
        beat_list(option.substr(7, option.len() - 1), listed);
        placements = listed.size();
      end

      // Bitstream read errors: a clean run counts the beats, then each run fails one of them
      if (placements > 0) begin
        streams++;
        $display("stream %s: %s, clean run before %0d bitstream read errors", name, path, placements);
        run_stream(path, name, dump_dir, 0, 1, -1, 1'b0, 0);
        beats = bs.err_count;
        for (int k = 0; k < placements; k++) begin
          if (listed.size() > 0) begin
            beat = listed[k];
            check((beat >= 1) && (beat <= beats), $sformatf(
                  "%s: listed beat %0d within the %0d beats of the stream", name, beat, beats));
          end else begin
            beat = $urandom_range(beats, 1);
          end
          run = $sformatf("%s_%0d", name, k);
          $display("stream %s: %s, bitstream read error on beat %0d of %0d", run, path, beat, beats);
          run_stream(path, run, dump_dir, 0, 1, -1, 1'b0, beat);
        end
        continue;
      end
      streams++;
      $display("stream %s: %s%s", name, path, (err_beat != 0) ? $sformatf
               (", descriptor read errors on beats %0d to %0d", err_beat, err_beat + err_len - 1)
               : "");
      run_stream(path, name, dump_dir, err_beat, err_len, expect_error, damage_first != 0, 0);
    end
    if (fd != 0) $fclose(fd);
    if (trace_fd != 0) $fclose(trace_fd);
    check(streams > 0, "manifest lists streams");

    // Summarize the default-GOP target sets
    foreach (PERF_SUFFIX[k]) begin
      if (set_streams[k] == 0) continue;
      $display(
          "perf: set *%s, %0d streams, %0.3f bins per busy cycle (lowest stream %0.3f), prefetch stalls %0.1f%% of busy cycles (highest stream %0.1f%%)",
          PERF_SUFFIX[k], set_streams[k], real'(set_bins[k]) / real'(set_busy[k]), set_low_rate[k],
          100.0 * real'(set_pf[k]) / real'(set_busy[k]), 100.0 * set_high_pf[k]);
    end
    $display("%0d streams", streams);
    if (read_stop_placements > 0) begin
      $display(
          "bitstream read errors: %0d segments stopped, %0d at the close of a coefficient record, %0d outside the expected bins",
          read_stop_placements, read_stop_at_close, read_stop_failures);
    end
    if (startup_mode) begin
      $display("startup: dispatch to first bin, pictures %s", startup_text(pic_startup, 0));
    end
    $display("startup: segment record to first bin, segments %s", startup_text(seg_startup, 0));
    if (ts_cover.pictures > 0) $display("transform-skip tools at the ports: %s", ts_cover.summary());
    $display("bypass alignment at S2: %s", align_cover.summary());
    $display("bin trace: %0d operations followed, %0d sign groups read from its residual syntax", bt_total_ops,
             rp_groups);
    check(rp_misses == 0, $sformatf("%0d sign groups differ from the residual syntax of the trace, first at %s",
                                    rp_misses, rp_miss_text));
    check(rp_rule_misses == 0, $sformatf("%0d sign groups aligned against the rule, first at %s",
                                         rp_rule_misses, rp_rule_text));
    check(s2_model_misses == 0, $sformatf(
          "%0d cycles in which S2 does not hold the candidate that the testbench selected", s2_model_misses));
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
