// Residual bypass decoder checker
module nel_res_byp_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        rice_persist,
    input logic [ 4:0] signs_reg,
    input logic [ 3:0] sign_bins_reg,
    input logic [ 3:0] rice_reg,
    input logic [14:0] rice_hot_reg,
    input logic        level_valid,
    input logic [ 5:0] level_prefix,
    input logic [ 3:0] level_rice
);

  // Disable on the sampled rst_n. It is released at a clock edge, and disable iff reads current
  // values, so the last reset edge would otherwise start attempts on values sampled in reset.

  // Sign flags match the sign count
  a_sign_flags :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      sign_bins_reg == {signs_reg > 5'd3, signs_reg > 5'd2, signs_reg > 5'd1, signs_reg > 5'd0});

  // One-hot Rice parameter matches the binary one
  a_rice_hot :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      rice_hot_reg == (15'd1 << rice_reg));

  // The Rice parameter stays within 14, and within 4 without persistent Rice adaptation
  a_rice_max :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) rice_reg <= 4'd14);

  a_rice_version1 :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      !rice_persist |-> (rice_reg <= 4'd4));

  // The prefix limit leaves a finished code at most 14 suffix bits, which the accumulator holds
  a_suffix_width :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      level_valid |-> ((level_prefix < 6'd4) || (level_prefix + {2'd0, level_rice} <= 6'd17)));

  // A finished code below four prefix ones keeps its value below 2^16
  a_short_width :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      level_valid && (level_prefix < 6'd4) |-> (level_prefix < 6'd2) || (level_rice <= 4'd13));

endmodule

bind nel_res_byp nel_res_byp_chk u_nel_res_byp_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .rice_persist (rice_persist),
    .signs_reg    (signs_reg),
    .sign_bins_reg(sign_bins_reg),
    .rice_reg     (rice_reg),
    .rice_hot_reg (rice_hot_reg),
    .level_valid  (level_valid),
    .level_prefix (level_prefix),
    .level_rice   (level_rice)
);

// Residual StatCoeff counter checker
module nel_res_stat_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        clr,
    input logic        block_load,
    input logic        persist,
    input logic [23:0] stat_coeff,
    input logic        subblock_load,
    input logic [ 5:0] current,
    input logic [ 5:0] counter0,
    input logic [ 5:0] counter1,
    input logic [ 5:0] counter2,
    input logic [ 5:0] counter3,
    input logic        stat_wr_en,
    input logic [ 5:0] stat_wr_value
);

  localparam logic [5:0] STAT_MAX = 6'd56;

  // The counters that nel_ctx drives and the block copy never pass 56
  a_stat_in_max :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) block_load |->
      ((stat_coeff[5:0] <= STAT_MAX) && (stat_coeff[11:6] <= STAT_MAX) &&
       (stat_coeff[17:12] <= STAT_MAX) && (stat_coeff[23:18] <= STAT_MAX)));

  a_stat_max :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      (counter0 <= STAT_MAX) && (counter1 <= STAT_MAX) && (counter2 <= STAT_MAX) &&
      (counter3 <= STAT_MAX));

  // A write moves the counter by one, within 0 to 56, only under the flag
  a_write_step :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) stat_wr_en |->
      (persist && (stat_wr_value <= STAT_MAX) &&
       ((stat_wr_value == current + 6'd1) || (stat_wr_value + 6'd1 == current))));

  // The next sub-block reads the block copy, so no write may still be in flight when it starts
  a_write_before_load :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) !(stat_wr_en && subblock_load));

  a_write_not_aborted :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) !(stat_wr_en && clr));

endmodule

bind nel_res_stat nel_res_stat_chk u_nel_res_stat_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .clr          (clr),
    .block_load   (block_load),
    .persist      (persist_reg),
    .stat_coeff   (stat_coeff),
    .subblock_load(subblock_load),
    .current      (current),
    .counter0     (counter_reg[0]),
    .counter1     (counter_reg[1]),
    .counter2     (counter_reg[2]),
    .counter3     (counter_reg[3]),
    .stat_wr_en   (stat_wr_en),
    .stat_wr_value(stat_wr_value)
);
