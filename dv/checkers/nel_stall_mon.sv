// Prefetch stall monitor
`include "nel_defs.vh"

package nel_stall_pkg;

  `include "nel_ctu_phase.vh"
  `include "nel_ctu_tt_phase.vh"
  `include "nel_res_phase.vh"

  // Syntax point of an operation in S2: owner, main phase and sub-phase
  typedef logic [10:0] point_t;

  // Stall cycles by reason, point before, point in the stall and point after
  longint unsigned stall_count[longint unsigned];
  longint unsigned stall_total;

  // Stalls of runs that have not reached their next operation yet, and the count since clear()
  longint unsigned open_total;
  int unsigned epoch;

  function automatic longint unsigned key_of(logic [2:0] reason, point_t last_point,
                                             point_t stall_point, point_t next_point);
    return {reason, last_point, stall_point, next_point};
  endfunction

  function automatic void clear();
    stall_count.delete();
    stall_total = 0;
    open_total  = 0;
    epoch++;
  endfunction

  function automatic void add(longint unsigned key);
    if (stall_count.exists(key)) stall_count[key]++;
    else stall_count[key] = 1;
    stall_total++;
  endfunction

  function automatic string ctu_name(logic [4:0] phase);
    case (phase)
      PH_IDLE: return "idle";
      PH_SEG: return "segment start";
      PH_CTU_START: return "CTU start";
      PH_CTU_LB: return "CTU line buffer";
      PH_CTXOP: return "context operation";
      PH_AINIT: return "decoder init";
      PH_SAO: return "sao";
      PH_CTUREC: return "CTU record";
      PH_QT_NODE: return "quadtree node";
      PH_SPLIT: return "split_cu_flag";
      PH_TQB: return "cu_transquant_bypass_flag";
      PH_PART: return "part_mode";
      PH_INTRA: return "intra";
      PH_TT: return "transform tree";
      PH_CTU_END: return "CTU end";
      PH_WPPSAVE: return "wavefront save";
      PH_EOS: return "end_of_slice_segment_flag";
      PH_SUBSET: return "end_of_subset_one_bit";
      PH_DEPSAVE: return "dependent save";
      PH_HALT: return "halt";
      PH_SKIP: return "cu_skip_flag";
      PH_PRED: return "pred_mode_flag";
      PH_PM0, PH_PM1, PH_PM2, PH_PM3: return "part_mode";
      PH_PU: return "prediction unit";
      PH_RQT: return "rqt_root_cbf";
      PH_PUREC: return "PU record";
      PH_SKIPEND: return "skip CU end";
      default: return $sformatf("phase %0d", phase);
    endcase
  endfunction

  function automatic string tt_name(logic [3:0] phase);
    case (phase)
      TP_NODE: return "transform node";
      TP_SPLIT: return "split_transform_flag";
      TP_CB: return "cbf_cb";
      TP_CR: return "cbf_cr";
      TP_CB_LOWER: return "cbf_cb of the lower block";
      TP_CR_LOWER: return "cbf_cr of the lower block";
      TP_LUMA: return "cbf_luma";
      TP_QP_PRE: return "cu_qp_delta_abs prefix";
      TP_QP_EGP: return "cu_qp_delta_abs suffix";
      TP_QP_EGS: return "cu_qp_delta_abs suffix";
      TP_QP_SIGN: return "cu_qp_delta_sign_flag";
      TP_HWAIT: return "handoff wait";
      TP_HAND: return "handoff";
      TP_RES: return "residual";
      TP_HALT: return "halt";
      default: return $sformatf("transform phase %0d", phase);
    endcase
  endfunction

  function automatic string intra_name(logic [3:0] phase);
    case (phase)
      4'd0: return "pcm_flag";
      4'd1: return "pcm_sample";
      4'd2: return "PCM decoder init";
      4'd3: return "prev_intra_luma_pred_flag";
      4'd4: return "mpm_idx";
      4'd5: return "rem_intra_luma_pred_mode";
      4'd6, 4'd7: return "intra_chroma_pred_mode";
      default: return $sformatf("intra phase %0d", phase);
    endcase
  endfunction

  function automatic string pu_name(logic [3:0] phase);
    case (phase)
      4'd0: return "merge_flag";
      4'd1, 4'd2: return "merge_idx";
      4'd3, 4'd4: return "inter_pred_idc";
      4'd5, 4'd6, 4'd7: return "ref_idx";
      4'd8, 4'd9, 4'd10, 4'd11, 4'd12, 4'd13, 4'd14: return "mvd_coding";
      default: return "mvp_flag";
    endcase
  endfunction

  function automatic string res_name(logic [4:0] phase);
    case (phase)
      P_IDLE: return "idle";
      P_START: return "start";
      P_TS: return "transform_skip_flag";
      P_LASTX: return "last_sig_coeff_x_prefix";
      P_LASTY: return "last_sig_coeff_y_prefix";
      P_LSUF: return "last_sig_coeff suffix";
      P_LASTPOS: return "last position";
      P_CSBF: return "coded_sub_block_flag";
      P_SIG: return "sig_coeff_flag";
      P_WAITG1: return "bank wait";
      P_GT1: return "greater1_flag";
      P_GT2: return "greater2_flag";
      P_SIGN: return "signs and levels";
      P_HOLD: return "range hold";
      P_TAIL: return "record tail";
      P_RET: return "return";
      P_ERR: return "error";
      default: return $sformatf("residual phase %0d", phase);
    endcase
  endfunction

  function automatic string point_name(point_t point);
    if (point[10]) return {"res ", res_name(point[4:0])};
    case (point[9:5])
      PH_TT: return {"ctu ", tt_name(point[3:0])};
      PH_INTRA: return {"ctu ", intra_name(point[3:0])};
      PH_PU: return {"ctu ", pu_name(point[3:0])};
      default: return {"ctu ", ctu_name(point[9:5])};
    endcase
  endfunction

  function automatic string reason_name(logic [2:0] reason);
    return (reason == `NEL_STALL_HANDOFF) ? "HANDOFF" : "PREFETCH";
  endfunction

  // One line per key, the largest first, at most rows lines
  function automatic void report(string label, longint unsigned busy, int rows);
    longint unsigned keys[$];
    longint unsigned key;
    bit taken[longint unsigned];
    if (stall_count.first(key)) do keys.push_back(key); while (stall_count.next(key));
    for (int row = 0; row < rows && row < keys.size(); row++) begin
      longint unsigned best = 0;
      longint unsigned best_count = 0;
      bit found = 0;
      foreach (keys[i]) begin
        if (taken.exists(keys[i])) continue;
        if (!found || stall_count[keys[i]] > best_count) begin
          best = keys[i];
          best_count = stall_count[keys[i]];
          found = 1;
        end
      end
      taken[best] = 1;
      $display("perf: %s stalls %0d (%.1f%% of busy cycles) %s, after %s, in %s, before %s", label,
               best_count, (busy > 0) ? 100.0 * real'(best_count) / real'(busy) : 0.0, reason_name(
               best[35:33]), point_name(best[32:22]), point_name(best[21:11]), point_name(
               best[10:0]));
    end
  endfunction

endpackage

module nel_stall_mon (
    input logic                 clk,
    input logic                 rst_n,
    input logic [`NEL_OP_W-1:0] s2_op,
    input logic [          2:0] s2_reason,
    input logic                 s2_fire,
    input logic                 owner_res,
    input logic                 cnt_pf_stall,
    input logic [          4:0] ctu_phase,
    input logic [          3:0] tt_phase,
    input logic [          3:0] intra_phase,
    input logic [          3:0] pu_phase,
    input logic [          4:0] res_phase
);

  import nel_stall_pkg::*;

  // Owner of the operation in S2, taken when it was selected
  logic owner_s2;
  always @(posedge clk) begin
    if (!rst_n) owner_s2 <= 1'b0;
    else if (s2_fire) owner_s2 <= owner_res;
  end

  // Syntax point of the operation in S2
  point_t point;
  always_comb begin
    if (owner_s2) point = {1'b1, 5'd0, res_phase};
    else if (ctu_phase == PH_TT) point = {1'b0, ctu_phase, 1'b0, tt_phase};
    else if (ctu_phase == PH_INTRA) point = {1'b0, ctu_phase, 1'b0, intra_phase};
    else if (ctu_phase == PH_PU) point = {1'b0, ctu_phase, 1'b0, pu_phase};
    else point = {1'b0, ctu_phase, 5'd0};
  end

  // Stall cycles of the current run, labelled once the next operation is known
  logic [2:0] run_reason[$];
  point_t run_point[$];
  int unsigned run_epoch;
  point_t last_point;
  logic pending;
  logic [2:0] pending_reason;
  point_t pending_point;

  wire stall_in_s2 = (s2_op == `NEL_OP_NONE) &&
      ((s2_reason == `NEL_STALL_PREFETCH) || (s2_reason == `NEL_STALL_HANDOFF));

  always @(posedge clk) begin
    if (!rst_n) begin
      pending = 1'b0;
      last_point = '0;
      run_epoch = epoch;
      run_reason.delete();
      run_point.delete();
    end else begin
      // Take the counter event of the previous cycle's stall
      if (pending && cnt_pf_stall) begin
        if (run_epoch != epoch) begin
          run_reason.delete();
          run_point.delete();
          run_epoch = epoch;
        end
        run_reason.push_back(pending_reason);
        run_point.push_back(pending_point);
        open_total++;
      end
      pending = 1'b0;

      // Note a stall, or close the run at the next operation
      if (stall_in_s2) begin
        pending = 1'b1;
        pending_reason = s2_reason;
        pending_point = point;
      end else if (s2_op != `NEL_OP_NONE) begin
        if (run_epoch == epoch) begin
          foreach (run_point[i]) add(key_of(run_reason[i], last_point, run_point[i], point));
          open_total -= run_point.size();
        end
        run_reason.delete();
        run_point.delete();
        last_point = point;
      end
    end
  end

  // Disable on the sampled rst_n. It is released at a clock edge, and disable iff reads current
  // values, so the last reset edge would otherwise start attempts on values sampled in reset.

  // Every counted stall has a label before the counter moves on
  a_counted_stall_noted :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) cnt_pf_stall |-> pending)
  else $error("nel_stall_mon: prefetch stall counted with no stall in S2 the cycle before");

endmodule


// Bind only where the design has its RTL hierarchy, since a netlist keeps none of the signals
`ifndef NEL_GATE_LEVEL
bind nel_eng nel_stall_mon u_nel_stall_mon (
    .clk         (clk),
    .rst_n       (rst_n),
    .s2_op       (s2_op),
    .s2_reason   (u_bin.s2_n_reg),
    .s2_fire     (s2_fire),
    .owner_res   (owner_res),
    .cnt_pf_stall(cnt_pf_stall),
    .ctu_phase   (u_ctu.phase_reg),
    .tt_phase    (u_ctu.u_tt.phase_reg),
    .intra_phase (u_ctu.u_intra.phase_reg),
    .pu_phase    (u_ctu.u_pu.phase_reg),
    .res_phase   (u_res.phase_reg)
);
`endif
