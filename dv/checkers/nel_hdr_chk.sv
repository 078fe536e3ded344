// Header path checkers

module nel_hdr_chk #(
    parameter int AXI_ADDR_WIDTH = 40,
    parameter int NUM_SPS = 16,
    parameter int NUM_PPS = 64
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      job_valid,
    input logic                      job_ready,
    input logic                      hdr_done_valid,
    input logic                      hdr_busy,
    input logic                      rq_valid,
    input logic                      rq_ready,
    input logic [AXI_ADDR_WIDTH-1:0] rq_addr,
    input logic [              31:0] rq_len,
    input logic                      nal_start,
    input logic                      nu_valid,
    input logic                      nu_ready,
    input logic                      win_valid,
    input logic [               2:0] win_count,
    input logic [               2:0] win_take,
    input logic                      skip,
    input logic                      rs_valid,
    input logic                      rs_ready,
    input logic [               1:0] rs_kind,
    input logic [              63:0] rs_data,
    input logic                      rs_last,
    input logic [              11:0] el_owners,
    input logic                      el_done,
    input logic                      el_fail,
    input logic                      el_trunc,
    input logic [               6:0] bcnt,
    input logic [               5:0] lz,
    input logic [              31:0] head,
    input logic                      rec_wr_pending,
    input logic                      rec_rd,
    input logic                      sps_busy,
    input logic                      pps_busy,
    input logic                      scl_busy,
    input logic                      rps_busy,
    input logic                      vui_busy,
    input logic                      pwt_busy,
    input logic                      lt_busy,
    input logic [               4:0] state_reg,
    input logic [              12:0] entry_limit,
    input logic [     3*NUM_SPS-1:0] sps_status,
    input logic [     3*NUM_PPS-1:0] pps_status,
    input logic                      sps_id_valid,
    input logic [               3:0] sps_id,
    input logic                      pps_id_valid,
    input logic [               5:0] pps_id
);

  localparam logic [1:0] RK_WORD = 2'd0;
  localparam logic [1:0] RK_OPEN = 2'd1;
  localparam logic [1:0] RK_CLOSE = 2'd2;

  int jobs_open;
  bit section_open;

  always @(posedge clk) begin
    if (!rst_n) begin
      jobs_open    <= 0;
      section_open <= 1'b0;
    end else begin
      jobs_open <= jobs_open + int'(job_valid && job_ready) - int'(hdr_done_valid);
      if (rs_valid && rs_ready && rs_kind == RK_OPEN) section_open <= 1'b1;
      if (rs_valid && rs_ready && rs_kind == RK_CLOSE) section_open <= 1'b0;
    end
  end

  // Nothing is offered or accepted once reset has been sampled. The flag starts clear, so that a
  // random initial value in a two-state run is not taken for a sampled reset.
  logic reset_seen = 1'b0;
  always @(posedge clk) reset_seen <= !rst_n;

  a_reset_quiet :
  assert property (@(posedge clk) reset_seen && !rst_n |->
      !job_ready && !hdr_done_valid && !rq_valid && !nal_start && !nu_ready && win_take == 3'd0 && !skip && !rs_valid);

  // Disable on the sampled rst_n. It is released at a clock edge, and disable iff reads current
  // values, so the last reset edge would otherwise start attempts on values sampled in reset.
  // A check that reads the edge before also requires $past(rst_n), because the value sampled at
  // a reset edge is the one from before reset.

  // Record stream handshake
  a_rs_hold :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      rs_valid && !rs_ready |=> rs_valid);

  a_rs_stable :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) rs_valid && !rs_ready |=> $stable(
      rs_kind
  ) && $stable(
      rs_data
  ) && $stable(
      rs_last
  ));

  // Fetch request handshake
  a_rq_hold :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      rq_valid && !rq_ready |=> rq_valid);

  a_rq_stable :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) rq_valid && !rq_ready |=> $stable(
      rq_addr
  ) && $stable(
      rq_len
  ));

  // One job at a time, one completion each
  a_one_job :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) job_ready |-> jobs_open == 0);

  a_done_once :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) hdr_done_valid |-> jobs_open == 1);

  a_busy :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) jobs_open != 0 |-> hdr_busy);

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      hdr_done_valid |=> !hdr_done_valid);

  // Header section framing
  a_open_once :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      rs_valid && rs_kind == RK_OPEN |-> !section_open);

  a_words_inside :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      rs_valid && rs_kind == RK_WORD |-> section_open);

  a_done_after_close :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      hdr_done_valid |-> rs_valid && rs_ready && rs_kind == RK_CLOSE);

  a_no_drop :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) rs_valid |-> rs_kind != 2'd3);

  // Slice segment records of the section
  localparam logic [7:0] REC_SLICE = 8'd4;

  logic [11:0] words_left;
  logic indep_good;
  wire rs_word = rs_valid && rs_ready && rs_kind == RK_WORD;
  wire slice_head = rs_word && words_left == 12'd0 && rs_data[7:0] == REC_SLICE;

  // Count each record's words from its length. A bad record whose header failed before
  // dependent_slice_segment_flag has the flag clear, and it counts as independent, as in the header path.
  always @(posedge clk) begin
    if (!rst_n || (rs_valid && rs_ready && rs_kind == RK_OPEN)) begin
      words_left <= 12'd0;
      indep_good <= 1'b0;
    end else if (rs_word) begin
      words_left <= (words_left == 12'd0) ? rs_data[19:8] : words_left - 12'd1;
      if (slice_head && !rs_data[38]) indep_good <= !rs_data[63];
    end
  end

  // A dependent segment after a bad independent one, or after none, is marked bad
  a_dependent_bad :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      slice_head && rs_data[38] |-> rs_data[63] || indep_good);

  // Element bus: one owner, one element per cycle
  a_one_owner :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) $onehot0(el_owners));

  a_element_outcome :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      $onehot0({el_done, el_fail, el_trunc}));

  a_element_owned :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) el_done |-> el_owners != 12'd0);

  a_bit_count :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) bcnt <= 7'd96);

  // The registered zero count always describes the buffer head
  function automatic logic [5:0] leading_zeros(logic [31:0] word);
    leading_zeros = 6'd32;
    for (int i = 0; i < 32; i++) begin
      if (word[i]) leading_zeros = 6'(31 - i);
    end
  endfunction

  a_zero_count :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) lz == leading_zeros(head));

  // The record writer never reads the staging RAM under a pending write
  a_staging_port :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) !(rec_wr_pending && rec_rd));

  // Helpers run only under their callers
  a_scl_caller :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) scl_busy |-> sps_busy || pps_busy);

  a_vui_caller :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) vui_busy |-> sps_busy);

  a_param_alone :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) !(sps_busy && pps_busy));

  a_lt_caller :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      lt_busy |-> !rps_busy && !pwt_busy);

  a_rps_pwt :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) !(rps_busy && pwt_busy));

  // Window and unit control
  a_take_bound :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      win_take <= (win_valid ? win_count : 3'd0));

  a_skip_pulse :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) skip |=> !skip);

  a_skip_alone :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) skip |-> !(nu_valid && nu_ready));

  a_nu_idle :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) nu_ready |-> nu_valid);

  a_start_once :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) nal_start |=> !nal_start);

  // A slot status changes only in the slot whose id its parser has decoded
  function automatic logic [3*NUM_SPS-1:0] sps_slot(logic [3:0] id);
    sps_slot = '0;
    sps_slot[3*id+:3] = 3'b111;
  endfunction

  function automatic logic [3*NUM_PPS-1:0] pps_slot(logic [5:0] id);
    pps_slot = '0;
    pps_slot[3*id+:3] = 3'b111;
  endfunction

  a_sps_slot :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      $past(rst_n) && !$stable(sps_status) |->
      $past(sps_id_valid) && ((sps_status ^ $past(sps_status)) & ~sps_slot($past(sps_id))) == '0);

  a_pps_slot :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      $past(rst_n) && !$stable(pps_status) |->
      $past(pps_id_valid) && ((pps_status ^ $past(pps_status)) & ~pps_slot($past(pps_id))) == '0);

  // Entry points of a supported picture fit the 384 staging words
  a_entry_staging :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) entry_limit < 13'd768);

endmodule

bind nel_hdr nel_hdr_chk #(
    .AXI_ADDR_WIDTH(AXI_ADDR_WIDTH),
    .NUM_SPS(NUM_SPS),
    .NUM_PPS(NUM_PPS)
) u_nel_hdr_chk (
    .clk(clk),
    .rst_n(rst_n),
    .job_valid(job_valid),
    .job_ready(job_ready),
    .hdr_done_valid(hdr_done_valid),
    .hdr_busy(hdr_busy),
    .rq_valid(rq_valid),
    .rq_ready(rq_ready),
    .rq_addr(rq_addr),
    .rq_len(rq_len),
    .nal_start(nal_start),
    .nu_valid(nu_valid),
    .nu_ready(nu_ready),
    .win_valid(win_valid),
    .win_count(win_count),
    .win_take(win_take),
    .skip(skip),
    .rs_valid(rs_valid),
    .rs_ready(rs_ready),
    .rs_kind(rs_kind),
    .rs_data(rs_data),
    .rs_last(rs_last),
    .el_owners({
      u_ps.sps_el_valid,
      u_ps.pps_el_valid,
      u_ps.scl_el_valid,
      u_ps.rps_el_valid,
      u_ps.vui_el_valid,
      u_ps.ptl_el_valid,
      u_ps.sps_lt_el_valid,
      u_seg.pwt_el_valid,
      u_seg.sl_el_valid,
      u_seg.tl_el_valid,
      u_seg.entry_el_valid,
      u_seg.lt_el_valid
    }),
    .el_done(el_done),
    .el_fail(el_fail),
    .el_trunc(el_trunc),
    .bcnt(u_bits.bcnt_reg),
    .lz(u_bits.lz_reg),
    .head(u_bits.buf_reg[95:64]),
    .rec_wr_pending(rec_wr_en_reg),
    .rec_rd(wr_rec_ram_en),
    .sps_busy(u_ps.sps_busy),
    .pps_busy(u_ps.pps_busy),
    .scl_busy(u_ps.scl_busy),
    .rps_busy(u_ps.rps_busy),
    .vui_busy(u_ps.vui_busy),
    .pwt_busy(u_seg.pwt_busy),
    .lt_busy(u_seg.lt_busy),
    .state_reg(u_job.state_reg),
    .entry_limit(entry_limit),
    .sps_status(sps_status),
    .pps_status(pps_status),
    .sps_id_valid(u_ps.sps_id_valid),
    .sps_id(u_ps.sps_id),
    .pps_id_valid(u_ps.pps_id_valid),
    .pps_id(u_ps.pps_id)
);

// Parameter-set copies of the picture
module nel_hdr_pic_chk (
    input logic         clk,
    input logic         rst_n,
    input logic [  4:0] state_reg,
    input logic [127:0] sps_reg,
    input logic [127:0] pps_reg
);

  localparam logic [4:0] S_RD_PPS = 5'd1;
  localparam logic [4:0] S_SPS_WAIT = 5'd4;

  // The copies change only while a picture starts, so a parameter set parsed later reaches no record of the picture
  a_pps_held :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      $past(rst_n) && !$stable(pps_reg) |-> $past(state_reg) == S_RD_PPS);

  a_sps_held :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      $past(rst_n) && !$stable(sps_reg) |-> $past(state_reg) == S_SPS_WAIT);

endmodule

bind nel_hdr_pic nel_hdr_pic_chk u_nel_hdr_pic_chk (
    .clk(clk),
    .rst_n(rst_n),
    .state_reg(state_reg),
    .sps_reg(sps_reg),
    .pps_reg(pps_reg)
);
