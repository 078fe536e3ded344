// Residual coding owner checker
`include "nel_defs.vh"

module nel_res_chk (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     abort,
    input logic [              4:0] phase_reg,
    input logic [              3:0] s2_op,
    input logic                     s2_fire,
    input logic                     s2_bin,
    input logic [              2:0] s2_byp_n,
    input logic [              2:0] res_byp_used,
    input logic                     res_byp_done,
    input logic [              3:0] res_c0_op,
    input logic [              7:0] res_c0_ctx,
    input logic [              2:0] res_c0_n,
    input logic                     res_c0_align,
    input logic [              3:0] res_c1_op,
    input logic [              7:0] res_c1_ctx,
    input logic [              2:0] res_c1_n,
    input logic                     res_c1_align,
    input logic                     bypass_align,
    input logic                     align_reg,
    input logic                     codes_reg,
    input logic                     tb_valid,
    input logic [              2:0] tb_log2,
    input logic [              1:0] tb_cidx,
    input logic                     tb_lower,
    input logic [              1:0] tb_scan,
    input logic                     tb_ts_allowed,
    input logic                     tb_bypass,
    input logic                     tb_sdh,
    input logic                     tb_ts_ctx,
    input logic                     tb_explicit,
    input logic                     tb_implicit,
    input logic                     rice_persist,
    input logic [4*`NEL_STAT_W-1:0] stat_coeff,
    input logic                     explicit_reg,
    input logic                     bypass_reg,
    input logic                     ts_flag_reg,
    input logic                     ts_ctx_reg,
    input logic                     implicit_reg,
    input logic                     sdh_reg,
    input logic                     rdpcm_reg,
    input logic                     hide_reg,
    input logic                     sig_ts_reg,
    input logic                     tb_done,
    input logic                     res_err,
    input logic                     res_rec_valid,
    input logic [             63:0] res_rec_data,
    input logic                     res_rec_last,
    input logic                     res_rec_busy,
    input logic                     rec_afull,
    input logic                     close_we,
    input logic                     wb_reg,
    input logic [              1:0] bank_free,
    input logic                     pend_valid,
    input logic                     pend_bank_reg,
    input logic                     cur_dc,
    input logic                     stat_wr_en
);

  localparam logic [4:0] P_IDLE = 5'd0;
  localparam logic [4:0] P_TS = 5'd2;
  localparam logic [4:0] P_LASTX = 5'd3;
  localparam logic [4:0] P_LASTY = 5'd4;
  localparam logic [4:0] P_LSUF = 5'd5;
  localparam logic [4:0] P_LASTPOS = 5'd6;
  localparam logic [4:0] P_CSBF = 5'd7;
  localparam logic [4:0] P_SIG = 5'd8;
  localparam logic [4:0] P_GT1 = 5'd10;
  localparam logic [4:0] P_GT2 = 5'd11;
  localparam logic [4:0] P_SIGN = 5'd12;
  localparam logic [4:0] P_HOLD = 5'd13;
  localparam logic [4:0] P_RET = 5'd15;
  localparam logic [4:0] P_ERR = 5'd16;
  localparam logic [4:0] P_RDPCM = 5'd17;
  localparam logic [4:0] P_RDIR = 5'd18;

  wire byp_phase = (phase_reg == P_LSUF) || (phase_reg == P_SIGN);
  wire reg_phase = (phase_reg == P_TS) || (phase_reg == P_LASTX) || (phase_reg == P_LASTY) ||
      (phase_reg == P_CSBF) || (phase_reg == P_SIG) || (phase_reg == P_GT1) ||
      (phase_reg == P_GT2) || (phase_reg == P_RDPCM) || (phase_reg == P_RDIR);

  // Disable on the sampled rst_n. It is released at a clock edge, and disable iff reads current
  // values, so the last reset edge would otherwise start attempts on values sampled in reset.

  // Only a sub-block before the DC one waits in HOLD, so its exit is the next sub-block
  a_hold_not_dc :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || abort)
      (phase_reg == P_HOLD) |-> !cur_dc);

  // S2 holds the operation the phase names
  a_byp_phase_op :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || abort)
      byp_phase |-> (s2_op == `NEL_OP_BYP));

  a_reg_phase_op :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || abort)
      reg_phase |-> (s2_op == `NEL_OP_REG));

  // A held sub-block decodes no bin and waits for the record writer
  a_hold_op :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || abort)
      (phase_reg == P_HOLD) |-> (s2_op == `NEL_OP_NONE));

  // Leave the abort cycle out of the antecedent. That abort sends the phase to IDLE at the
  // next edge, and disable iff, which reads abort at current values, misses the one-cycle
  // pulse once it has fallen there.
  a_hold_until_checked :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || abort)
      ((phase_reg == P_HOLD) && res_rec_busy && !abort) |=>
      ((phase_reg == P_HOLD) || (phase_reg == P_ERR)));

  // Abort during a held sub-block's record
  c_abort_in_hold :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      (phase_reg == P_HOLD) && res_rec_busy && abort);

  // Bypass bins consumed within the delivered bins
  a_byp_used_range :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || abort)
      (byp_phase && s2_fire) |-> ((res_byp_used >= 3'd1) && (res_byp_used <= s2_byp_n)));

  // Candidates are well formed
  a_c0_form :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || abort)
      (phase_reg != P_IDLE) |->
      (((res_c0_op == `NEL_OP_REG) && (res_c0_ctx < `NEL_CTX_COUNT)) ||
       ((res_c0_op == `NEL_OP_BYP) && (res_c0_n >= 3'd1) && (res_c0_n <= 3'd4)) ||
       (res_c0_op == `NEL_OP_NONE)));

  a_c1_form :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || abort)
      (phase_reg != P_IDLE) |->
      (((res_c1_op == `NEL_OP_REG) && (res_c1_ctx < `NEL_CTX_COUNT)) ||
       ((res_c1_op == `NEL_OP_BYP) && (res_c1_n >= 3'd1) && (res_c1_n <= 3'd4)) ||
       (res_c1_op == `NEL_OP_NONE)));

  // Bypass alignment: only a BYP candidate under the picture's flag is aligned
  a_c0_align_byp :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      res_c0_align |-> (res_c0_op == `NEL_OP_BYP));

  a_c1_align_byp :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      res_c1_align |-> (res_c1_op == `NEL_OP_BYP));

  a_align_flag :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      (res_c0_align || res_c1_align) |-> align_reg);

  // Take the flag at the handoff
  logic handoff_reg;
  logic handoff_align_reg;
  always_ff @(posedge clk) begin
    handoff_reg <= rst_n && tb_valid;
    handoff_align_reg <= bypass_align;
  end

  a_align_taken :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      handoff_reg |-> (align_reg == handoff_align_reg));

  // Follow the alignment of the operation in S2 as the core loads it
  logic s2_align_reg;
  wire  s2_sel = (s2_op == `NEL_OP_BYP) ? res_byp_done : (s2_op == `NEL_OP_REG) ? s2_bin : 1'b0;
  always_ff @(posedge clk) begin
    if (!rst_n || abort) s2_align_reg <= 1'b0;
    else if (s2_fire) s2_align_reg <= s2_sel ? res_c1_align : res_c0_align;
  end

  // An aligned operation is the sign group of a sub-block that codes a remaining level, and
  // every cycle of such a group is aligned
  a_align_sign_phase :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || abort)
      s2_align_reg |-> ((phase_reg == P_SIGN) && (s2_op == `NEL_OP_BYP)));

  a_align_list :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || abort)
      s2_align_reg |-> codes_reg);

  a_align_group :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || abort)
      ((phase_reg == P_SIGN) && align_reg && codes_reg) |-> s2_align_reg);

  // Aligned groups with and without a greater-2 flag of 1
  c_align_gt2 :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n) || abort)
      (phase_reg == P_GT2) && s2_fire && s2_bin && !res_c0_align && res_c1_align);

  c_align_count :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n) || abort)
      (phase_reg == P_GT1) && s2_fire && !s2_bin && res_c0_align);

  // Handoff pulses
  a_done_in_return :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) tb_done |-> (phase_reg == P_RET));

  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) tb_valid |->
                   ((phase_reg == P_IDLE) || (phase_reg == P_RET)));

  // A bypassed block codes no transform_skip_flag, and explicit RDPCM (inter) and implicit
  // RDPCM (intra) never meet in one block
  a_ts_not_bypassed :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      tb_valid |-> !(tb_ts_allowed && tb_bypass));

  a_rdpcm_one_kind :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      tb_valid |-> !(tb_explicit && tb_implicit));

  // explicit_rdpcm_flag is coded only in a transform-skipped or bypassed block of an inter CU
  a_rdpcm_coded :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || abort)
      (phase_reg == P_RDPCM) |-> (explicit_reg && (bypass_reg || ts_flag_reg)));

  // The registers derived from the flags are settled in every phase that reads them
  wire sig_phase = (phase_reg == P_LASTPOS) || (phase_reg == P_CSBF) || (phase_reg == P_SIG) ||
      (phase_reg == P_SIGN) || (phase_reg == P_HOLD);
  wire sign_phase = (phase_reg == P_SIG) || (phase_reg == P_GT1) || (phase_reg == P_GT2) ||
      (phase_reg == P_SIGN);

  a_sig_ts_settled :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || abort)
      sig_phase |-> (sig_ts_reg == (ts_ctx_reg && (bypass_reg || ts_flag_reg))));

  a_hide_settled :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || abort)
      sign_phase |->
      (hide_reg == (sdh_reg && !bypass_reg && !rdpcm_reg && !(implicit_reg && ts_flag_reg))));

  // Only a chroma block of a 4:2:2 transform unit, at most 16x16, is a lower block
  a_lower_chroma :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) (tb_valid && tb_lower) |->
                   ((tb_cidx != 2'd0) && (tb_log2 <= 3'd4)));

  a_err_pulse :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || abort) res_err |=> !res_err);

  // Banks are never closed twice nor written out while a level is pending
  a_close_free_bank :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || abort)
      close_we |-> bank_free[wb_reg]);

  // Record framing and the almost-full check at each record start. Banks closed before an
  // abort are still written out, so framing goes on across it and the counts restart once
  // the writer has drained.
  int   words_left;
  int   records_open;
  int   closes;
  int   records;
  logic draining;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      words_left <= 0;
      closes <= 0;
      records <= 0;
      draining <= 1'b0;
    end else begin
      if (res_rec_valid) begin
        if (words_left == 0) begin
          a_header_type :
          assert (res_rec_data[7:0] == `NEL_REC_COEF)
          else $error("nel_res_chk: record type %h", res_rec_data[7:0]);
          a_header_len :
          assert ((res_rec_data[19:8] >= 12'd1) && (res_rec_data[19:8] <= 12'd4))
          else $error("nel_res_chk: record length %0d", res_rec_data[19:8]);
          a_header_afull :
          assert (!rec_afull)
          else $error("nel_res_chk: record started with rec_afull high");
          a_header_count :
          assert ((res_rec_data[48:44] >= 5'd1) && (res_rec_data[48:44] <= 5'd16) &&
                  ({7'd0, res_rec_data[48:44]} + 12'd3 >> 2 == res_rec_data[19:8]))
          else $error("nel_res_chk: record count %0d", res_rec_data[48:44]);
          a_header_lower :
          assert (!res_rec_data[50] || (res_rec_data[21:20] != 2'd0))
          else $error("nel_res_chk: lower block flag on a luma record");
          a_header_rdpcm_dir :
          assert (!res_rec_data[52] || res_rec_data[51])
          else $error("nel_res_chk: explicit_rdpcm_dir_flag without explicit_rdpcm_flag");
          a_header_reserved :
          assert (res_rec_data[63:53] == 11'd0)
          else $error("nel_res_chk: reserved header bits %h", res_rec_data[63:53]);
          a_header_not_last :
          assert (!res_rec_last)
          else $error("nel_res_chk: header word marked last");
          words_left <= int'(res_rec_data[19:8]);
          if (!draining && !abort) records <= records + 1;
        end else begin
          a_last_word :
          assert (res_rec_last == (words_left == 1))
          else $error("nel_res_chk: rec_last misplaced");
          words_left <= words_left - 1;
        end
      end
      if (abort) begin
        closes   <= 0;
        records  <= 0;
        draining <= 1'b1;
      end else begin
        if (close_we) closes <= closes + 1;
        if (!res_rec_busy) draining <= 1'b0;
      end
    end
  end

  // Every closed sub-block has given its record once the writer is idle
  a_records_match :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || abort || draining)
      (!res_rec_busy && !close_we) |-> ((records == closes) && (words_left == 0)));

  // The writer drains what it holds without a new block
  a_drain_alone :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || abort) draining |-> !close_we);

  // Records never outrun the closed sub-blocks
  a_records_behind :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || abort || draining)
      records <= closes);

  // The writer is busy from the close of a sub-block until its last word
  a_busy_on_write :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || abort)
      res_rec_valid |-> res_rec_busy);

  // A block writes its StatCoeff update by the edge of its tb_done, so never while idle
  a_stat_by_done :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || abort)
      stat_wr_en |-> (phase_reg != P_IDLE));

  // Candidates move only in a time step in which the clock rises or an early input changes.
  // A change in any other step follows the late inputs alone (s2_bin, s2_byp_bits, s2_byp_n),
  // which a testbench shows by driving them in steps of their own. A step is judged when the
  // next one starts, so the order of events within a step does not matter and no delay is
  // assumed against the clock period.
  wire [31:0] cand = {
    res_c0_align, res_c0_op, res_c0_ctx, res_c0_n, res_c1_align, res_c1_op, res_c1_ctx, res_c1_n
  };

  // Early inputs: reset, abort, the block fields, StatCoeff, S2 and rec_afull
  localparam int EARLY_W = 25 + 4 * `NEL_STAT_W;
  wire [EARLY_W-1:0] early = {
    rst_n,
    abort,
    tb_valid,
    tb_log2,
    tb_cidx,
    tb_lower,
    tb_scan,
    tb_ts_allowed,
    tb_bypass,
    tb_sdh,
    tb_ts_ctx,
    tb_explicit,
    tb_implicit,
    rice_persist,
    bypass_align,
    stat_coeff,
    s2_op,
    s2_fire,
    rec_afull
  };

  // State of the current step and the values last seen
  realtime step_at = -1.0;
  logic clk_seen;
  logic [31:0] cand_seen;
  logic [EARLY_W-1:0] early_seen;
  logic [31:0] step_cand;
  bit step_early;
  bit step_active;

  initial begin
    forever begin
      @(clk or early or cand);

      // Judge the step before this one
      if ($realtime != step_at) begin
        if (step_at >= 0.0) begin
          a_no_late_candidate :
          assert (step_early || !step_active || (cand_seen === step_cand))
          else $error("nel_res_chk: candidate changed after the early inputs");
        end
        step_at = $realtime;
        step_cand = cand_seen;
        step_early = 1'b0;
      end

      // Note a rising clock or an early input change in this step
      if (((clk === 1'b1) && (clk_seen !== 1'b1)) || (early !== early_seen)) step_early = 1'b1;
      step_active = rst_n && !abort && (phase_reg != P_IDLE) && (phase_reg != P_ERR);
      clk_seen = clk;
      early_seen = early;
      cand_seen = cand;
    end
  end

endmodule

bind nel_res nel_res_chk u_nel_res_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .abort        (abort),
    .phase_reg    (phase_reg),
    .s2_op        (s2_op),
    .s2_fire      (s2_fire),
    .s2_bin       (s2_bin),
    .s2_byp_n     (s2_byp_n),
    .res_byp_used (res_byp_used),
    .res_byp_done (res_byp_done),
    .res_c0_op    (res_c0_op),
    .res_c0_ctx   (res_c0_ctx),
    .res_c0_n     (res_c0_n),
    .res_c0_align (res_c0_align),
    .res_c1_op    (res_c1_op),
    .res_c1_ctx   (res_c1_ctx),
    .res_c1_n     (res_c1_n),
    .res_c1_align (res_c1_align),
    .bypass_align (bypass_align),
    .align_reg    (align_reg),
    .codes_reg    (codes_reg),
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
    .rice_persist (rice_persist),
    .stat_coeff   (stat_coeff),
    .explicit_reg (explicit_reg),
    .bypass_reg   (bypass_reg),
    .ts_flag_reg  (ts_flag_reg),
    .ts_ctx_reg   (ts_ctx_reg),
    .implicit_reg (implicit_reg),
    .sdh_reg      (sdh_reg),
    .rdpcm_reg    (rdpcm_reg),
    .hide_reg     (hide_reg),
    .sig_ts_reg   (sig_ts_reg),
    .tb_done      (tb_done),
    .res_err      (res_err),
    .res_rec_valid(res_rec_valid),
    .res_rec_data (res_rec_data),
    .res_rec_last (res_rec_last),
    .res_rec_busy (res_rec_busy),
    .rec_afull    (rec_afull),
    .close_we     (close_we),
    .wb_reg       (wb_reg),
    .bank_free    (bank_free),
    .pend_valid   (pend_valid),
    .pend_bank_reg(pend_bank_reg),
    .cur_dc       (cur_dc),
    .stat_wr_en   (stat_wr_en)
);

// Residual record writer checker
module nel_res_rec_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         clr,
    input logic [  1:0] state_reg,
    input logic         rbank_reg,
    input logic         rec_valid,
    input logic         start_ok,
    input logic         range_bad_reg,
    input logic         parity_reg,
    input logic [ 15:0] rd_sig,
    input logic [ 15:0] rd_rem,
    input logic [ 15:0] rd_g1,
    input logic [ 15:0] rd_g2,
    input logic [ 15:0] rd_sign,
    input logic         rd_hidden,
    input logic [  3:0] rd_first,
    input logic [ 31:0] over_reg,
    input logic [ 31:0] edge_reg,
    input logic [511:0] abs_reg,
    input logic [  3:0] sign_we_reg,
    input logic         g1_we_reg,
    input logic         g2_we_reg,
    input logic         bin_bank_reg
);

  // Recompute the parity and range of the read bank in the header cycle from the bank as it
  // stands, with the signs still in flight, and compare them with the registers formed a
  // cycle ahead
  logic parity;
  logic bad;
  logic neg;
  logic lsb;
  always_comb begin
    parity = 1'b0;
    for (int r = 0; r < 16; r++) begin
      lsb = rd_rem[r] ? abs_reg[{rbank_reg, r[3:0]}*16] : !(rd_g1[r] ^ rd_g2[r]);
      parity = parity ^ (rd_sig[r] && lsb);
    end
    bad = 1'b0;
    for (int r = 0; r < 16; r++) begin
      neg = rd_sign[r] ^ (rd_hidden && parity && (rd_first == r[3:0]));
      if (rd_sig[r] && rd_rem[r] && over_reg[{rbank_reg, r[3:0]}] &&
          !(edge_reg[{rbank_reg, r[3:0]}] && neg))
        bad = 1'b1;
    end
  end

  wire header = (state_reg == 2'd0) && start_ok;

  a_parity_ahead :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) header |-> (parity_reg == parity));

  a_range_ahead :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) header |-> (range_bad_reg == bad));

  // No greater-1 or greater-2 write is still in flight for the bank a record starts on
  a_flags_landed :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || clr) header |->
                   !((g1_we_reg || g2_we_reg) && (bin_bank_reg == rbank_reg)));

  // A sign write is in flight for that bank only when the record starts right after its close
  a_signs_in_flight :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || clr)
      (header && (sign_we_reg != 4'd0) && (bin_bank_reg == rbank_reg)) |-> (rd_rem == 16'd0));

  a_valid_on_start :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) (state_reg == 2'd0) |->
                   (rec_valid == (start_ok && !range_bad_reg)));

endmodule

bind nel_res_rec nel_res_rec_chk u_nel_res_rec_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .clr          (clr),
    .state_reg    (state_reg),
    .rbank_reg    (rbank_reg),
    .rec_valid    (rec_valid),
    .start_ok     (start_ok),
    .range_bad_reg(range_bad_reg),
    .parity_reg   (parity_reg),
    .rd_sig       (rd_sig),
    .rd_rem       (rd_rem),
    .rd_g1        (rd_g1),
    .rd_g2        (rd_g2),
    .rd_sign      (rd_sign),
    .rd_hidden    (rd_hidden),
    .rd_first     (rd_first),
    .over_reg     (over_reg),
    .edge_reg     (edge_reg),
    .abs_reg      (abs_reg),
    .sign_we_reg  (sign_we_reg),
    .g1_we_reg    (g1_we_reg),
    .g2_we_reg    (g2_we_reg),
    .bin_bank_reg (bin_bank_reg)
);
