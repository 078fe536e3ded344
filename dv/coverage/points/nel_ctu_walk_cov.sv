// Coding-tree walk cover points

module nel_ctu_walk_cov (
    input logic        clk,
    input logic        rst_n,
    input logic        start,
    input logic        start_dependent,
    input logic [17:0] start_rs,
    input logic [ 9:0] pic_w_ctb,
    input logic        tiles_enabled,
    input logic [ 4:0] num_tile_cols_m1,
    input logic [ 4:0] num_tile_rows_m1,
    input logic        entropy_sync,
    input logic        advance,
    input logic        ready,
    input logic        row_start,
    input logic        tr_avail,
    input logic        first_in_tile,
    input logic        last_in_pic
);

  // Wavefronts on a one-CTU-wide picture
  c_wpp_one_ctu_wide :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) start && entropy_sync && pic_w_ctb == 10'd1);

  c_wpp_row_no_top_right :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      ready && advance && entropy_sync && row_start && !tr_avail && !first_in_tile);

  // Dependent slice segment that starts in mid-row
  c_dependent_mid_row :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      start && start_dependent && pic_w_ctb != 10'd0 && start_rs % pic_w_ctb != 18'd0);

  // Tiles in both directions
  c_tiles_grid :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      start && tiles_enabled && num_tile_cols_m1 != 5'd0 && num_tile_rows_m1 != 5'd0);

  c_last_ctu :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) $past(rst_n) && $rose(last_in_pic));

endmodule

bind nel_ctu_walk nel_ctu_walk_cov u_nel_ctu_walk_cov (.*);
