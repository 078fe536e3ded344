// Fetch stream cover points

module nel_fetch_stream_cov #(
    parameter CNT_WIDTH = 3,
    parameter NUM_SLOTS = 4
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 rq_valid,
    input logic                 rq_ready,
    input logic                 head_valid,
    input logic [CNT_WIDTH-1:0] outstanding,
    input logic                 fl_req,
    input logic                 fl_busy,
    input logic                 r_valid,
    input logic                 r_err,
    input logic                 rd_valid,
    input logic                 rd_ready
);

  // Every burst slot outstanding
  c_all_outstanding :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) outstanding == CNT_WIDTH'(NUM_SLOTS));

  // Second range queued behind the first
  c_range_queued :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) rq_valid && rq_ready && head_valid);

  // Flush with bursts in flight, and its end
  c_flush_in_flight :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) fl_req && outstanding != '0);

  c_flush_done :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) $past(rst_n) && $fell(fl_busy));

  // Error response with bursts in flight
  c_error_in_flight :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) r_valid && r_err && outstanding > CNT_WIDTH'(1));

  c_requester_stall :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) rd_valid && !rd_ready);

endmodule

bind nel_fetch_stream nel_fetch_stream_cov #(
    .CNT_WIDTH(CNT_WIDTH),
    .NUM_SLOTS(NUM_SLOTS)
) u_nel_fetch_stream_cov (
    .clk        (clk),
    .rst_n      (rst_n),
    .rq_valid   (rq_valid),
    .rq_ready   (rq_ready),
    .head_valid (head_valid_reg),
    .outstanding(outstanding_reg),
    .fl_req     (fl_req),
    .fl_busy    (fl_busy),
    .r_valid    (r_valid),
    .r_err      (r_err),
    .rd_valid   (rd_valid),
    .rd_ready   (rd_ready)
);
