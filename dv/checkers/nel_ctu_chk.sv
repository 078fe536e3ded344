// Coding-tree syntax unit checker
`include "nel_defs.vh"

module nel_ctu_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         abort,
    input logic [ 17:0] pic_size_ctb,
    input logic         tiles_enabled,
    input logic         seg_start,
    input logic [ 17:0] seg_addr_rs,
    input logic         ctu_done,
    input logic [ 17:0] ctu_addr_rs,
    input logic [ 17:0] cur_ctu_rs,
    input logic         seg_end,
    input logic         seg_err,
    input logic         owner_res,
    input logic [  3:0] s2_op,
    input logic         s2_fire,
    input logic [  2:0] s2_byp_n,
    input logic [  2:0] ctu_byp_used,
    input logic [  3:0] ctu_c0_op,
    input logic [  7:0] ctu_c0_ctx,
    input logic [  3:0] ctu_c1_op,
    input logic [  7:0] ctu_c1_ctx,
    input logic         sel,
    input logic         tb_valid,
    input logic [  2:0] tb_log2,
    input logic [  1:0] tb_cidx,
    input logic         tb_lower,
    input logic [  1:0] tb_scan,
    input logic         tb_ts_allowed,
    input logic         tb_bypass,
    input logic         tb_sdh,
    input logic         tb_ts_ctx,
    input logic         tb_explicit,
    input logic         tb_implicit,
    input logic         tb_done,
    input logic         ctu_rec_valid,
    input logic [ 63:0] ctu_rec_data,
    input logic         ctu_rec_last,
    input logic         rec_afull,
    input logic [  2:0] push_n,
    input logic [  3:0] rec_count,
    input logic         leaf_write,
    input logic         skip_write,
    input logic         cu_push,
    input logic [  2:0] cu_push_n,
    input logic         lb_read,
    input logic         lb_write,
    input logic [  4:0] phase_reg,
    input logic         lb_latch,
    input logic         nbr_pending,
    input logic [ 15:0] above_depth,
    input logic [ 15:0] left_depth,
    input logic [  7:0] above_skip,
    input logic [  7:0] left_skip,
    input logic [ 64:0] rec_head,
    input logic         rec_stage_hit,
    input logic         mode_fill,
    input logic         mode_fire,
    input logic         chroma_fire,
    input logic [259:0] push_data,
    input logic [259:0] push_late,
    input logic [  2:0] rec_wr_ptr,
    input logic [  2:0] rec_rd_ptr,
    input logic [  6:0] sao_late,
    input logic [ 63:0] sao_word0,
    input logic [191:0] sao_words,
    input logic         pu_late,
    input logic [  1:0] pu_late_idx,
    input logic [255:0] pu_word0,
    input logic [255:0] pu_word1,
    input logic [  3:0] pu_long,
    input logic [ 15:0] pu_abs_lead,
    input logic [ 15:0] pu_abs_suffix,
    input logic [  3:0] mode_late,
    input logic [ 39:0] mode_reg,
    input logic [ 39:0] mode_read,
    input logic         intra_fire,
    input logic [  3:0] intra_phase,
    input logic [  3:0] pcm_idx,
    input logic [ 15:0] pcm_sample,
    input logic [129:0] in_push_data
);

  localparam logic [4:0] PH_IDLE = 5'd0;
  localparam logic [4:0] PH_TT = 5'd13;
  localparam logic [3:0] IP_PCM_RAW = 4'd1;

  // Candidate selected into S2 by this edge
  logic [3:0] sel_op;
  logic [7:0] sel_ctx;
  assign sel_op  = sel ? ctu_c1_op : ctu_c0_op;
  assign sel_ctx = sel ? ctu_c1_ctx : ctu_c0_ctx;
  logic split_read;
  assign split_read = s2_fire && !owner_res && (sel_op == `NEL_OP_REG) &&
                      (sel_ctx >= `NEL_CTX_SPLIT_CU) && (sel_ctx < `NEL_CTX_TQ_BYPASS);

  // Disable on the sampled rst_n. It is released at a clock edge, and disable iff reads current
  // values, so the last reset edge would otherwise start attempts on values sampled in reset.
  // A check that reads the edge before also requires $past(rst_n), because the value sampled at
  // a reset edge is the one from before reset.

  // Neighbor depths are never read in the cycle they are written
  a_no_split_read_on_write :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) !(split_read && leaf_write));

  // Skip flags are never read in the cycle they are written
  logic skip_read;
  assign skip_read = s2_fire && !owner_res && (sel_op == `NEL_OP_REG) &&
                     (sel_ctx >= `NEL_CTX_SKIP) && (sel_ctx < `NEL_CTX_PRED_MODE);
  a_no_skip_read_on_write :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) !(skip_read && skip_write));

  // The coding unit record never shares a cycle with other words of the unit
  a_cu_push_alone :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) cu_push |->
                   ((push_n == cu_push_n) && ((push_n == 3'd2) || (push_n == 3'd3))));

  // The coding unit record is pushed only in the transform tree, so it never meets the words
  // that the other phases choose
  a_cu_push_phase :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) cu_push |-> (phase_reg == PH_TT));

  // Neighbor flags and depths written one cycle late read the same before and after they land
  a_nbr_forward :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
                   (nbr_pending && !leaf_write && !skip_write && !lb_latch) |=>
                   $stable({above_depth, left_depth, above_skip, left_skip}));

  // A late neighbor write never lands in the line buffer latch cycle, whose latch it would replace
  a_nbr_pending_latch :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) !(nbr_pending && lb_latch));

  // Every word leaves the queue as it was pushed, with the fields that the bin decodes added one
  // cycle later, whether it comes from the staged words or from storage. The shadow takes the
  // words at the push edge, as storage without the late write would.
  logic [64:0] rec_shadow  [8];
  logic [ 2:0] shadow_ptr;
  logic [ 2:0] shadow_n;
  logic [ 2:0] shadow_offset;
  logic [64:0] shadow_head;
  always_ff @(posedge clk) begin
    for (int w = 0; w < 4; w++) begin
      if (w < shadow_n) begin
        rec_shadow[shadow_ptr+w[2:0]] <= rec_shadow[shadow_ptr+w[2:0]] | push_late[w*65+:65];
      end
      if (w < push_n) begin
        rec_shadow[rec_wr_ptr+w[2:0]] <= push_data[w*65+:65];
      end
    end
    shadow_ptr <= rec_wr_ptr;
    shadow_n   <= (rst_n && !abort) ? push_n : 3'd0;
  end
  assign shadow_offset = rec_rd_ptr - shadow_ptr;
  assign shadow_head = (shadow_offset < shadow_n) ?
      (rec_shadow[rec_rd_ptr] | push_late[shadow_offset[1:0]*65+:65]) : rec_shadow[rec_rd_ptr];

  a_rec_forward :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
                   ctu_rec_valid |-> ({ctu_rec_last, ctu_rec_data} == shadow_head));

  a_rec_stage_head :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
                   (rec_stage_hit && !ctu_rec_valid && !abort) |=> $stable(rec_head));

  // Late SAO, PU and mode writes read the same before and after they land
  a_sao_forward :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
                   ((sao_late != 7'd0) && !abort) |=>
                   ((sao_late != 7'd0) || $stable({sao_word0, sao_words})));

  logic [128:0] pu_slot;
  logic [128:0] pu_slot_last;
  logic [  1:0] pu_idx_last;
  assign pu_slot = {pu_long[pu_idx_last], pu_word1[pu_idx_last*64+:64],
                    pu_word0[pu_idx_last*64+:64]};
  always_ff @(posedge clk) begin
    pu_idx_last  <= pu_late_idx;
    pu_slot_last <= {pu_long[pu_late_idx], pu_word1[pu_late_idx*64+:64],
                     pu_word0[pu_late_idx*64+:64]};
  end

  a_pu_forward :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
                   (pu_late && !abort) |=> (pu_slot == pu_slot_last));

  // The mvd suffix lies below its leading one, so the unit may OR the two
  a_pu_abs_suffix :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
                   (pu_abs_lead != 16'd0) |-> (pu_abs_suffix < pu_abs_lead));

  logic [39:0] mode_read_last;
  always_ff @(posedge clk) mode_read_last <= mode_read;

  a_mode_forward :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
                   (mode_late != 4'd0) |=> (mode_reg == mode_read_last));

  // A PCM sample word carries the three samples before it, as shifted in at their own edges
  logic        pcm_fire;
  logic [47:0] pcm_shadow;
  logic [47:0] pcm_word;
  assign pcm_fire = intra_fire && (intra_phase == IP_PCM_RAW);
  assign pcm_word = (pcm_idx[3:2] == 2'd0) ? in_push_data[65+:48] : in_push_data[0+:48];
  always_ff @(posedge clk) begin
    if (pcm_fire) begin
      pcm_shadow <= {pcm_sample, pcm_shadow[47:16]};
    end
  end

  a_pcm_forward :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
                   (pcm_fire && (pcm_idx[1:0] == 2'd3)) |-> (pcm_word == pcm_shadow));

  a_rec_head_waits :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
                   ((rec_count != 4'd0) && !ctu_rec_valid && !abort) |=> $stable(rec_head));

  // The late mode fill of an inter or PCM unit never meets a mode derivation
  a_ipm_fill_alone :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
                   mode_fill |-> !(mode_fire || chroma_fire));

  a_lb_no_read_on_write :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) !(lb_read && lb_write));

  // CTU addresses stay inside the picture
  a_ctu_in_picture :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) (phase_reg != PH_IDLE) |->
                   (cur_ctu_rs < pic_size_ctb));

  // First CTU of a segment and raster order without tiles
  logic        first_pending;
  logic [17:0] first_rs;
  logic [17:0] last_rs;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_pending <= 1'b0;
      first_rs      <= '0;
      last_rs       <= '0;
    end else begin
      if (seg_start) begin
        first_pending <= 1'b1;
        first_rs      <= seg_addr_rs;
      end else if (ctu_done) begin
        first_pending <= 1'b0;
        last_rs       <= ctu_addr_rs;
      end
    end
  end

  a_first_ctu :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) (ctu_done && first_pending) |->
                   (ctu_addr_rs == first_rs));

  a_raster_order :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
                   (ctu_done && !first_pending && !tiles_enabled) |->
                   (ctu_addr_rs == last_rs + 18'd1));

  // Bypass consumption stays within the delivered bins
  a_byp_used :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
                   (s2_fire && !owner_res && s2_op == `NEL_OP_BYP) |->
                   (ctu_byp_used >= 3'd1 && ctu_byp_used <= s2_byp_n));

  // Residual handoff
  a_tb_valid_pulse :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || abort) tb_valid |=> !tb_valid);

  a_tb_valid_owner :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || abort) tb_valid |-> owner_res);

  // The fields of the next block are loaded two cycles after a handoff
  a_tb_stable :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || abort)
                   $past(rst_n) &&
                   (owner_res && !tb_valid && !$past(tb_valid) && !$past(tb_valid, 2)) |->
                   ($stable(
      tb_log2
  ) && $stable(
      tb_cidx
  ) && $stable(
      tb_scan
  ) && $stable(
      {tb_lower, tb_ts_allowed, tb_bypass, tb_sdh, tb_ts_ctx, tb_explicit, tb_implicit}
  )));

  // Only 4:2:2 chroma has lower blocks, which are at most 16x16, and 32x32 chroma is 4:4:4 alone
  a_tb_lower_chroma :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || abort)
                   (tb_valid && tb_lower) |-> (tb_cidx != 2'd0 && tb_log2 <= 3'd4));

  // Explicit RDPCM belongs to inter CUs and implicit RDPCM to intra CUs, and bypass blocks skip no transform
  a_tb_rdpcm_kind :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || abort)
                   tb_valid |-> !(tb_explicit && tb_implicit));

  a_tb_bypass_no_skip :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || abort)
                   tb_valid |-> !(tb_bypass && tb_ts_allowed));

  a_tb_size :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || abort)
                   tb_valid |-> (tb_log2 >= 3'd2 && tb_log2 <= 3'd5));

  a_done_while_owned :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || abort)
      $past(rst_n) && tb_done |-> $past(owner_res));

  // Records: whole records, started only with room, none while the residual unit writes.
  // A record being written at an abort goes on when the queue keeps it, and the queue is
  // empty after the abort when it does not.
  logic        in_record;
  logic [11:0] words_left;
  logic        abort_last;
  always_ff @(posedge clk) begin
    abort_last <= rst_n && abort;
    if (!rst_n) begin
      in_record  <= 1'b0;
      words_left <= '0;
    end else if (ctu_rec_valid) begin
      if (!in_record) begin
        words_left <= ctu_rec_data[19:8];
        in_record  <= !ctu_rec_last;
      end else begin
        words_left <= words_left - 12'd1;
        in_record  <= !ctu_rec_last;
      end
    end else if (abort_last && (rec_count == 4'd0)) begin
      in_record <= 1'b0;
    end
  end

  // Only the TU record of a handoff may start under rec_afull, and only when rec_afull was low
  // in the cycle before, in which the handoff was selected
  logic tu_hand_start;
  assign tu_hand_start = tb_valid && (rec_count == 4'd1) && ctu_rec_last &&
                         (ctu_rec_data[7:0] == `NEL_REC_TU);

  a_record_start_room :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
                   $past(rst_n) && (ctu_rec_valid && !in_record && rec_afull)
                   |-> (tu_hand_start && $past(!rec_afull)));

  a_record_length :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) (ctu_rec_valid && !in_record) |->
                   (ctu_rec_last == (ctu_rec_data[19:8] == 12'd0)));

  a_record_last :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) (ctu_rec_valid && in_record) |->
                   (ctu_rec_last == (words_left == 12'd1)));

  a_record_not_during_residual :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      (owner_res && !tb_valid) |-> !ctu_rec_valid);

  a_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
                                                        ({1'b0, rec_count} + {2'b00, push_n} <=
                                                        5'd8 + {4'd0, ctu_rec_valid}));

  // Segment status pulses
  a_end_or_error :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) !(seg_end && seg_err));

endmodule

bind nel_ctu nel_ctu_chk u_nel_ctu_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .abort        (abort),
    .pic_size_ctb (pic_size_ctb),
    .tiles_enabled(tiles_enabled),
    .seg_start    (seg_start),
    .seg_addr_rs  (seg_addr_rs),
    .ctu_done     (ctu_done),
    .ctu_addr_rs  (ctu_addr_rs),
    .cur_ctu_rs   (cur_ctu_rs),
    .seg_end      (seg_end),
    .seg_err      (seg_err),
    .owner_res    (owner_res),
    .s2_op        (s2_op),
    .s2_fire      (s2_fire),
    .s2_byp_n     (s2_byp_n),
    .ctu_byp_used (ctu_byp_used),
    .ctu_c0_op    (ctu_c0_op),
    .ctu_c0_ctx   (ctu_c0_ctx),
    .ctu_c1_op    (ctu_c1_op),
    .ctu_c1_ctx   (ctu_c1_ctx),
    .sel          (sel),
    .tb_valid     (tb_valid),
    .tb_log2      (tb_log2),
    .tb_cidx      (tb_cidx),
    .tb_lower     (tb_lower),
    .tb_scan      (tb_scan),
    .tb_ts_allowed(tb_ts_allowed),
    .tb_bypass    (tb_bypass),
    .tb_sdh       (tb_sdh),
    .tb_ts_ctx    (tb_ts_ctx),
    .tb_explicit  (tb_explicit),
    .tb_implicit  (tb_implicit),
    .tb_done      (tb_done),
    .ctu_rec_valid(ctu_rec_valid),
    .ctu_rec_data (ctu_rec_data),
    .ctu_rec_last (ctu_rec_last),
    .rec_afull    (rec_afull),
    .push_n       (push_n),
    .rec_count    (rec_count),
    .leaf_write   (leaf_write),
    .skip_write   (skip_write),
    .cu_push      (cu_push),
    .cu_push_n    (cu_push_n),
    .lb_read      (lb_read),
    .lb_write     (lb_write),
    .phase_reg    (phase_reg),
    .lb_latch     (lb_latch),
    .nbr_pending  (u_nbr.write_pending),
    .above_depth  (above_depth),
    .left_depth   (left_depth),
    .above_skip   (above_skip),
    .left_skip    (left_skip),
    .rec_head     (u_rec.head),
    .rec_stage_hit(u_rec.stage_hit),
    .mode_fill    (u_intra.u_ipm.fill_reg),
    .mode_fire    (u_intra.u_ipm.mode_fire),
    .chroma_fire  (u_intra.u_ipm.chroma_fire),
    .push_data    (push_data),
    .push_late    (push_late),
    .rec_wr_ptr   (u_rec.wr_ptr_reg),
    .rec_rd_ptr   (u_rec.rd_ptr_reg),
    .sao_late     ({u_sao.late_ml_reg, u_sao.late_mu_reg, u_sao.late_abs_reg, u_sao.late_sign_reg,
                    u_sao.late_count_reg, u_sao.late_band_reg, u_sao.late_eo_reg}),
    .sao_word0    (sao_word0),
    .sao_words    (sao_words),
    .pu_late      (u_pu.late_word_reg),
    .pu_late_idx  (u_pu.late_idx_reg),
    .pu_word0     (pu_word0),
    .pu_word1     (pu_word1),
    .pu_long      (pu_long),
    .pu_abs_lead  (u_pu.abs_lead_reg),
    .pu_abs_suffix(u_pu.abs_suffix_reg),
    .mode_late    ({u_intra.late_mpm_reg, u_intra.late_rem_reg, u_intra.late_chroma_reg,
                    u_intra.late_clear_reg}),
    .mode_reg     ({u_intra.mpm_reg, u_intra.rem_reg, u_intra.chroma_reg}),
    .mode_read    ({u_intra.u_ipm.mpm_idx, u_intra.u_ipm.rem_mode, u_intra.u_ipm.chroma_mode}),
    .intra_fire   (u_intra.fire),
    .intra_phase  (u_intra.phase_reg),
    .pcm_idx      (u_intra.pcm_idx_reg[3:0]),
    .pcm_sample   (s2_raw),
    .in_push_data (in_push_data)
);
