// Scheduler proof harness
module nel_sched_formal (
    input logic       clk,
    input logic       rst_n,
    input logic       cmd_try,
    input logic       job_ready,
    input logic       hdr_try,
    input logic       hdr_fail,
    input logic       out0_try,
    input logic       out0_fail,
    input logic [1:0] disp_ready,
    input logic [1:0] eng_try,
    input logic [1:0] eng_fail,
    input logic [1:0] oute_try,
    input logic [1:0] oute_fail,
    input logic       pop_try,
    input logic       track_now
);

  localparam NUM_ENGINES = 2;
  localparam A = 33;
  localparam RING = 32;

  logic cmd_valid;
  logic cmd_ready;
  logic cpl_valid;
  logic [4:0] cpl_slot;
  logic [7:0] cpl_error;
  logic [31:0] cpl_err_ctu;
  logic [3:0] cpl_engine;
  logic [31:0] cpl_bytes;
  logic [31:0] cpl_bins;
  logic [31:0] cpl_cycles;
  logic [31:0] cpl_rec_bytes;
  logic job_valid;
  logic [A-1:0] job_bs_addr;
  logic [31:0] job_bs_len;
  logic [A-1:0] job_rec_addr;
  logic [31:0] job_rec_size;
  logic [4:0] job_slot;
  logic hdr_done_valid;
  logic [NUM_ENGINES-1:0] disp_valid;
  logic [4:0] disp_slot;
  logic [A-1:0] disp_rec_addr;
  logic [31:0] disp_rec_size;
  logic [31:0] disp_hdr_len;
  logic [9:0] disp_seg_count;
  logic [NUM_ENGINES-1:0] eng_done_valid;
  logic [NUM_ENGINES:0] out_done_valid;
  logic [4:0] alloc_ptr;

  nel_sched #(
      .NUM_ENGINES   (NUM_ENGINES),
      .AXI_ADDR_WIDTH(A)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .cmd_valid(cmd_valid),
      .cmd_ready(cmd_ready),
      .cmd_bs_addr('0),
      .cmd_bs_len(32'd0),
      .cmd_rec_addr('0),
      .cmd_rec_size(32'd0),
      .cmd_tag(16'd0),
      .cmd_slot(alloc_ptr),
      .cpl_valid(cpl_valid),
      .cpl_slot(cpl_slot),
      .cpl_error(cpl_error),
      .cpl_err_ctu(cpl_err_ctu),
      .cpl_engine(cpl_engine),
      .cpl_bytes(cpl_bytes),
      .cpl_bins(cpl_bins),
      .cpl_cycles(cpl_cycles),
      .cpl_rec_bytes(cpl_rec_bytes),
      .job_valid(job_valid),
      .job_ready(job_ready),
      .job_bs_addr(job_bs_addr),
      .job_bs_len(job_bs_len),
      .job_rec_addr(job_rec_addr),
      .job_rec_size(job_rec_size),
      .job_slot(job_slot),
      .hdr_done_valid(hdr_done_valid),
      .hdr_done_slot(5'd0),
      .hdr_done_error(hdr_fail ? 8'h11 : 8'h00),
      .hdr_done_bytes(32'd0),
      .hdr_done_hdr_len(32'd0),
      .hdr_done_seg_count(10'd0),
      .disp_valid(disp_valid),
      .disp_ready(disp_ready),
      .disp_slot(disp_slot),
      .disp_rec_addr(disp_rec_addr),
      .disp_rec_size(disp_rec_size),
      .disp_hdr_len(disp_hdr_len),
      .disp_seg_count(disp_seg_count),
      .eng_done_valid(eng_done_valid),
      .eng_done_slot(10'd0),
      .eng_done_error({eng_fail[1] ? 8'h01 : 8'h00, eng_fail[0] ? 8'h01 : 8'h00}),
      .eng_done_err_ctu(64'd0),
      .eng_done_bins(64'd0),
      .eng_done_cycles(64'd0),
      .out_done_valid(out_done_valid),
      .out_done_bytes(96'd0),
      .out_done_error({
        oute_fail[1] ? 8'h21 : 8'h00, oute_fail[0] ? 8'h21 : 8'h00, out0_fail ? 8'h21 : 8'h00
      })
  );

  // Start in reset
  logic init = 1'b1;

  always_ff @(posedge clk) init <= 1'b0;

  always_comb begin
    if (init) assume (!rst_n);
  end

  // Completion ring as the register slave keeps it: slots in order, freed by pops at the head
  logic [4:0] head_ptr;
  logic [5:0] ring_count;
  logic [RING-1:0] allocated;
  logic [RING-1:0] completed;

  assign cmd_valid = rst_n && cmd_try && ring_count != 6'd32;

  wire take = cmd_valid && cmd_ready;
  wire pop = rst_n && pop_try && completed[head_ptr];

  // Header path takes one job at a time, and its writer reports in the same order
  logic hdr_busy;
  logic [5:0] jobs_fired;
  logic [5:0] hdr_reports;
  logic [5:0] out0_reports;
  wire job_fire = job_valid && job_ready;

  always_comb begin
    if (hdr_busy || !rst_n) assume (!job_ready);
  end
  assign hdr_done_valid = rst_n && hdr_busy && hdr_try;
  assign out_done_valid[0] = rst_n && out0_try && out0_reports != jobs_fired;

  // Engines: ready holds until a dispatch is taken, reports follow dispatches in order
  logic [NUM_ENGINES-1:0] ready_held;
  logic [NUM_ENGINES-1:0][5:0] dispatched;
  logic [NUM_ENGINES-1:0][5:0] eng_reports;
  logic [NUM_ENGINES-1:0][5:0] out_reports;
  wire [NUM_ENGINES-1:0] disp_fire = disp_valid & disp_ready;

  genvar e;
  generate
    for (e = 0; e < NUM_ENGINES; e++) begin : g_engine
      always_comb begin
        if (rst_n && ready_held[e]) assume (disp_ready[e]);
      end
      assign eng_done_valid[e]   = rst_n && eng_try[e] && eng_reports[e] != dispatched[e];
      assign out_done_valid[1+e] = rst_n && oute_try[e] && out_reports[e] != dispatched[e];
    end
  endgenerate

  // Jobs taken so far, for the tracked job's place in the header order
  logic [5:0] take_count;

  always_ff @(posedge clk) begin
    if (!rst_n) take_count <= 6'd0;
    else take_count <= take_count + 6'(take);
  end

  // Tracked job and what has been reported for it
  logic trk_live;
  logic [4:0] trk_slot;
  logic [5:0] trk_index;
  logic trk_hdr;
  logic trk_out0;
  logic trk_failed;
  logic trk_disp;
  logic trk_engine;
  logic [5:0] trk_eng_index;
  logic trk_eng;
  logic trk_oute;
  logic trk_done;

  wire trk_start = take && track_now && !trk_live;
  wire trk_cpl = trk_live && cpl_valid && cpl_slot == trk_slot;
  wire [NUM_ENGINES-1:0] trk_disp_fire = {
    disp_fire[1] && disp_slot == trk_slot, disp_fire[0] && disp_slot == trk_slot
  } & {NUM_ENGINES{trk_live && !trk_done}};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alloc_ptr <= 5'd0;
      head_ptr <= 5'd0;
      ring_count <= 6'd0;
      allocated <= '0;
      completed <= '0;
      hdr_busy <= 1'b0;
      jobs_fired <= 6'd0;
      hdr_reports <= 6'd0;
      out0_reports <= 6'd0;
      ready_held <= '0;
      dispatched <= '0;
      eng_reports <= '0;
      out_reports <= '0;
      trk_live <= 1'b0;
    end else begin
      begin
        logic [RING-1:0] allocated_next;
        logic [RING-1:0] completed_next;
        allocated_next = allocated;
        completed_next = completed;
        if (take) allocated_next[alloc_ptr] = 1'b1;
        if (pop) begin
          allocated_next[head_ptr] = 1'b0;
          completed_next[head_ptr] = 1'b0;
        end
        if (cpl_valid) completed_next[cpl_slot] = 1'b1;
        allocated <= allocated_next;
        completed <= completed_next;
      end
      alloc_ptr <= alloc_ptr + 5'(take);
      head_ptr <= head_ptr + 5'(pop);
      ring_count <= ring_count + 6'(take) - 6'(pop);

      hdr_busy <= (hdr_busy && !hdr_done_valid) || job_fire;
      jobs_fired <= jobs_fired + 6'(job_fire);
      hdr_reports <= hdr_reports + 6'(hdr_done_valid);
      out0_reports <= out0_reports + 6'(out_done_valid[0]);
      for (int i = 0; i < NUM_ENGINES; i++) begin
        ready_held[i]  <= disp_ready[i] && !disp_fire[i];
        dispatched[i]  <= dispatched[i] + 6'(disp_fire[i]);
        eng_reports[i] <= eng_reports[i] + 6'(eng_done_valid[i]);
        out_reports[i] <= out_reports[i] + 6'(out_done_valid[1+i]);
      end

      if (trk_start) begin
        trk_live <= 1'b1;
        trk_slot <= alloc_ptr;
        trk_index <= take_count;
        trk_hdr <= 1'b0;
        trk_out0 <= 1'b0;
        trk_failed <= 1'b0;
        trk_disp <= 1'b0;
        trk_eng <= 1'b0;
        trk_oute <= 1'b0;
        trk_done <= 1'b0;
      end else if (trk_live) begin
        if (hdr_done_valid && hdr_reports == trk_index) begin
          trk_hdr <= 1'b1;
          if (hdr_fail) trk_failed <= 1'b1;
        end
        if (out_done_valid[0] && out0_reports == trk_index) begin
          trk_out0 <= 1'b1;
          if (out0_fail) trk_failed <= 1'b1;
        end
        if (trk_disp_fire != 0) begin
          trk_disp <= 1'b1;
          trk_engine <= trk_disp_fire[1];
          trk_eng_index <= dispatched[trk_disp_fire[1]];
        end
        if (trk_disp && eng_done_valid[trk_engine] && eng_reports[trk_engine] == trk_eng_index)
          trk_eng <= 1'b1;
        if (trk_disp && out_done_valid[1+trk_engine] && out_reports[trk_engine] == trk_eng_index)
          trk_oute <= 1'b1;
        if (trk_cpl) trk_done <= 1'b1;
        if (pop && head_ptr == trk_slot && trk_done) trk_live <= 1'b0;
      end
    end
  end

  // A completion lands once, in an allocated slot
  ap_cpl_once :
  assert property (@(posedge clk)
      !rst_n || !cpl_valid || (allocated[cpl_slot] && !completed[cpl_slot]));

  // The tracked job completes after both header reports, and if dispatched, after both engine
  // reports, and a failed header job is never dispatched
  ap_cpl_reports :
  assert property (@(posedge clk)
      !rst_n || !trk_cpl || (trk_hdr && trk_out0 && (trk_failed ? !trk_disp
      : (trk_disp && trk_eng && trk_oute))));
  ap_no_failed_dispatch :
  assert property (@(posedge clk) !rst_n || trk_disp_fire == 0 || (trk_hdr && trk_out0 && !trk_failed));
  ap_dispatch_once :
  assert property (@(posedge clk) !rst_n || trk_disp_fire == 0 || !trk_disp);
  ap_cpl_engine :
  assert property (@(posedge clk)
      !rst_n || !trk_cpl || cpl_engine == (trk_failed ? 4'd15 : {3'd0, trk_engine}));

  // Reachable events, for the cover run
  cp_dispatched_done :
  cover property (@(posedge clk) rst_n && trk_cpl && trk_disp);
  cp_failed_done :
  cover property (@(posedge clk) rst_n && trk_cpl && trk_failed);

  // Dispatch only to an engine that is ready, one engine at a time
  logic [NUM_ENGINES-1:0] disp_valid_was;
  logic [NUM_ENGINES-1:0] disp_ready_was;

  always_ff @(posedge clk) begin
    disp_valid_was <= rst_n ? disp_valid : '0;
    disp_ready_was <= disp_ready;
  end

  ap_dispatch_ready :
  assert property (@(posedge clk) !rst_n || (disp_valid & ~disp_valid_was & ~disp_ready_was) == 0);

  // Completions written for each engine, counted as the scheduler frees its room
  logic [NUM_ENGINES-1:0][5:0] written;

  always_ff @(posedge clk) begin
    for (int i = 0; i < NUM_ENGINES; i++) begin
      if (!rst_n) written[i] <= 6'd0;
      else written[i] <= written[i] + 6'(cpl_valid && cpl_engine == 4'(i));
    end
  end

  // Expected pick: the lowest idle engine that can take a picture, else the lowest one that can
  logic [NUM_ENGINES-1:0] eng_idle;
  logic [NUM_ENGINES-1:0] eng_free;
  logic [NUM_ENGINES-1:0] eng_idle_free;
  logic [NUM_ENGINES-1:0] pick;
  logic [NUM_ENGINES-1:0] pick_was;
  logic [NUM_ENGINES-1:0] free_busy_was;

  always_comb begin
    for (int i = 0; i < NUM_ENGINES; i++) begin
      eng_idle[i] = dispatched[i] == eng_reports[i];
      eng_free[i] = disp_ready[i] &&
          (6'(dispatched[i] - written[i] - 6'(cpl_valid && cpl_engine == 4'(i))) < 6'd4);
    end
    eng_idle_free = eng_idle & eng_free;
    pick = (eng_idle_free != 0) ? (eng_idle_free & -eng_idle_free) : (eng_free & -eng_free);
  end

  always_ff @(posedge clk) begin
    pick_was <= pick;
    free_busy_was <= eng_free & ~eng_idle;
  end

  ap_dispatch_pick :
  assert property (@(posedge clk)
      !rst_n || (disp_valid & ~disp_valid_was) == 0 || disp_valid == pick_was);

  cp_idle_over_busy :
  cover property (@(posedge clk) rst_n && disp_valid[1] && !disp_valid_was[1] && free_busy_was[0]);
  ap_dispatch_onehot :
  assert property (@(posedge clk) !rst_n || (disp_valid & (disp_valid - 1'b1)) == 0);

endmodule
