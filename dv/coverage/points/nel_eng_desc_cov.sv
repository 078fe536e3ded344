// Engine descriptor reader cover points

module nel_eng_desc_cov (
    input logic       clk,
    input logic       rst_n,
    input logic [2:0] state_reg,
    input logic [2:0] phase_reg,
    input logic       for_next_reg,
    input logic       cur_fail_reg,
    input logic       nxt_fail_reg,
    input logic       restart_reg,
    input logic       drain_reg,
    input logic       ep_s_ready,
    input logic       peek_reg,
    input logic       skip_head_reg,
    input logic       ds_rd_valid,
    input logic       ds_rd_err
);

  localparam logic [2:0] DR_DATA = 3'd2;
  localparam logic [2:0] DR_RETRY = 3'd3;
  localparam logic [2:0] DR_FLUSH = 3'd5;
  localparam logic [2:0] PH_PIC = 3'd0;
  localparam logic [2:0] PH_HEAD = 3'd2;
  localparam logic [2:0] PH_ENTRY = 3'd3;
  localparam logic [2:0] PH_SKIP = 3'd4;

  // Read errors in each parse phase, for the current and the pending picture
  c_error_picture :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      (state_reg == DR_DATA) && ds_rd_valid && ds_rd_err && (phase_reg == PH_PIC));

  c_error_head :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      (state_reg == DR_DATA) && ds_rd_valid && ds_rd_err && (phase_reg == PH_HEAD));

  c_error_entry :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      (state_reg == DR_DATA) && ds_rd_valid && ds_rd_err && (phase_reg == PH_ENTRY));

  c_error_skip :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      (state_reg == DR_DATA) && ds_rd_valid && ds_rd_err && (phase_reg == PH_SKIP));

  c_error_pending :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      (state_reg == DR_DATA) && ds_rd_valid && ds_rd_err && for_next_reg);

  c_retry :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) state_reg == DR_RETRY);

  // Pictures given up, and their entry points drained
  c_given_up :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) $past(rst_n) && $rose(cur_fail_reg));

  c_pending_given_up :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) $past(rst_n) && $rose(nxt_fail_reg));

  c_drain :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) drain_reg);

  // Restart after a picture with no pending one
  c_restart :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) restart_reg && (state_reg == DR_DATA));

  // Entry-point queue full, and the next head read ahead of many entry points
  c_entry_full :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) (phase_reg == PH_ENTRY) && !ep_s_ready);

  c_peek :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) peek_reg && (state_reg == DR_DATA));

  c_peek_pending :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) peek_reg && for_next_reg && (state_reg == DR_DATA));

  c_rewind :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) skip_head_reg && (state_reg == DR_FLUSH));

  c_skip_head :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) skip_head_reg && (phase_reg == PH_HEAD));

endmodule

bind nel_eng_desc nel_eng_desc_cov u_nel_eng_desc_cov (
    .clk            (clk),
    .rst_n          (rst_n),
    .state_reg      (state_reg),
    .phase_reg      (phase_reg),
    .for_next_reg   (for_next_reg),
    .cur_fail_reg   (cur_fail_reg),
    .nxt_fail_reg   (nxt_fail_reg),
    .restart_reg    (restart_reg),
    .drain_reg      (drain_reg),
    .ep_s_ready     (ep_s_ready),
    .peek_reg       (peek_reg),
    .skip_head_reg  (skip_head_reg),
    .ds_rd_valid    (ds_rd_valid),
    .ds_rd_err      (ds_rd_err)
);
