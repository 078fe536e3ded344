// Coding-tree syntax unit
`include "nel_defs.vh"

/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */
// Inter, skip and tile-row inputs are kept on the port list for inter slices and are not read yet
module nel_ctu #(
    parameter MAX_PIC_WIDTH  = 8192,
    parameter MAX_PIC_HEIGHT = 4320
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  abort,
    input  wire [          13:0] pic_width,
    input  wire [          12:0] pic_height,
    input  wire [           2:0] log2_ctb,
    input  wire [           2:0] log2_min_cb,
    input  wire [           2:0] log2_min_tb,
    input  wire [           2:0] log2_max_tb,
    input  wire [           2:0] max_th_depth_intra,
    input  wire [           2:0] max_th_depth_inter,
    input  wire [           3:0] bit_depth_y,
    input  wire [           3:0] bit_depth_c,
    input  wire [           1:0] chroma_format,
    input  wire                  amp_enabled,
    input  wire                  sao_enabled,
    input  wire                  pcm_enabled,
    input  wire [           3:0] pcm_bit_depth_y,
    input  wire [           3:0] pcm_bit_depth_c,
    input  wire [           2:0] log2_min_pcm,
    input  wire [           2:0] log2_max_pcm,
    input  wire                  tq_bypass_enabled,
    input  wire                  sdh_enabled,
    input  wire                  ts_enabled,
    input  wire                  ts_context_enabled,
    input  wire                  implicit_rdpcm_enabled,
    input  wire                  explicit_rdpcm_enabled,
    input  wire [           1:0] log2_max_ts_minus2,
    input  wire                  cu_qp_delta_enabled,
    input  wire [           1:0] diff_cu_qp_delta_depth,
    input  wire                  tiles_enabled,
    input  wire                  entropy_sync,
    input  wire [`NEL_CTB_COL_W-1:0] pic_w_ctb,
    input  wire [`NEL_CTB_ROW_W-1:0] pic_h_ctb,
    input  wire [`NEL_CTB_ADDR_W-1:0] pic_size_ctb,
    input  wire [           4:0] num_tile_cols_m1,
    input  wire [           4:0] num_tile_rows_m1,
    input  wire [`NEL_TILE_COL_BD*`NEL_CTB_COL_W-1:0] tile_col_bd,
    input  wire [`NEL_TILE_ROW_BD*`NEL_CTB_ROW_W-1:0] tile_row_bd,
    input  wire                  seg_start,
    input  wire [          17:0] seg_addr_rs,
    input  wire [          17:0] seg_addr_ts,
    input  wire [          17:0] seg_slice_addr_rs,
    input  wire                  seg_dependent,
    input  wire [           1:0] seg_slice_type,
    input  wire                  seg_sao_luma,
    input  wire                  seg_sao_chroma,
    input  wire [           6:0] seg_qp,
    input  wire                  seg_cabac_init_flag,
    input  wire [           2:0] seg_max_merge,
    input  wire [           3:0] seg_num_ref_l0,
    input  wire [           3:0] seg_num_ref_l1,
    input  wire                  seg_mvd_l1_zero,
    input  wire [           9:0] seg_index,
    input  wire [          17:0] seg_limit_ts,
    output wire                  ctu_done,
    output wire [          17:0] ctu_addr_rs,
    output wire [          17:0] cur_ctu_rs,
    output wire                  seg_end,
    output wire                  seg_err,
    output wire [           7:0] seg_err_code,
    output wire                  owner_res,
    output wire [ `NEL_OP_W-1:0] ctu_c0_op,
    output wire [`NEL_CTX_W-1:0] ctu_c0_ctx,
    output wire [           2:0] ctu_c0_n,
    output wire [ `NEL_OP_W-1:0] ctu_c1_op,
    output wire [`NEL_CTX_W-1:0] ctu_c1_ctx,
    output wire [           2:0] ctu_c1_n,
    input  wire [ `NEL_OP_W-1:0] s2_op,
    input  wire                  s2_fire,
    input  wire                  s2_bin,
    input  wire [           3:0] s2_byp_bits,
    input  wire [           2:0] s2_byp_n,
    input  wire [          15:0] s2_raw,
    output wire [           2:0] ctu_byp_used,
    output wire                  ctu_byp_done,
    output wire                  tb_valid,
    output wire [           2:0] tb_log2,
    output wire [           1:0] tb_cidx,
    output wire                  tb_lower,
    output wire [           1:0] tb_scan,
    output wire                  tb_ts_allowed,
    output wire                  tb_bypass,
    output wire                  tb_sdh,
    output wire                  tb_ts_ctx,
    output wire                  tb_explicit,
    output wire                  tb_implicit,
    input  wire                  tb_done,
    output wire                  ctu_rec_valid,
    output wire [           1:0] ctu_rec_kind,
    output wire [          63:0] ctu_rec_data,
    output wire                  ctu_rec_last,
    output wire                  ctu_rec_busy,
    output wire                  cu_rec_wait,
    input  wire                  rec_afull
);
  /* verilator lint_on UNUSEDPARAM */
  /* verilator lint_on UNUSEDSIGNAL */

  // Syntax phases, each naming the operation held in S2

  // Syntax phases, each naming the operation held in S2
  `include "nel_ctu_phase.vh"

  // Picture fields, registered once for the candidate paths; they are stable for the picture
  reg [2:0] log2_ctb_reg;
  reg [2:0] log2_min_cb_reg;
  reg [2:0] log2_min_tb_reg;
  reg [2:0] log2_max_tb_reg;
  reg [2:0] max_th_depth_intra_reg;
  reg [2:0] max_th_depth_inter_reg;
  reg amp_enabled_reg;
  reg pcm_enabled_reg;
  reg [2:0] log2_min_pcm_reg;
  reg [2:0] log2_max_pcm_reg;
  reg tq_bypass_enabled_reg;
  reg entropy_sync_reg;
  reg cu_qp_delta_enabled_reg;
  reg [1:0] diff_cu_qp_delta_depth_reg;
  reg [3:0] pcm_bit_depth_y_reg;
  reg [3:0] pcm_bit_depth_c_reg;
  reg ts_enabled_reg;
  reg sdh_enabled_reg;
  reg ts_context_enabled_reg;
  reg implicit_rdpcm_enabled_reg;
  reg explicit_rdpcm_enabled_reg;
  reg [1:0] log2_max_ts_minus2_reg;
  reg [3:0] bit_depth_y_reg;
  reg [1:0] chroma_format_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      log2_ctb_reg <= 3'd0;
      log2_min_cb_reg <= 3'd0;
      log2_min_tb_reg <= 3'd0;
      log2_max_tb_reg <= 3'd0;
      max_th_depth_intra_reg <= 3'd0;
      max_th_depth_inter_reg <= 3'd0;
      amp_enabled_reg <= 1'd0;
      pcm_enabled_reg <= 1'd0;
      log2_min_pcm_reg <= 3'd0;
      log2_max_pcm_reg <= 3'd0;
      tq_bypass_enabled_reg <= 1'd0;
      entropy_sync_reg <= 1'd0;
      cu_qp_delta_enabled_reg <= 1'd0;
      diff_cu_qp_delta_depth_reg <= 2'd0;
      pcm_bit_depth_y_reg <= 4'd0;
      pcm_bit_depth_c_reg <= 4'd0;
      ts_enabled_reg <= 1'd0;
      sdh_enabled_reg <= 1'd0;
      ts_context_enabled_reg <= 1'd0;
      implicit_rdpcm_enabled_reg <= 1'd0;
      explicit_rdpcm_enabled_reg <= 1'd0;
      log2_max_ts_minus2_reg <= 2'd0;
      bit_depth_y_reg <= 4'd0;
      chroma_format_reg <= 2'd0;
    end else begin
      log2_ctb_reg <= log2_ctb;
      log2_min_cb_reg <= log2_min_cb;
      log2_min_tb_reg <= log2_min_tb;
      log2_max_tb_reg <= log2_max_tb;
      max_th_depth_intra_reg <= max_th_depth_intra;
      max_th_depth_inter_reg <= max_th_depth_inter;
      amp_enabled_reg <= amp_enabled;
      pcm_enabled_reg <= pcm_enabled;
      log2_min_pcm_reg <= log2_min_pcm;
      log2_max_pcm_reg <= log2_max_pcm;
      tq_bypass_enabled_reg <= tq_bypass_enabled;
      entropy_sync_reg <= entropy_sync;
      cu_qp_delta_enabled_reg <= cu_qp_delta_enabled;
      diff_cu_qp_delta_depth_reg <= diff_cu_qp_delta_depth;
      pcm_bit_depth_y_reg <= pcm_bit_depth_y;
      pcm_bit_depth_c_reg <= pcm_bit_depth_c;
      ts_enabled_reg <= ts_enabled;
      sdh_enabled_reg <= sdh_enabled;
      ts_context_enabled_reg <= ts_context_enabled;
      implicit_rdpcm_enabled_reg <= implicit_rdpcm_enabled;
      explicit_rdpcm_enabled_reg <= explicit_rdpcm_enabled;
      log2_max_ts_minus2_reg <= log2_max_ts_minus2;
      bit_depth_y_reg <= bit_depth_y;
      chroma_format_reg <= chroma_format;
    end
  end


  // Phase control state and strobes
  wire [4:0] phase_reg;
  wire stall_reg;
  wire first_seg_reg;
  wire sub_start_reg;
  wire [`NEL_OP_W-1:0] ctxop_reg;
  wire sao_luma_reg;
  wire sao_chroma_reg;
  wire seg_dependent_reg;
  wire [1:0] slice_type_reg;
  wire [2:0] max_merge_reg;
  wire [3:0] num_ref_l0_reg;
  wire [3:0] num_ref_l1_reg;
  wire mvd_l1_zero_reg;
  wire [5:0] q_z_reg;
  wire [2:0] q_log2_reg;
  wire [2:0] cu_x8_reg;
  wire [2:0] cu_y8_reg;
  wire [2:0] cu_log2_reg;
  wire cu_tqb_reg;
  wire cu_nxn_reg;
  wire cu_intra_reg;
  wire [2:0] cu_part_reg;
  wire cu_rqt_reg;
  wire [1:0] pu_idx_reg;
  wire pu_skip_reg;
  wire slice_intra;
  wire pu_last;
  wire rec_last_pu;
  wire pu_small;

  // Resolved selection of the bin in S2
  wire sel;

  // Walk
  wire walk_ready;
  wire [`NEL_CTB_COL_W-1:0] ctb_x;
  wire [`NEL_CTB_ROW_W-1:0] ctb_y;
  wire [17:0] ctb_rs;
  wire first_in_tile;
  wire row_start;
  wire second_in_row;
  wire left_avail;
  wire up_avail;
  wire tr_avail;
  wire sao_left_ok;
  wire sao_up_ok;
  wire subset_after;
  wire last_in_pic;
  wire reaches_limit;
  wire walk_advance;

  nel_ctu_walk u_walk (
      .clk             (clk),
      .rst_n           (rst_n),
      .abort           (abort),
      .pic_w_ctb       (pic_w_ctb),
      .pic_size_ctb    (pic_size_ctb),
      .tiles_enabled   (tiles_enabled),
      .entropy_sync    (entropy_sync),
      .num_tile_cols_m1(num_tile_cols_m1),
      .num_tile_rows_m1(num_tile_rows_m1),
      .tile_col_bd     (tile_col_bd),
      .tile_row_bd     (tile_row_bd),
      .start           (seg_start && (phase_reg == PH_IDLE)),
      .start_rs        (seg_addr_rs),
      .start_ts        (seg_addr_ts),
      .start_dependent (seg_dependent),
      .slice_addr_rs   (seg_slice_addr_rs),
      .limit_ts        (seg_limit_ts),
      .advance         (walk_advance),
      .ready           (walk_ready),
      .ctb_x           (ctb_x),
      .ctb_y           (ctb_y),
      .ctb_rs          (ctb_rs),
      .first_in_tile   (first_in_tile),
      .row_start       (row_start),
      .second_in_row   (second_in_row),
      .left_avail      (left_avail),
      .up_avail        (up_avail),
      .tr_avail        (tr_avail),
      .sao_left_ok     (sao_left_ok),
      .sao_up_ok       (sao_up_ok),
      .subset_after    (subset_after),
      .last_in_pic     (last_in_pic),
      .reaches_limit   (reaches_limit)
  );

  // Neighbor storage
  wire        lb_read;
  wire        lb_latch;
  wire        lb_write;
  wire        leaf_write;
  wire        skip_write;
  wire        inter_fill;
  wire [15:0] above_depth;
  wire [15:0] left_depth;
  wire [ 7:0] above_skip;
  wire [ 7:0] left_skip;

  nel_ctu_nbr #(
      .MAX_PIC_WIDTH(MAX_PIC_WIDTH)
  ) u_nbr (
      .clk          (clk),
      .rst_n        (rst_n),
      .log2_ctb     (log2_ctb_reg),
      .ctb_x        (ctb_x),
      .lb_read      (lb_read),
      .lb_latch     (lb_latch),
      .lb_write     (lb_write),
      .cu_write     (leaf_write),
      .cu_x8        (cu_x8_reg),
      .cu_y8        (cu_y8_reg),
      .cu_log2      (cu_log2_reg),
      .cu_depth     (log2_ctb_reg[1:0] - cu_log2_reg[1:0]),
      .cu_skip      (1'b0),
      .cu_skip_write(slice_intra),
      .skip_write   (skip_write),
      .skip_flag    (sel),
      .skip_x8      (cu_x8_reg),
      .skip_y8      (cu_y8_reg),
      .skip_log2    (cu_log2_reg),
      .above_depth  (above_depth),
      .left_depth   (left_depth),
      .above_skip   (above_skip),
      .left_skip    (left_skip)
  );

  // SAO syntax
  wire                  sao_ctu_start;
  wire [ `NEL_OP_W-1:0] sao_first_op;
  wire [`NEL_CTX_W-1:0] sao_first_ctx;
  wire [           2:0] sao_first_n;
  wire [ `NEL_OP_W-1:0] sao_c0_op;
  wire [`NEL_CTX_W-1:0] sao_c0_ctx;
  wire [           2:0] sao_c0_n;
  wire                  sao_c0_exit;
  wire [ `NEL_OP_W-1:0] sao_c1_op;
  wire [`NEL_CTX_W-1:0] sao_c1_ctx;
  wire [           2:0] sao_c1_n;
  wire                  sao_c1_exit;
  wire [           2:0] sao_byp_used;
  wire                  sao_byp_done;
  wire [          63:0] sao_word0;
  wire [           2:0] sao_present;
  wire [         191:0] sao_words;

  nel_ctu_sao u_sao (
      .clk             (clk),
      .rst_n           (rst_n),
      .abort           (abort),
      .sao_luma        (sao_luma_reg),
      .sao_chroma      (sao_chroma_reg),
      .bit_depth_y     (bit_depth_y_reg),
      .bit_depth_c     (bit_depth_c),
      .left_ok         (sao_left_ok),
      .up_ok           (sao_up_ok),
      .ctu_start       (sao_ctu_start),
      .active          (phase_reg == PH_SAO),
      .s2_fire         (s2_fire),
      .s2_bin          (s2_bin),
      .s2_byp_bits     (s2_byp_bits),
      .s2_byp_n        (s2_byp_n),
      .first_op        (sao_first_op),
      .first_ctx       (sao_first_ctx),
      .first_n         (sao_first_n),
      .c0_op           (sao_c0_op),
      .c0_ctx          (sao_c0_ctx),
      .c0_n            (sao_c0_n),
      .c0_exit         (sao_c0_exit),
      .c1_op           (sao_c1_op),
      .c1_ctx          (sao_c1_ctx),
      .c1_n            (sao_c1_n),
      .c1_exit         (sao_c1_exit),
      .byp_used        (sao_byp_used),
      .byp_done        (sao_byp_done),
      .rec_word0_fields(sao_word0),
      .rec_comp_present(sao_present),
      .rec_comp_words  (sao_words)
  );

  // Record queue
  wire [     2:0] push_n;
  wire [4*65-1:0] push_data;
  wire [4*65-1:0] push_late;
  wire [     3:0] rec_count;
  wire            tt_hand_first;

  nel_ctu_rec u_rec (
      .clk      (clk),
      .rst_n    (rst_n),
      .abort    (abort),
      .push_n   (push_n),
      .push_data(push_data),
      .push_late(push_late),
      .count    (rec_count),
      .busy     (ctu_rec_busy),
      .rec_afull(rec_afull),
      .hand_send(tt_hand_first),
      .rec_valid(ctu_rec_valid),
      .rec_kind (ctu_rec_kind),
      .rec_data (ctu_rec_data),
      .rec_last (ctu_rec_last)
  );

  // Firing edge and the resolved selection
  wire tt_hold;
  wire step = s2_fire && !tt_hold && (phase_reg != PH_IDLE) && (phase_reg != PH_HALT);
  wire intra_enter;
  wire intra_enter_pcm;
  wire tt_enter;
  wire qg_reset;

  // Intra coding unit syntax
  wire [`NEL_OP_W-1:0] in_c0_op;
  wire [`NEL_CTX_W-1:0] in_c0_ctx;
  wire [2:0] in_c0_n;
  wire [2:0] in_c0_need;
  wire [1:0] in_c0_exit;
  wire [`NEL_OP_W-1:0] in_c1_op;
  wire [`NEL_CTX_W-1:0] in_c1_ctx;
  wire [2:0] in_c1_n;
  wire [2:0] in_c1_need;
  wire [1:0] in_c1_exit;
  wire [`NEL_OP_W-1:0] in_re_op;
  wire [`NEL_CTX_W-1:0] in_re_ctx;
  wire [2:0] in_re_n;
  wire [2:0] in_re_need;
  wire [2:0] in_push_now;
  wire [2:0] in_push_n;
  wire [129:0] in_push_data;
  wire [129:0] in_push_late;
  wire [2:0] in_byp_used;
  wire in_byp_done;
  wire [23:0] mode_y;
  wire [23:0] mode_c;
  wire cu_pending;
  wire cu_push;
  wire [2:0] cu_push_n;
  wire [194:0] cu_push_data;
  wire cu_blocks = cu_pending && !cu_push;
  assign cu_rec_wait = cu_blocks;

  // Words still queued after this cycle's one
  wire [3:0] rec_left = rec_count - {3'd0, ctu_rec_valid};

  nel_ctu_intra u_intra (
      .clk            (clk),
      .rst_n          (rst_n),
      .abort          (abort),
      .pcm_bit_depth_y(pcm_bit_depth_y_reg),
      .pcm_bit_depth_c(pcm_bit_depth_c_reg),
      .chroma_format  (chroma_format_reg),
      .cu_x8          (cu_x8_reg),
      .cu_y8          (cu_y8_reg),
      .cu_log2        (cu_log2_reg),
      .cu_nxn         (cu_nxn_reg),
      .cu_tqb         (cu_tqb_reg),
      .left_avail     (left_avail),
      .active         (phase_reg == PH_INTRA),
      .enter          (intra_enter),
      .enter_pcm      (intra_enter_pcm),
      .dc_fill        (inter_fill),
      .step           (step),
      .stall          (stall_reg),
      .sel            (sel),
      .s2_byp_bits    (s2_byp_bits),
      .s2_byp_n       (s2_byp_n),
      .s2_raw         (s2_raw),
      .rec_count      (rec_count),
      .c0_op          (in_c0_op),
      .c0_ctx         (in_c0_ctx),
      .c0_n           (in_c0_n),
      .c0_need        (in_c0_need),
      .c0_exit        (in_c0_exit),
      .c1_op          (in_c1_op),
      .c1_ctx         (in_c1_ctx),
      .c1_n           (in_c1_n),
      .c1_need        (in_c1_need),
      .c1_exit        (in_c1_exit),
      .re_op          (in_re_op),
      .re_ctx         (in_re_ctx),
      .re_n           (in_re_n),
      .re_need        (in_re_need),
      .push_now       (in_push_now),
      .push_n         (in_push_n),
      .push_data      (in_push_data),
      .push_late      (in_push_late),
      .byp_used       (in_byp_used),
      .byp_done       (in_byp_done),
      .mode_y         (mode_y),
      .mode_c         (mode_c),
      .cu_pending     (cu_pending),
      .cu_push        (cu_push),
      .cu_push_n      (cu_push_n),
      .cu_push_data   (cu_push_data)
  );

  // Transform tree
  wire [ `NEL_OP_W-1:0] tt_first_op;
  wire [`NEL_CTX_W-1:0] tt_first_ctx;
  wire [           2:0] tt_first_n;
  wire [           2:0] tt_first_need;
  wire [ `NEL_OP_W-1:0] tt_c0_op;
  wire [`NEL_CTX_W-1:0] tt_c0_ctx;
  wire [           2:0] tt_c0_n;
  wire [           2:0] tt_c0_need;
  wire                  tt_c0_exit;
  wire [ `NEL_OP_W-1:0] tt_c1_op;
  wire [`NEL_CTX_W-1:0] tt_c1_ctx;
  wire [           2:0] tt_c1_n;
  wire [           2:0] tt_c1_need;
  wire                  tt_c1_exit;
  wire [ `NEL_OP_W-1:0] tt_re_op;
  wire [`NEL_CTX_W-1:0] tt_re_ctx;
  wire [           2:0] tt_re_n;
  wire [           2:0] tt_re_need;
  wire [           2:0] tt_push_now;
  wire [           2:0] tt_push_n;
  wire [          64:0] tt_push_word;
  wire [          63:0] tt_push_late;
  wire [           2:0] tt_byp_used;
  wire                  tt_byp_done;
  wire                  qp_bad;

  nel_ctu_tt u_tt (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .abort                 (abort),
      .log2_min_tb           (log2_min_tb_reg),
      .log2_max_tb           (log2_max_tb_reg),
      .max_th_depth_intra    (max_th_depth_intra_reg),
      .max_th_depth_inter    (max_th_depth_inter_reg),
      .bit_depth_y           (bit_depth_y_reg),
      .chroma_format         (chroma_format_reg),
      .cu_qp_delta_enabled   (cu_qp_delta_enabled_reg),
      .ts_enabled            (ts_enabled_reg),
      .sdh_enabled           (sdh_enabled_reg),
      .ts_context_enabled    (ts_context_enabled_reg),
      .implicit_rdpcm_enabled(implicit_rdpcm_enabled_reg),
      .explicit_rdpcm_enabled(explicit_rdpcm_enabled_reg),
      .log2_max_ts_minus2    (log2_max_ts_minus2_reg),
      .cu_x8                 (cu_x8_reg),
      .cu_y8                 (cu_y8_reg),
      .cu_log2               (cu_log2_reg),
      .cu_intra              (cu_intra_reg),
      .cu_nxn                (cu_nxn_reg),
      .cu_part_split         (cu_part_reg != 3'd0),
      .cu_tqb                (cu_tqb_reg),
      .mode_y                (mode_y),
      .mode_c                (mode_c),
      .active                (phase_reg == PH_TT),
      .enter                 (tt_enter),
      .step                  (step),
      .stall                 (stall_reg),
      .sel                   (sel),
      .qg_reset              (qg_reset),
      .s2_byp_bits           (s2_byp_bits),
      .s2_byp_n              (s2_byp_n),
      .rec_left              (rec_left),
      .rec_afull             (rec_afull),
      .cu_pending            (cu_pending),
      .first_op              (tt_first_op),
      .first_ctx             (tt_first_ctx),
      .first_n               (tt_first_n),
      .first_need            (tt_first_need),
      .c0_op                 (tt_c0_op),
      .c0_ctx                (tt_c0_ctx),
      .c0_n                  (tt_c0_n),
      .c0_need               (tt_c0_need),
      .c0_exit               (tt_c0_exit),
      .c1_op                 (tt_c1_op),
      .c1_ctx                (tt_c1_ctx),
      .c1_n                  (tt_c1_n),
      .c1_need               (tt_c1_need),
      .c1_exit               (tt_c1_exit),
      .re_op                 (tt_re_op),
      .re_ctx                (tt_re_ctx),
      .re_n                  (tt_re_n),
      .re_need               (tt_re_need),
      .push_now              (tt_push_now),
      .push_n                (tt_push_n),
      .push_word             (tt_push_word),
      .push_word_late        (tt_push_late),
      .byp_used              (tt_byp_used),
      .byp_done              (tt_byp_done),
      .qp_bad                (qp_bad),
      .hold                  (tt_hold),
      .owner                 (owner_res),
      .tb_done               (tb_done),
      .tb_valid              (tb_valid),
      .hand_first            (tt_hand_first),
      .tb_log2               (tb_log2),
      .tb_cidx               (tb_cidx),
      .tb_lower              (tb_lower),
      .tb_scan               (tb_scan),
      .tb_ts_allowed         (tb_ts_allowed),
      .tb_bypass             (tb_bypass),
      .tb_sdh                (tb_sdh),
      .tb_ts_ctx             (tb_ts_ctx),
      .tb_explicit           (tb_explicit),
      .tb_implicit           (tb_implicit)
  );

  // Inter prediction units
  wire                  pu_enter;
  wire                  pu_enter_skip;
  wire [           1:0] pu_enter_idx;
  wire [ `NEL_OP_W-1:0] pu_c0_op;
  wire [`NEL_CTX_W-1:0] pu_c0_ctx;
  wire [           2:0] pu_c0_n;
  wire                  pu_c0_exit;
  wire                  pu_c0_merge;
  wire [ `NEL_OP_W-1:0] pu_c1_op;
  wire [`NEL_CTX_W-1:0] pu_c1_ctx;
  wire [           2:0] pu_c1_n;
  wire                  pu_c1_exit;
  wire                  pu_c1_merge;
  wire [           2:0] pu_byp_used;
  wire                  pu_byp_done;
  wire                  mvd_bad;
  wire [      4*64-1:0] pu_word0;
  wire [      4*64-1:0] pu_word1;
  wire [           3:0] pu_long;
  wire [          63:0] pu_end_word0;
  wire [          63:0] pu_end_late;

  nel_ctu_pu u_pu (
      .clk          (clk),
      .rst_n        (rst_n),
      .abort        (abort),
      .slice_b      (slice_type_reg == SLICE_B),
      .max_merge    (max_merge_reg),
      .num_ref_l0_m1(num_ref_l0_reg),
      .num_ref_l1_m1(num_ref_l1_reg),
      .mvd_l1_zero  (mvd_l1_zero_reg),
      .cu_depth     (log2_ctb_reg[1:0] - cu_log2_reg[1:0]),
      .pu_small     (pu_small),
      .active       (phase_reg == PH_PU),
      .enter        (pu_enter),
      .enter_skip   (pu_enter_skip),
      .enter_idx    (pu_enter_idx),
      .step         (step),
      .stall        (stall_reg),
      .sel          (sel),
      .s2_byp_bits  (s2_byp_bits),
      .s2_byp_n     (s2_byp_n),
      .c0_op        (pu_c0_op),
      .c0_ctx       (pu_c0_ctx),
      .c0_n         (pu_c0_n),
      .c0_exit      (pu_c0_exit),
      .c0_merge     (pu_c0_merge),
      .c1_op        (pu_c1_op),
      .c1_ctx       (pu_c1_ctx),
      .c1_n         (pu_c1_n),
      .c1_exit      (pu_c1_exit),
      .c1_merge     (pu_c1_merge),
      .byp_used     (pu_byp_used),
      .byp_done     (pu_byp_done),
      .mvd_bad      (mvd_bad),
      .rec_word0    (pu_word0),
      .rec_word1    (pu_word1),
      .rec_long     (pu_long),
      .end_word0    (pu_end_word0),
      .end_word_late(pu_end_late)
  );

  // Bypass results of the sub-FSM that owns the group; a group selected at an error edge ends
  // after one bin, so the core stays consistent
  assign ctu_byp_used = (phase_reg == PH_SAO) ? sao_byp_used :
                        (phase_reg == PH_INTRA) ? in_byp_used :
                        (phase_reg == PH_TT) ? tt_byp_used :
                        (phase_reg == PH_PU) ? pu_byp_used : 3'd1;
  assign ctu_byp_done = (phase_reg == PH_SAO) ? sao_byp_done :
                        (phase_reg == PH_INTRA) ? in_byp_done :
                        (phase_reg == PH_TT) ? tt_byp_done :
                        (phase_reg == PH_PU) ? pu_byp_done : 1'b1;
  assign sel = (s2_op == `NEL_OP_BYP) ? ctu_byp_done :
               ((s2_op == `NEL_OP_REG) || (s2_op == `NEL_OP_TRM)) ? s2_bin : 1'b0;

  // Columns and rows of 8 samples of the CTU that lie inside the picture
  reg  [ 3:0] rem_w8_reg;
  reg  [ 3:0] rem_h8_reg;
  reg         root_split_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [14:0] width_left = {1'b0, pic_width} - ({5'd0, ctb_x} << log2_ctb_reg);
  wire [14:0] height_left = {2'b00, pic_height} - ({6'd0, ctb_y} << log2_ctb_reg);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ 3:0] ctb_size8 = 4'd1 << (log2_ctb_reg - 3'd3);
  always @(posedge clk) begin
    if (!rst_n) begin
      rem_w8_reg <= 4'd0;
      rem_h8_reg <= 4'd0;
      root_split_reg <= 1'b0;
    end else begin
      rem_w8_reg <= (width_left[14:3] >= {8'd0, ctb_size8}) ? ctb_size8 : width_left[6:3];
      rem_h8_reg <= (height_left[14:3] >= {8'd0, ctb_size8}) ? ctb_size8 : height_left[6:3];
      root_split_reg <= (width_left[14:3] >= {8'd0, ctb_size8}) &&
          (height_left[14:3] >= {8'd0, ctb_size8}) && (log2_ctb_reg > log2_min_cb_reg);
    end
  end

  // Candidates for both values of the bin in S2
  wire [`NEL_OP_W-1:0] cand_c0_op;
  wire [`NEL_CTX_W-1:0] cand_c0_ctx;
  wire [2:0] cand_c0_n;
  wire [`NEL_OP_W-1:0] cand_c1_op;
  wire [`NEL_CTX_W-1:0] cand_c1_ctx;
  wire [2:0] cand_c1_n;
  wire [4:0] cand0_phase;
  wire [4:0] cand1_phase;
  wire cand0_stall;
  wire cand1_stall;
  wire cand0_node;
  wire cand1_node;
  wire [5:0] cand0_qz;
  wire [5:0] cand1_qz;
  wire [2:0] cand0_qlog2;
  wire [2:0] cand1_qlog2;
  wire cand0_leaf;
  wire cand1_leaf;
  wire cand0_intra;
  wire cand1_intra;
  wire cand0_pcm;
  wire cand1_pcm;
  wire cand0_tt;
  wire cand1_tt;
  wire cand0_pu;
  wire cand1_pu;
  wire cand0_skip;
  wire cand1_skip;
  wire [1:0] cand0_pidx;
  wire [1:0] cand1_pidx;
  wire [3:0] ctx_choice;
  wire qn_wrap;
  wire [5:0] qn_z;
  wire [2:0] qn_log2;
  wire node_inside;
  wire node_fits;
  wire [2:0] stall_need;
  wire rec_pend_reg;
  wire [4:0] room;

  nel_ctu_cand u_cand (
      .pic_width        (pic_width),
      .pic_height       (pic_height),
      .log2_ctb         (log2_ctb_reg),
      .log2_min_cb      (log2_min_cb_reg),
      .amp_enabled      (amp_enabled_reg),
      .pcm_enabled      (pcm_enabled_reg),
      .log2_min_pcm     (log2_min_pcm_reg),
      .log2_max_pcm     (log2_max_pcm_reg),
      .tq_bypass_enabled(tq_bypass_enabled_reg),
      .entropy_sync     (entropy_sync_reg),
      .phase_reg        (phase_reg),
      .stall_reg        (stall_reg),
      .first_seg_reg    (first_seg_reg),
      .sub_start_reg    (sub_start_reg),
      .seg_dependent_reg(seg_dependent_reg),
      .ctxop_reg        (ctxop_reg),
      .sao_luma_reg     (sao_luma_reg),
      .sao_chroma_reg   (sao_chroma_reg),
      .q_z_reg          (q_z_reg),
      .q_log2_reg       (q_log2_reg),
      .cu_log2_reg      (cu_log2_reg),
      .cu_x8_reg        (cu_x8_reg),
      .cu_y8_reg        (cu_y8_reg),
      .cu_part_reg      (cu_part_reg),
      .cu_rqt_reg       (cu_rqt_reg),
      .pu_idx_reg       (pu_idx_reg),
      .pu_last          (pu_last),
      .pu_skip_reg      (pu_skip_reg),
      .rec_last_pu      (rec_last_pu),
      .max_merge_reg    (max_merge_reg),
      .slice_intra      (slice_intra),
      .rec_count        (rec_count),
      .cu_push_n        (cu_push_n),
      .cu_blocks        (cu_blocks),
      .walk_ready       (walk_ready),
      .ctb_x            (ctb_x),
      .ctb_y            (ctb_y),
      .first_in_tile    (first_in_tile),
      .row_start        (row_start),
      .second_in_row    (second_in_row),
      .left_avail       (left_avail),
      .up_avail         (up_avail),
      .tr_avail         (tr_avail),
      .rem_w8           (rem_w8_reg),
      .rem_h8           (rem_h8_reg),
      .root_split       (root_split_reg),
      .subset_after     (subset_after),
      .last_in_pic      (last_in_pic),
      .reaches_limit    (reaches_limit),
      .left_depth       (left_depth),
      .above_depth      (above_depth),
      .left_skip        (left_skip),
      .above_skip       (above_skip),
      .sao_first_op     (sao_first_op),
      .sao_first_ctx    (sao_first_ctx),
      .sao_first_n      (sao_first_n),
      .sao_c0_op        (sao_c0_op),
      .sao_c0_ctx       (sao_c0_ctx),
      .sao_c0_n         (sao_c0_n),
      .rec_pend         (rec_pend_reg),
      .sao_c0_exit      (sao_c0_exit),
      .sao_c1_op        (sao_c1_op),
      .sao_c1_ctx       (sao_c1_ctx),
      .sao_c1_n         (sao_c1_n),
      .sao_c1_exit      (sao_c1_exit),
      .in_c0_op         (in_c0_op),
      .in_c0_ctx        (in_c0_ctx),
      .in_c0_n          (in_c0_n),
      .in_c0_need       (in_c0_need),
      .in_c0_exit       (in_c0_exit),
      .in_c1_op         (in_c1_op),
      .in_c1_ctx        (in_c1_ctx),
      .in_c1_n          (in_c1_n),
      .in_c1_need       (in_c1_need),
      .in_c1_exit       (in_c1_exit),
      .in_re_op         (in_re_op),
      .in_re_ctx        (in_re_ctx),
      .in_re_n          (in_re_n),
      .in_re_need       (in_re_need),
      .in_push_now      (in_push_now),
      .tt_first_op      (tt_first_op),
      .tt_first_ctx     (tt_first_ctx),
      .tt_first_n       (tt_first_n),
      .tt_first_need    (tt_first_need),
      .tt_c0_op         (tt_c0_op),
      .tt_c0_ctx        (tt_c0_ctx),
      .tt_c0_n          (tt_c0_n),
      .tt_c0_need       (tt_c0_need),
      .tt_c0_exit       (tt_c0_exit),
      .tt_c1_op         (tt_c1_op),
      .tt_c1_ctx        (tt_c1_ctx),
      .tt_c1_n          (tt_c1_n),
      .tt_c1_need       (tt_c1_need),
      .tt_c1_exit       (tt_c1_exit),
      .tt_re_op         (tt_re_op),
      .tt_re_ctx        (tt_re_ctx),
      .tt_re_n          (tt_re_n),
      .tt_re_need       (tt_re_need),
      .tt_push_now      (tt_push_now),
      .pu_c0_op         (pu_c0_op),
      .pu_c0_ctx        (pu_c0_ctx),
      .pu_c0_n          (pu_c0_n),
      .pu_c0_exit       (pu_c0_exit),
      .pu_c0_merge      (pu_c0_merge),
      .pu_c1_op         (pu_c1_op),
      .pu_c1_ctx        (pu_c1_ctx),
      .pu_c1_n          (pu_c1_n),
      .pu_c1_exit       (pu_c1_exit),
      .pu_c1_merge      (pu_c1_merge),
      .c0_op            (cand_c0_op),
      .c0_ctx           (cand_c0_ctx),
      .c0_n             (cand_c0_n),
      .c1_op            (cand_c1_op),
      .c1_ctx           (cand_c1_ctx),
      .c1_n             (cand_c1_n),
      .c0_phase         (cand0_phase),
      .c1_phase         (cand1_phase),
      .c0_stall         (cand0_stall),
      .c1_stall         (cand1_stall),
      .c0_node          (cand0_node),
      .c1_node          (cand1_node),
      .c0_qz            (cand0_qz),
      .c1_qz            (cand1_qz),
      .c0_qlog2         (cand0_qlog2),
      .c1_qlog2         (cand1_qlog2),
      .c0_leaf          (cand0_leaf),
      .c1_leaf          (cand1_leaf),
      .c0_intra         (cand0_intra),
      .c1_intra         (cand1_intra),
      .c0_pcm           (cand0_pcm),
      .c1_pcm           (cand1_pcm),
      .c0_tt            (cand0_tt),
      .c1_tt            (cand1_tt),
      .c0_pu            (cand0_pu),
      .c1_pu            (cand1_pu),
      .c0_skip          (cand0_skip),
      .c1_skip          (cand1_skip),
      .c0_pidx          (cand0_pidx),
      .c1_pidx          (cand1_pidx),
      .ctx_choice       (ctx_choice),
      .qn_wrap          (qn_wrap),
      .qn_z             (qn_z),
      .qn_log2          (qn_log2),
      .node_inside      (node_inside),
      .node_fits        (node_fits),
      .stall_need       (stall_need),
      .room             (room)
  );
  assign ctu_c0_op  = cand_c0_op;
  assign ctu_c0_ctx = cand_c0_ctx;
  assign ctu_c0_n   = cand_c0_n;
  assign ctu_c1_op  = cand_c1_op;
  assign ctu_c1_ctx = cand_c1_ctx;
  assign ctu_c1_n   = cand_c1_n;
  // Phase control
  nel_ctu_ctl u_ctl (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .abort                 (abort),
      .log2_ctb              (log2_ctb_reg),
      .log2_min_cb           (log2_min_cb_reg),
      .cu_qp_delta_enabled   (cu_qp_delta_enabled_reg),
      .diff_cu_qp_delta_depth(diff_cu_qp_delta_depth_reg),
      .sao_enabled           (sao_enabled),
      .seg_start             (seg_start),
      .seg_dependent         (seg_dependent),
      .seg_slice_type        (seg_slice_type),
      .seg_sao_luma          (seg_sao_luma),
      .seg_sao_chroma        (seg_sao_chroma),
      .seg_max_merge         (seg_max_merge),
      .seg_num_ref_l0        (seg_num_ref_l0),
      .seg_num_ref_l1        (seg_num_ref_l1),
      .seg_mvd_l1_zero       (seg_mvd_l1_zero),
      .seg_index             (seg_index),
      .step                  (step),
      .sel                   (sel),
      .s2_byp_first          (s2_byp_bits[3]),
      .ctb_rs                (ctb_rs),
      .subset_after          (subset_after),
      .last_in_pic           (last_in_pic),
      .reaches_limit         (reaches_limit),
      .sao_word0             (sao_word0),
      .sao_present           (sao_present),
      .sao_words             (sao_words),
      .cu_push               (cu_push),
      .cu_push_n             (cu_push_n),
      .cu_push_data          (cu_push_data),
      .cu_blocks             (cu_blocks),
      .in_push_n             (in_push_n),
      .in_push_data          (in_push_data),
      .tt_push_n             (tt_push_n),
      .tt_push_word          (tt_push_word),
      .tt_push_late          (tt_push_late),
      .in_push_late          (in_push_late),
      .qp_bad                (qp_bad),
      .pu_c0_exit            (pu_c0_exit),
      .pu_c1_exit            (pu_c1_exit),
      .mvd_bad               (mvd_bad),
      .pu_word0              (pu_word0),
      .pu_word1              (pu_word1),
      .pu_long               (pu_long),
      .pu_end_word0          (pu_end_word0),
      .pu_end_late           (pu_end_late),
      .cand0_phase           (cand0_phase),
      .cand1_phase           (cand1_phase),
      .cand0_stall           (cand0_stall),
      .cand1_stall           (cand1_stall),
      .cand0_node            (cand0_node),
      .cand1_node            (cand1_node),
      .cand0_qz              (cand0_qz),
      .cand1_qz              (cand1_qz),
      .cand0_qlog2           (cand0_qlog2),
      .cand1_qlog2           (cand1_qlog2),
      .cand0_leaf            (cand0_leaf),
      .cand1_leaf            (cand1_leaf),
      .cand0_intra           (cand0_intra),
      .cand1_intra           (cand1_intra),
      .cand0_pcm             (cand0_pcm),
      .cand1_pcm             (cand1_pcm),
      .cand0_tt              (cand0_tt),
      .cand1_tt              (cand1_tt),
      .cand0_pu              (cand0_pu),
      .cand1_pu              (cand1_pu),
      .cand0_skip            (cand0_skip),
      .cand1_skip            (cand1_skip),
      .cand0_pidx            (cand0_pidx),
      .cand1_pidx            (cand1_pidx),
      .ctx_choice            (ctx_choice),
      .qn_wrap               (qn_wrap),
      .qn_z                  (qn_z),
      .qn_log2               (qn_log2),
      .node_inside           (node_inside),
      .node_fits             (node_fits),
      .stall_need            (stall_need),
      .room                  (room),
      .phase_reg             (phase_reg),
      .stall_reg             (stall_reg),
      .rec_pend_reg          (rec_pend_reg),
      .first_seg_reg         (first_seg_reg),
      .sub_start_reg         (sub_start_reg),
      .ctxop_reg             (ctxop_reg),
      .sao_luma_reg          (sao_luma_reg),
      .sao_chroma_reg        (sao_chroma_reg),
      .seg_dependent_reg     (seg_dependent_reg),
      .slice_type_reg        (slice_type_reg),
      .max_merge_reg         (max_merge_reg),
      .num_ref_l0_reg        (num_ref_l0_reg),
      .num_ref_l1_reg        (num_ref_l1_reg),
      .mvd_l1_zero_reg       (mvd_l1_zero_reg),
      .q_z_reg               (q_z_reg),
      .q_log2_reg            (q_log2_reg),
      .cu_x8_reg             (cu_x8_reg),
      .cu_y8_reg             (cu_y8_reg),
      .cu_log2_reg           (cu_log2_reg),
      .cu_tqb_reg            (cu_tqb_reg),
      .cu_nxn_reg            (cu_nxn_reg),
      .cu_intra_reg          (cu_intra_reg),
      .cu_part_reg           (cu_part_reg),
      .cu_rqt_reg            (cu_rqt_reg),
      .pu_idx_reg            (pu_idx_reg),
      .pu_skip_reg           (pu_skip_reg),
      .slice_intra           (slice_intra),
      .pu_last               (pu_last),
      .rec_last_pu           (rec_last_pu),
      .pu_small              (pu_small),
      .walk_advance          (walk_advance),
      .lb_read               (lb_read),
      .lb_latch              (lb_latch),
      .lb_write              (lb_write),
      .leaf_write            (leaf_write),
      .skip_write            (skip_write),
      .inter_fill            (inter_fill),
      .sao_ctu_start         (sao_ctu_start),
      .intra_enter           (intra_enter),
      .intra_enter_pcm       (intra_enter_pcm),
      .tt_enter              (tt_enter),
      .qg_reset              (qg_reset),
      .pu_enter              (pu_enter),
      .pu_enter_skip         (pu_enter_skip),
      .pu_enter_idx          (pu_enter_idx),
      .push_n                (push_n),
      .push_data             (push_data),
      .push_late             (push_late),
      .ctu_done              (ctu_done),
      .ctu_addr_rs           (ctu_addr_rs),
      .seg_end               (seg_end),
      .seg_err               (seg_err),
      .seg_err_code          (seg_err_code)
  );

  assign cur_ctu_rs = ctb_rs;

endmodule
