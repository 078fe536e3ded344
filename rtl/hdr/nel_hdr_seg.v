// Slice segment header group
module nel_hdr_seg #(
    parameter SPS_AW = 12
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              start,
    input  wire [       5:0] nal_type,
    input  wire [       2:0] tid,
    input  wire              first_in_au,
    input  wire              indep_seen,
    input  wire              indep_bad,
    output wire              pps_ready,
    output wire [       5:0] pps_id,
    output wire              first_flag,
    input  wire              go,
    input  wire              go_bad,
    input  wire              go_abort,
    input  wire [     127:0] sps_fields,
    input  wire [     127:0] pps_fields,
    input  wire [SPS_AW-1:0] sps_base,
    input  wire [      17:0] pic_size,
    input  wire [       4:0] addr_bits,
    input  wire [      12:0] entry_limit,
    output wire              poc_start,
    output wire [      15:0] poc_lsb,
    output wire              poc_commit,
    input  wire [      31:0] poc,
    output wire              rps_start,
    output wire              rps_load,
    output wire [       6:0] rps_idx,
    output wire [       6:0] rps_num,
    input  wire              rps_done,
    input  wire [       7:0] rps_err,
    input  wire [       4:0] rps_num_neg,
    input  wire [       4:0] rps_num_pos,
    input  wire [      15:0] rps_used,
    input  wire [     255:0] rps_delta,
    output wire              sps_ram_en,
    output wire [SPS_AW-1:0] sps_ram_addr,
    input  wire [     127:0] sps_ram_rdata,
    output wire              rec_en,
    output wire [       8:0] rec_addr,
    output wire [      63:0] rec_wdata,
    output wire              el_valid,
    output wire [       1:0] el_kind,
    output wire [       5:0] el_bits,
    input  wire              el_done,
    input  wire [      31:0] el_value,
    input  wire              el_fail,
    input  wire              el_trunc,
    output wire              busy,
    output wire              done,
    output wire              bad,
    output wire              abort,
    output wire [       7:0] err,
    output wire [      63:0] word0,
    output wire [      63:0] word2,
    output wire [      63:0] word3,
    output wire [      63:0] be0,
    output wire [      15:0] num_entry,
    output wire [      32:0] entry_total,
    output wire [       7:0] be_words,
    output wire [      17:0] seg_addr
);

  `include "nel_hdr_fields.vh"

  // Front of the header
  wire sl_el_valid;
  wire [1:0] sl_el_kind;
  wire [5:0] sl_el_bits;
  wire pocs_init;
  wire pocs_st_start;
  wire pocs_lt_start;
  wire pocs_flush;
  wire pocs_done;
  wire [8:0] pocs_word_next;
  wire [24:0] pocs_counts;
  wire [5:0] pocs_total_curr;
  wire pocs_rec_en;
  wire [8:0] pocs_rec_addr;
  wire [63:0] pocs_rec_wdata;
  wire lt_start;
  wire [15:0] slice_lsb;
  wire [3:0] lt_rd_idx;
  wire tail_start;
  wire tail_dependent;
  wire [1:0] tail_slice_type;
  wire tail_sao_luma;
  wire tail_sao_chroma;
  wire tail_tmvp;
  wire [5:0] tail_total_curr;
  wire [8:0] tail_word_start;

  // Tail of the header
  wire tl_el_valid;
  wire [1:0] tl_el_kind;
  wire [5:0] tl_el_bits;
  wire tl_rec_en;
  wire [8:0] tl_rec_addr;
  wire [63:0] tl_rec_wdata;
  wire tail_done;
  wire tail_fail;
  wire [7:0] tail_err;
  wire [8:0] tail_word_end;
  wire [63:0] tail_word0;
  wire [63:0] tail_word2;
  wire [63:0] tail_word3;
  wire [63:0] tail_be0;
  wire pwt_start;
  wire pwt_slice_b;
  wire [3:0] pwt_nref_l0_m1;
  wire [3:0] pwt_nref_l1_m1;
  wire [8:0] pwt_addr;
  wire entry_start;
  wire entry_present;
  wire entry_done;
  wire [7:0] entry_err;
  wire entry_el_valid;
  wire [1:0] entry_el_kind;
  wire [5:0] entry_el_bits;
  wire entry_rec_en;
  wire [8:0] entry_rec_addr;
  wire [63:0] entry_rec_wdata;

  // Helpers
  wire lt_busy;
  wire lt_done;
  wire [7:0] lt_err;
  wire lt_el_valid;
  wire [1:0] lt_el_kind;
  wire [5:0] lt_el_bits;
  wire [4:0] lt_total;
  wire [31:0] lt_rd_poc;
  wire lt_rd_msb;
  wire lt_rd_used;
  wire pwt_busy;
  wire pwt_done;
  wire [7:0] pwt_err;
  wire pwt_el_valid;
  wire [1:0] pwt_el_kind;
  wire [5:0] pwt_el_bits;
  wire pwt_rec_en;
  wire [8:0] pwt_rec_addr;
  wire [63:0] pwt_rec_wdata;
  wire [8:0] pwt_next_addr;
  wire [2:0] pwt_luma_denom;
  wire [2:0] pwt_chroma_denom;

  // Merge the element requests and staging writes, one owner at a time
  assign el_valid = sl_el_valid | tl_el_valid | lt_el_valid | pwt_el_valid | entry_el_valid;
  assign el_kind = ({2{sl_el_valid}} & sl_el_kind) | ({2{tl_el_valid}} & tl_el_kind) |
      ({2{lt_el_valid}} & lt_el_kind) | ({2{pwt_el_valid}} & pwt_el_kind) | ({2{entry_el_valid}} & entry_el_kind);
  assign el_bits = ({6{sl_el_valid}} & sl_el_bits) | ({6{tl_el_valid}} & tl_el_bits) |
      ({6{lt_el_valid}} & lt_el_bits) | ({6{pwt_el_valid}} & pwt_el_bits) | ({6{entry_el_valid}} & entry_el_bits);
  assign rec_en = pocs_rec_en | tl_rec_en | pwt_rec_en | entry_rec_en;
  assign rec_addr = ({9{pocs_rec_en}} & pocs_rec_addr) | ({9{tl_rec_en}} & tl_rec_addr) |
      ({9{pwt_rec_en}} & pwt_rec_addr) | ({9{entry_rec_en}} & entry_rec_addr);
  assign rec_wdata = ({64{pocs_rec_en}} & pocs_rec_wdata) | ({64{tl_rec_en}} & tl_rec_wdata) |
      ({64{pwt_rec_en}} & pwt_rec_wdata) | ({64{entry_rec_en}} & entry_rec_wdata);
  assign busy = lt_busy | pwt_busy;

  nel_hdr_slice u_slice (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (start),
      .nal_type       (nal_type),
      .tid            (tid),
      .first_in_au    (first_in_au),
      .indep_seen     (indep_seen),
      .indep_bad      (indep_bad),
      .pps_ready      (pps_ready),
      .pps_id         (pps_id),
      .first_flag     (first_flag),
      .go             (go),
      .go_bad         (go_bad),
      .go_abort       (go_abort),
      .sps_fields     (sps_fields),
      .pps_fields     (pps_fields),
      .pic_size       (pic_size),
      .addr_bits      (addr_bits),
      .poc_start      (poc_start),
      .poc_lsb        (poc_lsb),
      .poc_commit     (poc_commit),
      .rps_start      (rps_start),
      .rps_load       (rps_load),
      .rps_idx        (rps_idx),
      .rps_num        (rps_num),
      .rps_done       (rps_done),
      .rps_err        (rps_err),
      .tail_start     (tail_start),
      .tail_dependent (tail_dependent),
      .tail_slice_type(tail_slice_type),
      .tail_sao_luma  (tail_sao_luma),
      .tail_sao_chroma(tail_sao_chroma),
      .tail_tmvp      (tail_tmvp),
      .tail_total_curr(tail_total_curr),
      .tail_word_start(tail_word_start),
      .tail_done      (tail_done),
      .tail_fail      (tail_fail),
      .tail_err       (tail_err),
      .tail_word_end  (tail_word_end),
      .tail_word0     (tail_word0),
      .tail_word2     (tail_word2),
      .tail_word3     (tail_word3),
      .tail_be0       (tail_be0),
      .lt_start       (lt_start),
      .pocs_init      (pocs_init),
      .pocs_st_start  (pocs_st_start),
      .pocs_lt_start  (pocs_lt_start),
      .pocs_flush     (pocs_flush),
      .pocs_done      (pocs_done),
      .pocs_word_next (pocs_word_next),
      .pocs_counts    (pocs_counts),
      .pocs_total_curr(pocs_total_curr),
      .lt_done        (lt_done),
      .lt_err         (lt_err),
      .slice_lsb      (slice_lsb),
      .el_valid       (sl_el_valid),
      .el_kind        (sl_el_kind),
      .el_bits        (sl_el_bits),
      .el_done        (el_done),
      .el_value       (el_value),
      .el_fail        (el_fail),
      .el_trunc       (el_trunc),
      .done           (done),
      .bad            (bad),
      .abort          (abort),
      .err            (err),
      .word0          (word0),
      .word2          (word2),
      .word3          (word3),
      .be0            (be0),
      .be_words       (be_words),
      .seg_addr       (seg_addr)
  );

  nel_hdr_slice_tail u_tail (
      .clk             (clk),
      .rst_n           (rst_n),
      .start           (tail_start),
      .dependent       (tail_dependent),
      .slice_type      (tail_slice_type),
      .sao_luma        (tail_sao_luma),
      .sao_chroma      (tail_sao_chroma),
      .tmvp            (tail_tmvp),
      .total_curr      (tail_total_curr),
      .word_start      (tail_word_start),
      .sps_fields      (sps_fields),
      .pps_fields      (pps_fields),
      .entry_start     (entry_start),
      .entry_present   (entry_present),
      .entry_done      (entry_done),
      .entry_err       (entry_err),
      .pwt_start       (pwt_start),
      .pwt_slice_b     (pwt_slice_b),
      .pwt_nref_l0_m1  (pwt_nref_l0_m1),
      .pwt_nref_l1_m1  (pwt_nref_l1_m1),
      .pwt_addr        (pwt_addr),
      .pwt_done        (pwt_done),
      .pwt_err         (pwt_err),
      .pwt_next_addr   (pwt_next_addr),
      .pwt_luma_denom  (pwt_luma_denom),
      .pwt_chroma_denom(pwt_chroma_denom),
      .rec_en          (tl_rec_en),
      .rec_addr        (tl_rec_addr),
      .rec_wdata       (tl_rec_wdata),
      .el_valid        (tl_el_valid),
      .el_kind         (tl_el_kind),
      .el_bits         (tl_el_bits),
      .el_done         (el_done),
      .el_value        (el_value),
      .el_fail         (el_fail),
      .el_trunc        (el_trunc),
      .done            (tail_done),
      .fail            (tail_fail),
      .err             (tail_err),
      .word_end        (tail_word_end),
      .word0           (tail_word0),
      .word2           (tail_word2),
      .word3           (tail_word3),
      .be0             (tail_be0)
  );

  nel_hdr_pocs u_pocs (
      .clk        (clk),
      .rst_n      (rst_n),
      .init       (pocs_init),
      .st_start   (pocs_st_start),
      .lt_start   (pocs_lt_start),
      .flush      (pocs_flush),
      .poc        (poc),
      .rps_num_neg(rps_num_neg),
      .rps_num_pos(rps_num_pos),
      .rps_used   (rps_used),
      .rps_delta  (rps_delta),
      .lt_total   (lt_total),
      .lt_rd_idx  (lt_rd_idx),
      .lt_rd_poc  (lt_rd_poc),
      .lt_rd_msb  (lt_rd_msb),
      .lt_rd_used (lt_rd_used),
      .done       (pocs_done),
      .rec_en     (pocs_rec_en),
      .rec_addr   (pocs_rec_addr),
      .rec_wdata  (pocs_rec_wdata),
      .word_next  (pocs_word_next),
      .counts     (pocs_counts),
      .total_curr (pocs_total_curr)
  );

  nel_hdr_entry u_entry (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (entry_start),
      .present    (entry_present),
      .entry_limit(entry_limit),
      .done       (entry_done),
      .err        (entry_err),
      .el_valid   (entry_el_valid),
      .el_kind    (entry_el_kind),
      .el_bits    (entry_el_bits),
      .el_done    (el_done),
      .el_value   (el_value),
      .el_fail    (el_fail),
      .el_trunc   (el_trunc),
      .rec_en     (entry_rec_en),
      .rec_addr   (entry_rec_addr),
      .rec_wdata  (entry_rec_wdata),
      .num_entry  (num_entry),
      .entry_total(entry_total)
  );

  nel_hdr_lt #(
      .SPS_AW(SPS_AW)
  ) u_lt (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (lt_start),
      .num_lt_sps   (sps_fields[`SPSF_NUM_LT]),
      .log2_poc     (sps_fields[`SPSF_LOG2_POC]),
      .sps_base     (sps_base),
      .poc          (poc),
      .poc_lsb      (slice_lsb),
      .busy         (lt_busy),
      .done         (lt_done),
      .err          (lt_err),
      .el_valid     (lt_el_valid),
      .el_kind      (lt_el_kind),
      .el_bits      (lt_el_bits),
      .el_done      (el_done),
      .el_value     (el_value),
      .el_fail      (el_fail),
      .el_trunc     (el_trunc),
      .sps_ram_en   (sps_ram_en),
      .sps_ram_addr (sps_ram_addr),
      .sps_ram_rdata(sps_ram_rdata),
      .lt_total     (lt_total),
      .rd_idx       (lt_rd_idx),
      .rd_poc       (lt_rd_poc),
      .rd_msb       (lt_rd_msb),
      .rd_used      (lt_rd_used)
  );

  nel_hdr_pwt u_pwt (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (pwt_start),
      .slice_b       (pwt_slice_b),
      .nref_l0_m1    (pwt_nref_l0_m1),
      .nref_l1_m1    (pwt_nref_l1_m1),
      .word_addr     (pwt_addr),
      .busy          (pwt_busy),
      .done          (pwt_done),
      .err           (pwt_err),
      .word_next_addr(pwt_next_addr),
      .luma_denom    (pwt_luma_denom),
      .chroma_denom  (pwt_chroma_denom),
      .el_valid      (pwt_el_valid),
      .el_kind       (pwt_el_kind),
      .el_bits       (pwt_el_bits),
      .el_done       (el_done),
      .el_value      (el_value),
      .el_fail       (el_fail),
      .el_trunc      (el_trunc),
      .rec_en        (pwt_rec_en),
      .rec_addr      (pwt_rec_addr),
      .rec_wdata     (pwt_rec_wdata)
  );

endmodule
