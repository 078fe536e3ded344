// Engine slice sequencer
`include "nel_defs.vh"

module nel_eng_seq #(
    parameter AXI_ADDR_WIDTH = 40
) (
    input  wire                                       clk,
    input  wire                                       rst_n,
    // Dispatch and completion
    input  wire                                       disp_valid,
    output wire                                       disp_ready,
    input  wire [                                4:0] disp_slot,
    input  wire [                 AXI_ADDR_WIDTH-1:0] disp_rec_addr,
    input  wire [                               31:0] disp_rec_size,
    input  wire [                               31:0] disp_hdr_len,
    input  wire [                                9:0] disp_seg_count,
    output wire                                       eng_done_valid,
    output wire [                                4:0] eng_done_slot,
    output wire [                                7:0] eng_done_error,
    output wire [                               31:0] eng_done_err_ctu,
    output wire [                               31:0] eng_done_bins,
    output wire [                               31:0] eng_done_cycles,
    output wire                                       eng_busy,
    // Descriptor reader
    output wire                                       cur_valid,
    output wire [                 AXI_ADDR_WIDTH-1:0] cur_base,
    output wire [                               31:0] cur_hdr_len,
    output wire [                                9:0] cur_seg_count,
    output wire                                       nxt_valid,
    output wire [                 AXI_ADDR_WIDTH-1:0] nxt_base,
    output wire [                               31:0] nxt_hdr_len,
    output wire [                                9:0] nxt_seg_count,
    output wire                                       pic_switch,
    input  wire                                       pic_ready,
    input  wire [                `NEL_CTB_ADDR_W-1:0] pic_size_ctb,
    input  wire [                 `NEL_CTB_COL_W-1:0] pic_w_ctb,
    input  wire [                                4:0] num_tile_cols_m1,
    input  wire [                                4:0] num_tile_rows_m1,
    input  wire [`NEL_TILE_COL_BD*`NEL_CTB_COL_W-1:0] tile_col_bd,
    input  wire [`NEL_TILE_ROW_BD*`NEL_CTB_ROW_W-1:0] tile_row_bd,
    input  wire [                                1:0] seg_count_q,
    input  wire [                              255:0] seg_head,
    input  wire [                              255:0] seg_second,
    input  wire [                               31:0] seg_head_len,
    input  wire [                               31:0] seg_second_len,
    input  wire                                       head_entry_done,
    output wire                                       seg_pop,
    output wire                                       seg_flush,
    input  wire                                       pic_fail,
    input  wire                                       ep_valid,
    output wire                                       ep_ready,
    input  wire [                               31:0] ep_value,
    input  wire [                                9:0] ep_seg,
    input  wire                                       ep_next_pic,
    input  wire                                       read_err,
    // Bitstream stream and byte feed
    output wire                                       bs_rq_valid,
    input  wire                                       bs_rq_ready,
    output wire [                 AXI_ADDR_WIDTH-1:0] bs_rq_addr,
    output wire [                               31:0] bs_rq_len,
    output wire                                       bs_fl_req,
    input  wire                                       bs_fl_busy,
    output wire                                       sub_valid,
    input  wire                                       sub_ready,
    output wire [                 AXI_ADDR_WIDTH-1:0] sub_start,
    output wire [                 AXI_ADDR_WIDTH-1:0] sub_end,
    output wire                                       sub_final,
    output wire                                       feed_flush,
    output wire                                       feed_drop,
    input  wire                                       by_err,
    // Segment control
    output wire                                       seg_start,
    output wire [                               63:0] seg_word0,
    output wire [                               63:0] seg_word3,
    output wire [                                9:0] seg_index,
    output wire [                               17:0] seg_limit_ts,
    output wire                                       abort,
    output wire                                       halt,
    input  wire                                       ctu_done,
    input  wire [                               17:0] cur_ctu_rs,
    input  wire                                       seg_end,
    input  wire                                       seg_err,
    input  wire [                                7:0] seg_err_code,
    input  wire                                       res_err,
    input  wire [                                7:0] res_err_code,
    input  wire                                       core_err,
    input  wire [                                7:0] core_err_code,
    output wire                                       stop,
    input  wire                                       owner_request,
    input  wire                                       cu_rec_wait,
    // Records
    input  wire                                       own_rec_valid,
    input  wire                                       own_rec_busy,
    input  wire [                                1:0] own_rec_kind,
    input  wire [                               63:0] own_rec_data,
    input  wire                                       own_rec_last,
    output wire                                       rec_afull,
    output wire                                       rs_valid,
    input  wire                                       rs_ready,
    output wire [                                1:0] rs_kind,
    output wire [                               63:0] rs_data,
    output wire                                       rs_last,
    output wire [                 AXI_ADDR_WIDTH-1:0] rs_base,
    output wire [                               31:0] rs_size,
    output wire [                               31:0] rs_offset,
    output wire                                       seg_running,
    // Bin counts
    input  wire                                       cnt_reg,
    input  wire [                                2:0] cnt_byp,
    input  wire                                       cnt_trm
);

  localparam AW = AXI_ADDR_WIDTH;

  // Control to the range and record parts
  wire [9:0] seg_idx;
  wire [4:0] cur_slot;
  wire [31:0] cur_size;
  wire range_phase;
  wire run_phase;
  wire head_skip;
  wire seg_go;
  wire flush_now;
  wire push_cancel;
  wire head_tagged;
  wire range_busy;
  wire sub_busy;
  wire item_valid;
  wire item_ready;
  wire [1:0] item_kind;
  wire [63:0] item_data;
  wire item_last;
  wire seg_begin;
  wire in_record;
  wire [17:0] last_ctu;
  wire last_end_valid;
  wire [17:0] last_end;
  wire [17:0] ends_in;
  wire open_busy;
  wire [7:0] pic_err;
  wire [31:0] pic_err_ctu;
  wire [31:0] pic_bins;
  wire [31:0] pic_cycles;
  wire cv_start;
  wire [17:0] missing_ts;
  wire cv_busy;
  wire [17:0] cv_rs;

  nel_eng_ctl #(
      .AXI_ADDR_WIDTH(AW)
  ) u_ctl (
      .clk            (clk),
      .rst_n          (rst_n),
      .disp_valid     (disp_valid),
      .disp_ready     (disp_ready),
      .disp_slot      (disp_slot),
      .disp_rec_addr  (disp_rec_addr),
      .disp_rec_size  (disp_rec_size),
      .disp_hdr_len   (disp_hdr_len),
      .disp_seg_count (disp_seg_count),
      .eng_busy       (eng_busy),
      .cur_valid      (cur_valid),
      .cur_slot       (cur_slot),
      .cur_base       (cur_base),
      .cur_size       (cur_size),
      .cur_hdr_len    (cur_hdr_len),
      .cur_seg_count  (cur_seg_count),
      .nxt_valid      (nxt_valid),
      .nxt_base       (nxt_base),
      .nxt_hdr_len    (nxt_hdr_len),
      .nxt_seg_count  (nxt_seg_count),
      .pic_switch     (pic_switch),
      .pic_ready      (pic_ready),
      .pic_size_ctb   (pic_size_ctb),
      .seg_count_q    (seg_count_q),
      .seg_head       (seg_head),
      .seg_second     (seg_second),
      .head_entry_done(head_entry_done),
      .seg_pop        (seg_pop),
      .seg_flush      (seg_flush),
      .pic_fail       (pic_fail),
      .read_err       (read_err),
      .seg_idx        (seg_idx),
      .range_phase    (range_phase),
      .run_phase      (run_phase),
      .halt           (halt),
      .head_skip      (head_skip),
      .seg_go         (seg_go),
      .flush_now      (flush_now),
      .push_cancel    (push_cancel),
      .head_tagged    (head_tagged),
      .range_busy     (range_busy),
      .sub_busy       (sub_busy),
      .feed_drop      (feed_drop),
      .by_err         (by_err),
      .seg_start      (seg_start),
      .seg_word0      (seg_word0),
      .seg_word3      (seg_word3),
      .seg_index      (seg_index),
      .seg_limit_ts   (seg_limit_ts),
      .abort          (abort),
      .ctu_done       (ctu_done),
      .cur_ctu_rs     (cur_ctu_rs),
      .seg_end        (seg_end),
      .seg_err        (seg_err),
      .seg_err_code   (seg_err_code),
      .res_err        (res_err),
      .res_err_code   (res_err_code),
      .core_err       (core_err),
      .core_err_code  (core_err_code),
      .seg_running    (seg_running),
      .stop           (stop),
      .owner_request  (owner_request),
      .cu_rec_wait    (cu_rec_wait),
      .rec_afull      (rec_afull),
      .own_rec_valid  (own_rec_valid),
      .own_rec_busy   (own_rec_busy),
      .item_valid     (item_valid),
      .item_ready     (item_ready),
      .item_kind      (item_kind),
      .item_data      (item_data),
      .item_last      (item_last),
      .seg_begin      (seg_begin),
      .in_record      (in_record),
      .last_ctu       (last_ctu),
      .last_end_valid (last_end_valid),
      .last_end       (last_end),
      .ends_in        (ends_in),
      .open_busy      (open_busy),
      .pic_err        (pic_err),
      .pic_err_ctu    (pic_err_ctu),
      .pic_bins       (pic_bins),
      .pic_cycles     (pic_cycles),
      .cv_start       (cv_start),
      .missing_ts     (missing_ts),
      .cv_busy        (cv_busy),
      .cv_rs          (cv_rs),
      .cnt_reg        (cnt_reg),
      .cnt_byp        (cnt_byp),
      .cnt_trm        (cnt_trm)
  );

  nel_eng_range #(
      .AXI_ADDR_WIDTH(AW)
  ) u_range (
      .clk           (clk),
      .rst_n         (rst_n),
      .seg_count_q   (seg_count_q),
      .seg_head      (seg_head),
      .seg_second    (seg_second),
      .seg_head_len  (seg_head_len),
      .seg_second_len(seg_second_len),
      .seg_idx       (seg_idx),
      .cur_seg_count (cur_seg_count),
      .nxt_valid     (nxt_valid),
      .pic_size_ctb  (pic_size_ctb),
      .pic_switch    (pic_switch),
      .range_phase   (range_phase),
      .run_phase     (run_phase),
      .halt          (halt),
      .head_skip     (head_skip),
      .seg_go        (seg_go),
      .flush_now     (flush_now),
      .push_cancel   (push_cancel),
      .head_tagged   (head_tagged),
      .range_busy    (range_busy),
      .sub_busy      (sub_busy),
      .ep_valid      (ep_valid),
      .ep_ready      (ep_ready),
      .ep_value      (ep_value),
      .ep_seg        (ep_seg),
      .ep_next_pic   (ep_next_pic),
      .bs_rq_valid   (bs_rq_valid),
      .bs_rq_ready   (bs_rq_ready),
      .bs_rq_addr    (bs_rq_addr),
      .bs_rq_len     (bs_rq_len),
      .bs_fl_req     (bs_fl_req),
      .bs_fl_busy    (bs_fl_busy),
      .feed_flush    (feed_flush),
      .sub_valid     (sub_valid),
      .sub_ready     (sub_ready),
      .sub_start     (sub_start),
      .sub_end       (sub_end),
      .sub_final     (sub_final)
  );

  nel_eng_emit #(
      .AXI_ADDR_WIDTH(AW)
  ) u_emit (
      .clk             (clk),
      .rst_n           (rst_n),
      .own_rec_valid   (own_rec_valid),
      .own_rec_kind    (own_rec_kind),
      .own_rec_data    (own_rec_data),
      .own_rec_last    (own_rec_last),
      .rec_afull       (rec_afull),
      .item_valid      (item_valid),
      .item_ready      (item_ready),
      .item_kind       (item_kind),
      .item_data       (item_data),
      .item_last       (item_last),
      .seg_begin       (seg_begin),
      .in_record       (in_record),
      .last_ctu        (last_ctu),
      .last_end_valid  (last_end_valid),
      .last_end        (last_end),
      .ends_in         (ends_in),
      .cur_slot        (cur_slot),
      .cur_base        (cur_base),
      .cur_size        (cur_size),
      .cur_hdr_len     (cur_hdr_len),
      .pic_err         (pic_err),
      .pic_err_ctu     (pic_err_ctu),
      .pic_bins        (pic_bins),
      .pic_cycles      (pic_cycles),
      .open_busy       (open_busy),
      .eng_done_valid  (eng_done_valid),
      .eng_done_slot   (eng_done_slot),
      .eng_done_error  (eng_done_error),
      .eng_done_err_ctu(eng_done_err_ctu),
      .eng_done_bins   (eng_done_bins),
      .eng_done_cycles (eng_done_cycles),
      .rs_valid        (rs_valid),
      .rs_ready        (rs_ready),
      .rs_kind         (rs_kind),
      .rs_data         (rs_data),
      .rs_last         (rs_last),
      .rs_base         (rs_base),
      .rs_size         (rs_size),
      .rs_offset       (rs_offset)
  );

  nel_eng_raster u_raster (
      .clk             (clk),
      .rst_n           (rst_n),
      .start           (cv_start),
      .ts_addr         (missing_ts),
      .pic_w_ctb       (pic_w_ctb),
      .num_tile_cols_m1(num_tile_cols_m1),
      .num_tile_rows_m1(num_tile_rows_m1),
      .tile_col_bd     (tile_col_bd),
      .tile_row_bd     (tile_row_bd),
      .busy            (cv_busy),
      .rs_addr         (cv_rs)
  );

endmodule
