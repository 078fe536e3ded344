// Residual bypass group cover points

module nel_res_byp_cov (
    input logic       clk,
    input logic       rst_n,
    input logic       s2_fire,
    input logic [1:0] group_kind,
    input logic [2:0] byp_used,
    input logic       byp_done,
    input logic       suffix,
    input logic [5:0] prefix,
    input logic [3:0] rice,
    input logic       level_valid,
    input logic [5:0] level_prefix,
    input logic       level2_valid,
    input logic       prefix_error
);

  localparam logic [1:0] GROUP_REM = 2'd2;

  // Escape codes: Exp-Golomb suffix, long prefix, carried across cycles
  c_escape_code :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) level_valid && level_prefix > 6'd3);

  c_escape_long_prefix :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) level_valid && level_prefix >= 6'd16);

  c_escape_across_cycles :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      s2_fire && group_kind == GROUP_REM && suffix && prefix > 6'd3);

  // Remaining-level code split across two bypass groups
  c_code_across_groups :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      s2_fire && group_kind == GROUP_REM && (suffix || prefix != 6'd0));

  // Rice parameter at its limit
  c_rice_four :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) s2_fire && group_kind == GROUP_REM && rice == 4'd4);

  // Rice parameter above the version 1 cap, and at its largest under persistent adaptation
  c_rice_above_four :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) s2_fire && group_kind == GROUP_REM && rice > 4'd4);

  c_rice_fourteen :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) s2_fire && group_kind == GROUP_REM && rice == 4'd14);

  // A code of two prefix ones above Rice parameter 4 whose raise waits on its upper suffix bits
  c_raise_upper_bits :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      s2_fire && group_kind == GROUP_REM && suffix && prefix == 6'd2 && rice > 4'd4);

  // Two remaining levels end in one cycle
  c_two_levels_end :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) level_valid && level2_valid);

  c_group_done_partial :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      s2_fire && byp_done && byp_used != 3'd0 && byp_used < 3'd4);

  c_prefix_error :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) $past(rst_n) && $rose(prefix_error));

endmodule

bind nel_res_byp nel_res_byp_cov u_nel_res_byp_cov (
    .clk         (clk),
    .rst_n       (rst_n),
    .s2_fire     (s2_fire),
    .group_kind  (group_kind),
    .byp_used    (byp_used),
    .byp_done    (byp_done),
    .suffix      (suffix_reg),
    .prefix      (prefix_reg),
    .rice        (rice_reg),
    .level_valid (level_valid),
    .level_prefix(level_prefix),
    .level2_valid(level2_valid),
    .prefix_error(error_reg)
);

// Residual StatCoeff cover points

module nel_res_stat_cov (
    input logic       clk,
    input logic       rst_n,
    input logic       block_load,
    input logic       subblock_load,
    input logic [3:0] start_rice,
    input logic [5:0] current,
    input logic       stat_wr_en,
    input logic [5:0] stat_wr_value
);

  // Sub-blocks that start above the version 1 cap and at the largest parameter
  c_start_above_four :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) subblock_load && start_rice > 4'd4);

  c_start_fourteen :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) subblock_load && start_rice == 4'd14);

  // Counter updates up and down, to 56 and back to 0
  c_stat_up :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) stat_wr_en && stat_wr_value > current);

  c_stat_down :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) stat_wr_en && stat_wr_value < current);

  c_stat_top :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) stat_wr_en && stat_wr_value == 6'd56);

  c_stat_zero :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) stat_wr_en && stat_wr_value == 6'd0);

  // The last write of a block lands in the cycle of the next handoff
  c_stat_at_handoff :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) stat_wr_en && block_load);

endmodule

bind nel_res_stat nel_res_stat_cov u_nel_res_stat_cov (
    .clk          (clk),
    .rst_n        (rst_n),
    .block_load   (block_load),
    .subblock_load(subblock_load),
    .start_rice   (start_rice),
    .current      (current),
    .stat_wr_en   (stat_wr_en),
    .stat_wr_value(stat_wr_value)
);
