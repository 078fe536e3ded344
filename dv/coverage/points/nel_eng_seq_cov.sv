// Engine sequencer cover points

module nel_eng_seq_cov (
    input logic       clk,
    input logic       rst_n,
    input logic       disp_valid,
    input logic       disp_ready,
    input logic       cur_valid,
    input logic       nxt_valid,
    input logic       seg_start,
    input logic       seg_err,
    input logic       seg_end,
    input logic       read_err,
    input logic       pic_fail,
    input logic       abort,
    input logic       by_err,
    input logic       stop,
    input logic       bs_rq_valid,
    input logic       bs_rq_ready,
    input logic       bs_fl_req,
    input logic       eng_done_valid,
    input logic [7:0] eng_done_error
);

  // Pending picture queued behind the current one
  c_pending_picture :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) cur_valid && nxt_valid);

  c_dispatch_refused :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) disp_valid && !disp_ready);

  // Segment errors, aborts and read errors
  c_segment_error :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) seg_err);

  c_abort :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) $past(rst_n) && $rose(abort));

  c_read_error :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) read_err);

  c_feed_error :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) by_err);

  // Read stop, and one that waits for an owner past its first cycle
  c_read_stop :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) $past(rst_n) && $rose(stop));

  c_read_stop_wait :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) stop ##1 stop);

  c_picture_failed :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) pic_fail);

  // Resume after an abort
  c_abort_end :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) $past(rst_n) && $fell(abort));

  // A flush while a range is still on offer, which repeats the flush once it is taken
  c_flush_on_offer :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) bs_fl_req && bs_rq_valid && !bs_rq_ready);

  c_picture_error :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) eng_done_valid && eng_done_error != 8'd0);

endmodule

bind nel_eng_seq nel_eng_seq_cov u_nel_eng_seq_cov (.*);
