// Residual bypass decoder checker
module nel_res_byp_chk (
    input logic       clk,
    input logic       rst_n,
    input logic [4:0] signs_reg,
    input logic [3:0] sign_bins_reg,
    input logic [2:0] rice_reg,
    input logic [4:0] rice_hot_reg,
    input logic       level_valid,
    input logic [5:0] level_prefix,
    input logic [2:0] level_rice
);

  // Sign flags match the sign count
  a_sign_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      sign_bins_reg == {signs_reg > 5'd3, signs_reg > 5'd2, signs_reg > 5'd1, signs_reg > 5'd0});

  // One-hot Rice parameter matches the binary one
  a_rice_hot :
  assert property (@(posedge clk) disable iff (!rst_n) rice_hot_reg == (5'd1 << rice_reg));


  // The prefix limit leaves a finished code at most 14 suffix bits, which the accumulator holds
  a_suffix_width :
  assert property (@(posedge clk) disable iff (!rst_n)
      level_valid |-> ((level_prefix < 6'd4) || (level_prefix + {3'd0, level_rice} <= 6'd17)));

endmodule

bind nel_res_byp nel_res_byp_chk u_nel_res_byp_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .signs_reg    (signs_reg),
    .sign_bins_reg(sign_bins_reg),
    .rice_reg     (rice_reg),
    .rice_hot_reg (rice_hot_reg),
    .level_valid  (level_valid),
    .level_prefix (level_prefix),
    .level_rice   (level_rice)
);
