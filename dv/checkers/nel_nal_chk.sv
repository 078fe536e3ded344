// NAL parser checkers

module nel_nal_chk #(
    parameter int AXI_ADDR_WIDTH = 40
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      start,
    input logic                      rd_valid,
    input logic                      rd_ready,
    input logic                      nu_valid,
    input logic                      nu_ready,
    input logic [               5:0] nu_type,
    input logic [               5:0] nu_layer_id,
    input logic [               2:0] nu_tid,
    input logic [AXI_ADDR_WIDTH-1:0] nu_addr,
    input logic                      nu_end_valid,
    input logic [AXI_ADDR_WIDTH-1:0] nu_end,
    input logic                      win_valid,
    input logic [               2:0] win_count,
    input logic                      win_end,
    input logic                      au_done,
    input logic                      data_push,
    input logic                      data_s_ready,
    input logic                      event_push,
    input logic                      event_s_ready
);

  logic past_valid = 1'b0;

  always @(posedge clk) past_valid <= 1'b1;

  // Disable on the sampled rst_n. It is released at a clock edge, and disable iff reads current
  // values, so the last reset edge would otherwise start attempts on values sampled in reset.

  // Unit offer held until taken, with a stable payload
  a_nu_hold :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      nu_valid && !nu_ready && !start |=> nu_valid);

  a_nu_stable :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      nu_valid && !nu_ready && !start |=> $stable(
      nu_type
  ) && $stable(
      nu_layer_id
  ) && $stable(
      nu_tid
  ) && $stable(
      nu_addr
  ));

  // A known end never changes before the next unit is taken
  a_end_stable :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      nu_end_valid && !(nu_valid && nu_ready) && !start |=>
      nu_end_valid && $stable(
      nu_end
  ));

  // Window bounds
  a_window_count :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      win_valid |-> (win_count >= 3'd1) && (win_count <= 3'd4));

  // No unit and no window once the access unit is done
  a_done_quiet :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      au_done |-> !nu_valid && !win_valid);

  // Nothing enters the parser in reset
  a_reset_quiet :
  assert property (@(posedge clk) past_valid && !$past(
      rst_n
  ) |-> !rd_ready && !nu_valid && !win_valid);

  // A refused push to a lookahead buffer is offered again
  a_data_retry :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      data_push && !data_s_ready && !start |=> data_push);

  a_event_retry :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      event_push && !event_s_ready && !start |=> event_push);

endmodule

module nel_nal_read_chk (
    input logic       clk,
    input logic       rst_n,
    input logic [3:0] queue_count_reg
);

  // RBSP queue bound
  a_queue_bound :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) queue_count_reg <= 4'd8);

endmodule

module nel_nal_feed_chk #(
    parameter int AXI_ADDR_WIDTH = 40
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      flush,
    input logic                      drop,
    input logic                      sub_valid,
    input logic                      sub_ready,
    input logic                      by_valid,
    input logic                      by_ready,
    input logic [               7:0] by_data,
    input logic                      by_sub_last,
    input logic                      by_seg_last,
    input logic                      by_err,
    input logic                      seg_open_reg,
    input logic [               1:0] sub_valid_reg,
    input logic [AXI_ADDR_WIDTH-1:0] raw_reg,
    input logic [AXI_ADDR_WIDTH-1:0] cur_end
);

  logic past_valid = 1'b0;

  always @(posedge clk) past_valid <= 1'b1;

  // Byte output held with a stable payload
  a_by_hold :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      by_valid && !by_ready && !flush && !drop |=>
      by_valid && $stable(
      by_data
  ) && $stable(
      by_sub_last
  ) && $stable(
      by_seg_last
  ));

  // A segment's last byte is also its substream's last
  a_seg_last :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      by_valid && by_seg_last |-> by_sub_last);

  // The raw position never passes the substream end
  a_raw_bound :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      seg_open_reg && sub_valid_reg[0] |-> raw_reg <= cur_end);

  // A read error waits until the consumer has taken every byte before a substream end
  a_err_order :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      by_err |-> !(by_valid && by_sub_last));

  // A read error stays raised until the flush
  a_err_held :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) by_err && !flush |=> by_err);

  // Flush leaves nothing to deliver
  a_flush_empty :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      flush |=> !by_valid && !sub_valid_reg[0]);

  a_reset_quiet :
  assert property (@(posedge clk) past_valid && !$past(rst_n) |-> !by_valid && !by_err);

endmodule

bind nel_nal nel_nal_chk #(
    .AXI_ADDR_WIDTH(AXI_ADDR_WIDTH)
) u_nel_nal_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .start        (start),
    .rd_valid     (rd_valid),
    .rd_ready     (rd_ready),
    .nu_valid     (nu_valid),
    .nu_ready     (nu_ready),
    .nu_type      (nu_type),
    .nu_layer_id  (nu_layer_id),
    .nu_tid       (nu_tid),
    .nu_addr      (nu_addr),
    .nu_end_valid (nu_end_valid),
    .nu_end       (nu_end),
    .win_valid    (win_valid),
    .win_count    (win_count),
    .win_end      (win_end),
    .au_done      (au_done),
    .data_push    (data_push),
    .data_s_ready (data_s_ready),
    .event_push   (event_push),
    .event_s_ready(event_s_ready)
);

bind nel_nal_read nel_nal_read_chk u_nel_nal_read_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .queue_count_reg(queue_count_reg)
);

bind nel_nal_feed nel_nal_feed_chk #(
    .AXI_ADDR_WIDTH(AXI_ADDR_WIDTH)
) u_nel_nal_feed_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .flush        (flush),
    .drop         (drop),
    .sub_valid    (sub_valid),
    .sub_ready    (sub_ready),
    .by_valid     (by_valid),
    .by_ready     (by_ready),
    .by_data      (by_data),
    .by_sub_last  (by_sub_last),
    .by_seg_last  (by_seg_last),
    .by_err       (by_err),
    .seg_open_reg (seg_open_reg),
    .sub_valid_reg(sub_valid_reg),
    .raw_reg      (raw_reg),
    .cur_end      (cur_end)
);
