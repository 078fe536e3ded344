// Register slave cover points

module nel_csr_cov (
    input logic clk,
    input logic rst_n,
    input logic push_req,
    input logic cq_full,
    input logic pop_req,
    input logic head_valid,
    input logic ring_full,
    input logic take,
    input logic cpl_valid,
    input logic irq,
    input logic read_and_write
);

  // Push into a full command queue
  c_push_full :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) push_req && cq_full);

  // Pop of an empty completion ring
  c_pop_empty :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) pop_req && !head_valid);

  // Full ring holds the queue back
  c_ring_full_waiting :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) ring_full && !cq_full && push_req);

  // Push in the cycle a job is taken
  c_push_on_take :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) push_req && take);

  // Pop while another completion lands
  c_pop_on_landing :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) pop_req && head_valid && cpl_valid);

  c_read_with_write :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) read_and_write);

  c_irq :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) $past(rst_n) && $rose(irq));

endmodule

bind nel_csr nel_csr_cov u_nel_csr_cov (
    .clk           (clk),
    .rst_n         (rst_n),
    .push_req      (push_req),
    .cq_full       (cq_full),
    .pop_req       (pop_req),
    .head_valid    (head_valid),
    .ring_full     (ring_full),
    .take          (take),
    .cpl_valid     (cpl_valid),
    .irq           (irq),
    .read_and_write(s_axil_arvalid && s_axil_arready && s_axil_awvalid && s_axil_awready)
);
