// Scheduler cover points

module nel_sched_cov #(
    parameter NUM_ENGINES = 4
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   cmd_valid,
    input logic                   cmd_ready,
    input logic                   hdr_done_valid,
    input logic [            7:0] hdr_done_error,
    input logic [NUM_ENGINES-1:0] disp_valid,
    input logic [NUM_ENGINES-1:0] disp_ready,
    input logic [NUM_ENGINES-1:0] eng_done_valid,
    input logic [  NUM_ENGINES:0] out_done_valid,
    input logic                   cpl_valid
);

  // Header failure completes without dispatch
  c_header_error :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) hdr_done_valid && hdr_done_error != 8'd0);

  // Header completion while no engine can take a picture
  c_engines_full :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) hdr_done_valid && disp_ready == '0);

  // Two engines report in one cycle
  c_engines_together :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) !$onehot0(eng_done_valid));

  // Engine and writer reports meet
  c_engine_and_writer :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) eng_done_valid != '0 && out_done_valid != '0);

  c_job_waits :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) cmd_valid && !cmd_ready);

  c_completion :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) cpl_valid);

endmodule

bind nel_sched nel_sched_cov #(.NUM_ENGINES(NUM_ENGINES)) u_nel_sched_cov (.*);
