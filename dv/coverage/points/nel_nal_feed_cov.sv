// Engine byte feed cover points

module nel_nal_feed_cov #(
    parameter AXI_ADDR_WIDTH = 40
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      step,
    input logic                      byte_ep,
    input logic                      next_end,
    input logic [AXI_ADDR_WIDTH-1:0] raw,
    input logic [AXI_ADDR_WIDTH-1:0] sub_start,
    input logic                      sub_open,
    input logic                      by_valid,
    input logic                      by_ready,
    input logic                      by_sub_last,
    input logic                      by_seg_last,
    input logic                      flush
);

  // Remove an emulation-prevention byte in the first two bytes of a substream
  c_epb_substream_start :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      sub_open && step && byte_ep && raw - sub_start < 2);

  // Drop an emulation-prevention byte that ends its substream
  c_epb_substream_end :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) step && byte_ep && next_end);

  c_epb_removed :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) step && byte_ep);

  // Substream end that is not the segment end
  c_substream_last :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      by_valid && by_ready && by_sub_last && !by_seg_last);

  c_segment_last :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) by_valid && by_ready && by_seg_last);

  c_flush_open :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) flush && sub_open);

endmodule

bind nel_nal_feed nel_nal_feed_cov #(
    .AXI_ADDR_WIDTH(AXI_ADDR_WIDTH)
) u_nel_nal_feed_cov (
    .clk        (clk),
    .rst_n      (rst_n),
    .step       (step),
    .byte_ep    (byte0_ep && byte0_ok),
    .next_end   (next_is_end),
    .raw        (raw_reg),
    .sub_start  (sub_start_reg[AXI_ADDR_WIDTH-1:0]),
    .sub_open   (seg_open_reg && sub_valid_reg[0]),
    .by_valid   (by_valid),
    .by_ready   (by_ready),
    .by_sub_last(by_sub_last),
    .by_seg_last(by_seg_last),
    .flush      (flush)
);
