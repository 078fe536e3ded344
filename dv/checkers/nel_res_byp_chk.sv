// Residual bypass decoder checker
module nel_res_byp_chk (
    input logic       clk,
    input logic       rst_n,
    input logic [4:0] signs_reg,
    input logic [3:0] sign_bins_reg,
    input logic [2:0] rice_reg,
    input logic [4:0] rice_hot_reg
);

  // Sign flags match the sign count
  a_sign_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      sign_bins_reg == {signs_reg > 5'd3, signs_reg > 5'd2, signs_reg > 5'd1, signs_reg > 5'd0});

  // One-hot Rice parameter matches the binary one
  a_rice_hot :
  assert property (@(posedge clk) disable iff (!rst_n) rice_hot_reg == (5'd1 << rice_reg));

endmodule

bind nel_res_byp nel_res_byp_chk u_nel_res_byp_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .signs_reg    (signs_reg),
    .sign_bins_reg(sign_bins_reg),
    .rice_reg     (rice_reg),
    .rice_hot_reg (rice_hot_reg)
);
