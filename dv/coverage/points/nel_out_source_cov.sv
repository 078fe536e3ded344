// Record source cover points
`include "nel_defs.vh"

module nel_out_source_cov (
    input logic       clk,
    input logic       rst_n,
    input logic       rs_valid,
    input logic       rs_ready,
    input logic       rs_stall,
    input logic       done_valid,
    input logic [7:0] done_error,
    input logic       b_valid,
    input logic       b_err
);

  // Source held back, then a job that ends cleanly and with each error
  c_source_stall :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) rs_valid && !rs_ready);

  c_done_clean :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) done_valid && done_error == `NEL_ERR_NONE);

  c_done_write_error :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) done_valid && done_error == `NEL_ERR_AXI_WRITE);

  c_done_overflow :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      done_valid && done_error == `NEL_ERR_REC_OVERFLOW);

  c_write_error_response :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) b_valid && b_err);

  c_stall_flag :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) rs_stall);

endmodule

bind nel_out_source nel_out_source_cov u_nel_out_source_cov (.*);
