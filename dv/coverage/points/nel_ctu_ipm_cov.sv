// Intra mode derivation cover points for 4:2:2

module nel_ctu_ipm_cov (
    input logic       clk,
    input logic       rst_n,
    input logic [1:0] chroma_format,
    input logic       chroma_fire,
    input logic [5:0] chroma_idc
);

  c_map_422_mode_11 :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      chroma_fire && chroma_format == 2'd2 && chroma_idc == 6'd11);

  c_map_422_mode_14 :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      chroma_fire && chroma_format == 2'd2 && chroma_idc == 6'd14);

endmodule

bind nel_ctu_ipm nel_ctu_ipm_cov u_nel_ctu_ipm_cov (.*);
