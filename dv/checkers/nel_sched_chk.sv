// Scheduler checker

module nel_sched_chk #(
    parameter int NUM_ENGINES = 4
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     cmd_valid,
    input logic                     cmd_ready,
    input logic                     job_valid,
    input logic                     job_ready,
    input logic [              4:0] job_slot,
    input logic                     hdr_done_valid,
    input logic [  NUM_ENGINES-1:0] disp_valid,
    input logic [  NUM_ENGINES-1:0] disp_ready,
    input logic [              4:0] disp_slot,
    input logic [  NUM_ENGINES-1:0] eng_done_valid,
    input logic [    NUM_ENGINES:0] out_done_valid,
    input logic                     cpl_valid,
    input logic [              2:0] ready_alloc_reg,
    input logic [              2:0] ready_hdr_reg,
    input logic [              2:0] ready_out_reg,
    input logic [              2:0] ready_head_reg,
    input logic                     disp_load,
    input logic                     head_dispatchable,
    input logic                     undispatched_pop,
    input logic [              4:0] cmd_slot,
    input logic [              4:0] cpl_slot,
    input logic [              7:0] hdr_done_error,
    input logic [8*NUM_ENGINES+7:0] out_done_error,
    input logic [  NUM_ENGINES-1:0] disp_fire,
    input logic [  NUM_ENGINES-1:0] eng_room
);

  // Skip the first edge, whose past is unknown
  logic past_valid = 1'b0;

  always @(posedge clk) past_valid <= 1'b1;

  // Distance of each queue pointer from the head
  logic [2:0] ready_count;
  logic [2:0] hdr_count;
  logic [2:0] out_count;

  assign ready_count = ready_alloc_reg - ready_head_reg;
  assign hdr_count   = ready_hdr_reg - ready_head_reg;
  assign out_count   = ready_out_reg - ready_head_reg;

  // Disable on the sampled rst_n. It is released at a clock edge, and disable iff reads current
  // values, so the last reset edge would otherwise start attempts on values sampled in reset.

  // Handshakes hold
  a_job_stable :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      job_valid && !job_ready |=> job_valid && $stable(
      job_slot
  ));
  a_disp_stable :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      (disp_valid & ~disp_ready) != 0 |=> disp_valid == $past(
      disp_valid
  ) && $stable(
      disp_slot
  ));
  a_disp_onehot :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) $onehot0(disp_valid));
  a_idle_after_reset :
  assert property (@(posedge clk) past_valid && !$past(
      rst_n
  ) |-> !job_valid && disp_valid == 0 && !cpl_valid);

  // Ready-picture queue bounds
  a_ready_bound :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) ready_count <= 3'd4);
  a_hdr_within :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) hdr_count <= ready_count);
  a_out_within :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) out_count <= ready_count);
  a_hdr_report_expected :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      hdr_done_valid |-> hdr_count != ready_count);
  a_out_report_expected :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      out_done_valid[0] |-> out_count != ready_count);

  // No dispatch before both header reports
  a_dispatch_after_header :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      disp_load |-> head_dispatchable && hdr_count != 0 && out_count != 0);
  a_one_head_use :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) !(disp_load && undispatched_pop));

  // Proof properties, mirrored by the proof harness in dv/formal. Each job is followed from its
  // take to its completion through the header, dispatch and engine reports.
  logic [31:0] job_inflight;
  logic [31:0] job_hdr;
  logic [31:0] job_out0;
  logic [31:0] job_failed;
  logic [31:0] job_disp;
  logic [31:0] job_eng;
  logic [31:0] job_oute;
  int hdr_order_q[$];
  int out0_order_q[$];
  int eng_order_q[NUM_ENGINES][$];
  int oute_order_q[NUM_ENGINES][$];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_inflight <= '0;
      hdr_order_q.delete();
      out0_order_q.delete();
      for (int e = 0; e < NUM_ENGINES; e++) begin
        eng_order_q[e].delete();
        oute_order_q[e].delete();
      end
    end else begin
      logic [31:0] inflight_next;
      inflight_next = job_inflight;
      if (hdr_done_valid && hdr_order_q.size() > 0) begin
        job_hdr[hdr_order_q[0]] <= 1'b1;
        if (hdr_done_error != 8'd0) job_failed[hdr_order_q[0]] <= 1'b1;
        void'(hdr_order_q.pop_front());
      end
      if (out_done_valid[0] && out0_order_q.size() > 0) begin
        job_out0[out0_order_q[0]] <= 1'b1;
        if (out_done_error[7:0] != 8'd0) job_failed[out0_order_q[0]] <= 1'b1;
        void'(out0_order_q.pop_front());
      end
      for (int e = 0; e < NUM_ENGINES; e++) begin
        if (eng_done_valid[e] && eng_order_q[e].size() > 0) begin
          job_eng[eng_order_q[e][0]] <= 1'b1;
          void'(eng_order_q[e].pop_front());
        end
        if (out_done_valid[1+e] && oute_order_q[e].size() > 0) begin
          job_oute[oute_order_q[e][0]] <= 1'b1;
          void'(oute_order_q[e].pop_front());
        end
        if (disp_fire[e]) begin
          job_disp[disp_slot] <= 1'b1;
          eng_order_q[e].push_back(int'(disp_slot));
          oute_order_q[e].push_back(int'(disp_slot));
        end
      end
      if (cpl_valid) inflight_next[cpl_slot] = 1'b0;
      if (cmd_valid && cmd_ready) begin
        inflight_next[cmd_slot] = 1'b1;
        job_hdr[cmd_slot] <= 1'b0;
        job_out0[cmd_slot] <= 1'b0;
        job_failed[cmd_slot] <= 1'b0;
        job_disp[cmd_slot] <= 1'b0;
        job_eng[cmd_slot] <= 1'b0;
        job_oute[cmd_slot] <= 1'b0;
        hdr_order_q.push_back(int'(cmd_slot));
        out0_order_q.push_back(int'(cmd_slot));
      end
      job_inflight <= inflight_next;
    end
  end

  // A completion lands once per job, after both header reports, and after both engine reports
  // when the job was dispatched
  logic cpl_reports_ok;
  logic disp_reports_ok;

  always_comb begin
    cpl_reports_ok = job_hdr[cpl_slot] && job_out0[cpl_slot] && (job_failed[cpl_slot] ?
        !job_disp[cpl_slot] : (job_disp[cpl_slot] && job_eng[cpl_slot] && job_oute[cpl_slot]));
    disp_reports_ok = job_hdr[disp_slot] && job_out0[disp_slot] && !job_failed[disp_slot]
        && !job_disp[disp_slot];
  end

  a_take_slot_free :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      cmd_valid && cmd_ready |-> !job_inflight[cmd_slot]);
  a_cpl_once :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      cpl_valid |-> job_inflight[cpl_slot]);
  a_cpl_reports :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) cpl_valid |-> cpl_reports_ok);
  a_dispatch_reports :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      disp_fire != 0 |-> disp_reports_ok);

  // A dispatch is offered only to an engine that was ready when it was chosen
  a_dispatch_ready :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) past_valid && $past(
      rst_n
  ) |-> (disp_valid & ~$past(
      disp_valid
  ) & ~$past(
      disp_ready
  )) == 0);


  // An engine is idle once every picture dispatched to it has reported its end. A new dispatch
  // goes to the lowest idle engine that can take it, else to the lowest engine that can.
  int unsigned eng_open[NUM_ENGINES];
  logic [NUM_ENGINES-1:0] eng_idle_seen;
  logic [NUM_ENGINES-1:0] eng_can_take;
  logic [NUM_ENGINES-1:0] idle_take;
  logic [NUM_ENGINES-1:0] expected_pick;

  always_ff @(posedge clk) begin
    for (int e = 0; e < NUM_ENGINES; e++) begin
      if (!rst_n) eng_open[e] <= 0;
      else eng_open[e] <= eng_open[e] + int'(disp_fire[e]) - int'(eng_done_valid[e]);
    end
  end

  always_comb begin
    for (int e = 0; e < NUM_ENGINES; e++) eng_idle_seen[e] = (eng_open[e] == 0);
    eng_can_take  = disp_ready & eng_room;
    idle_take     = eng_can_take & eng_idle_seen;
    expected_pick = (idle_take != 0) ? (idle_take & -idle_take) : (eng_can_take & -eng_can_take);
  end

  a_dispatch_pick :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) disp_load |=> disp_valid == $past(
      expected_pick
  ));
  a_engine_report_expected :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      (eng_done_valid & eng_idle_seen) == 0);

endmodule

bind nel_sched nel_sched_chk #(.NUM_ENGINES(NUM_ENGINES)) u_nel_sched_chk (.*);
