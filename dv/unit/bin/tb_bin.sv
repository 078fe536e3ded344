// Bin pipeline core testbench
`timescale 1ns / 1ps
`include "nel_defs.vh"

module tb_bin;

  localparam int MAX_OPS = 200000;
  localparam int MAX_BYTES = 400000;
  localparam int MAX_CASES = 8192;
  localparam int HANG_LIMIT = 4000;
  localparam int KIND_PERF_REG = 1;
  localparam int KIND_PERF_BYP = 2;
  localparam int KIND_ALIGN_FIRST = 9;
  localparam int KIND_ALIGN_PERF = 10;
  localparam int KIND_ALIGN_STARVED = 12;
  localparam int KIND_COLD_RESET = 14;
  localparam int KIND_COLD_LOAD = 15;
  localparam int NUM_CTX = `NEL_CTX_COUNT;
  localparam int NUM_PERF = 3;
  localparam int NUM_RESETS = 4;
  localparam int STARVED_GAP = 85;
  localparam logic [2:0] STALL_IDLE = 3'd7;

  // Operation and byte tables written by the stream generator
  int          op_kind    [  MAX_OPS];
  int          op_ctx     [  MAX_OPS];
  int          op_n       [  MAX_OPS];
  int          op_cnt     [  MAX_OPS];
  logic [31:0] op_val     [  MAX_OPS];
  int          alt_kind   [  MAX_OPS];
  int          alt_ctx    [  MAX_OPS];
  int          alt_n      [  MAX_OPS];
  int          op_qp      [  MAX_OPS];
  int          op_itype   [  MAX_OPS];
  int          op_err     [  MAX_OPS];
  int          op_case    [  MAX_OPS];
  logic        op_align   [  MAX_OPS];
  logic        alt_align  [  MAX_OPS];
  logic        save_after [  MAX_OPS];
  logic        wpp_stale  [  MAX_OPS];
  logic        dep_stale  [  MAX_OPS];
  int          case_kind  [MAX_CASES];
  int          case_op    [MAX_CASES];
  int          case_byte  [MAX_CASES];
  int          case_expect[MAX_CASES];
  int          case_bins  [MAX_CASES];
  logic        case_skip  [MAX_CASES];
  logic        case_end   [MAX_CASES];
  logic [ 7:0] by_tab     [MAX_BYTES];
  logic        sub_tab    [MAX_BYTES];
  logic        seg_tab    [MAX_BYTES];
  int          byte_case  [MAX_BYTES];
  int          nops;
  int          plain_ops;
  int          cold_ops;
  int          nbytes;
  int          ncases;

  // Clock and reset
  logic        clk;
  logic        rst_n;
  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Core ports
  logic                  abort = 1'b0;
  logic                  halt = 1'b0;
  logic                  by_valid;
  logic                  by_ready;
  logic [           7:0] by_data;
  logic                  by_sub_last;
  logic                  by_seg_last;
  logic [           6:0] seg_qp;
  logic [           1:0] init_type;
  logic [ `NEL_OP_W-1:0] c0_op;
  logic [`NEL_CTX_W-1:0] c0_ctx;
  logic [           2:0] c0_n;
  logic                  c0_align;
  logic [ `NEL_OP_W-1:0] c1_op;
  logic [`NEL_CTX_W-1:0] c1_ctx;
  logic [           2:0] c1_n;
  logic                  c1_align;
  logic [           2:0] byp_used;
  logic                  byp_done;
  logic [ `NEL_OP_W-1:0] s2_op;
  logic                  s2_fire;
  logic                  s2_bin;
  logic [           3:0] s2_byp_bits;
  logic [           2:0] s2_byp_n;
  logic [          15:0] s2_raw;
  logic                  core_err;
  logic [           7:0] core_err_code;
  logic                  cnt_reg;
  logic [           2:0] cnt_byp;
  logic                  cnt_trm;
  logic                  cnt_pf_stall;
  logic                  cnt_fd_stall;
  logic                  cnt_rc_stall;
  logic [          23:0] stat_coeff;
  logic                  stat_wr_en;
  logic [           1:0] stat_wr_idx;
  logic [           5:0] stat_wr_value;

  nel_bin dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .abort        (abort),
      .halt         (halt),
      .stop         (1'b0),
      .by_valid     (by_valid),
      .by_ready     (by_ready),
      .by_data      (by_data),
      .by_sub_last  (by_sub_last),
      .by_seg_last  (by_seg_last),
      .seg_qp       (seg_qp),
      .init_type    (init_type),
      .c0_op        (c0_op),
      .c0_ctx       (c0_ctx),
      .c0_n         (c0_n),
      .c0_align     (c0_align),
      .c1_op        (c1_op),
      .c1_ctx       (c1_ctx),
      .c1_n         (c1_n),
      .c1_align     (c1_align),
      .byp_used     (byp_used),
      .byp_done     (byp_done),
      .s2_op        (s2_op),
      .s2_fire      (s2_fire),
      .s2_bin       (s2_bin),
      .s2_byp_bits  (s2_byp_bits),
      .s2_byp_n     (s2_byp_n),
      .s2_raw       (s2_raw),
      .core_err     (core_err),
      .core_err_code(core_err_code),
      .cnt_reg      (cnt_reg),
      .cnt_byp      (cnt_byp),
      .cnt_trm      (cnt_trm),
      .cnt_pf_stall (cnt_pf_stall),
      .cnt_fd_stall (cnt_fd_stall),
      .cnt_rc_stall (cnt_rc_stall),
      .stat_coeff   (stat_coeff),
      .stat_wr_en   (stat_wr_en),
      .stat_wr_idx  (stat_wr_idx),
      .stat_wr_value(stat_wr_value)
  );

  // Owner state
  int     cur = -1;
  int     nxt = 0;
  int     grp_bins = 0;
  int     cont_n = 4;
  int     part_limit = 4;
  logic   gap = 1'b0;
  int     bp = 0;
  int     idle_cycles = 0;
  int     passed = 0;
  int     failed = 0;
  int     errors_seen = 0;
  int     resets_done = 0;
  int     cold_resets = 0;
  logic   cold_deposit = 1'b0;
  int     reset_at             [NUM_RESETS];
  int     reset_hold = 0;
  logic   perf_now;
  int     perf_slot;
  logic   starve_now;
  int     cnt_case = -1;
  longint cycle = 0;

  // Throughput per perf case
  longint perf_start           [NUM_PERF+1] = '{0, 0, 0, 0};
  longint perf_cycles          [NUM_PERF+1] = '{0, 0, 0, 0};
  longint perf_bins            [NUM_PERF+1] = '{0, 0, 0, 0};
  logic   perf_on              [NUM_PERF+1] = '{1'b0, 1'b0, 1'b0, 1'b0};

  // Aligned bypass events
  logic   reg_fired = 1'b0;
  int     align_checks = 0;
  int     align_first = 0;
  int     align_first_four = 0;
  int     align_repeat = 0;
  int     align_starved = 0;
  int     align_long = 0;
  int     align_errors = 0;
  int     plain_first = 0;

  function automatic int perf_index(int kind);
    case (kind)
      KIND_PERF_REG: return 1;
      KIND_PERF_BYP: return 2;
      KIND_ALIGN_PERF: return 3;
      default: return 0;
    endcase
  endfunction

  function automatic int next_case_op(int k);
    int c;
    c = op_case[k] + 1;
    while (c < ncases && case_op[c] < 0) c++;
    return (c < ncases) ? case_op[c] : nops;
  endfunction

  function automatic int next_case_byte(int k);
    int c;
    c = op_case[k] + 1;
    while (c < ncases && case_byte[c] < 0) c++;
    return (c < ncases) ? case_byte[c] : nbytes;
  endfunction

  // Tell whether the core may be reset at operation k, so that no later load meets a set
  // that the reset cleared and the generator still holds
  function automatic logic reset_keeps_sets(int k);
    int r;
    r = next_case_op(k);
    return (r >= nops) || (!wpp_stale[r] && !dep_stale[r]);
  endfunction

  // Load the generator output
  initial begin
    int fd;
    int code;
    int kind, ctx, n, cnt, akind, actx, an, qp, itype, err, cid, ckind, align, aalign;
    int sub, seg;
    logic [31:0] val;
    logic [7:0] data;
    string tag;
    nops   = 0;
    nbytes = 0;
    ncases = 0;
    for (int i = 0; i < MAX_CASES; i++) begin
      case_op[i]     = -1;
      case_byte[i]   = -1;
      case_kind[i]   = 0;
      case_expect[i] = 0;
      case_bins[i]   = 0;
      case_skip[i]   = 1'b0;
      case_end[i]    = 1'b0;
    end
    fd = $fopen("ops.txt", "r");
    if (fd == 0) $fatal(1, "tb_bin: cannot open ops.txt");
    while (!$feof(
        fd
    )) begin
      code = $fscanf(
          fd,
          "O %d %d %d %d %h %d %d %d %d %d %d %d %d %d %d\n",
          kind,
          ctx,
          n,
          cnt,
          val,
          akind,
          actx,
          an,
          qp,
          itype,
          err,
          cid,
          ckind,
          align,
          aalign
      );
      if (code != 15) break;
      op_kind[nops] = kind;
      op_ctx[nops] = ctx;
      op_n[nops] = n;
      op_cnt[nops] = cnt;
      op_val[nops] = val;
      alt_kind[nops] = akind;
      alt_ctx[nops] = actx;
      alt_n[nops] = an;
      op_qp[nops] = qp;
      op_itype[nops] = itype;
      op_err[nops] = err;
      op_case[nops] = cid;
      op_align[nops] = align[0];
      alt_align[nops] = aalign[0];
      if (case_op[cid] < 0) case_op[cid] = nops;
      case_kind[cid] = ckind;
      if (cid + 1 > ncases) ncases = cid + 1;
      nops++;
    end
    $fclose(fd);

    // Count the bins that each case decodes, a faulting terminate bin of 1 included
    plain_ops = nops;
    cold_ops  = nops;
    for (int k = nops - 1; k >= 0; k--) begin
      if (case_kind[op_case[k]] >= KIND_ALIGN_FIRST) plain_ops = k;
      if (case_kind[op_case[k]] >= KIND_COLD_RESET) cold_ops = k;
    end
    for (int k = 0; k < nops; k++) begin
      if (op_err[k] == 0) begin
        if (op_kind[k] == `NEL_OP_REG || op_kind[k] == `NEL_OP_TRM) case_expect[op_case[k]]++;
        if (op_kind[k] == `NEL_OP_BYP) case_expect[op_case[k]] += op_cnt[k];
      end else if (op_kind[k] == `NEL_OP_TRM && op_val[k][0]) begin
        case_expect[op_case[k]]++;
      end
    end

    // Mark the operations that a save of the same case still follows
    for (int k = nops - 1; k >= 0; k--) begin
      save_after[k] = (op_kind[k] == `NEL_OP_WPP_SAVE) || (op_kind[k] == `NEL_OP_DEP_SAVE)
          || ((k + 1 < nops) && (op_case[k+1] == op_case[k]) && save_after[k+1]);
    end

    // Mark the operations from which a load of a set comes before any save of it; the cold
    // reset clears both sets, as the generator expects
    for (int k = nops - 1; k >= 0; k--) begin
      if (case_kind[op_case[k]] == KIND_COLD_RESET) begin
        wpp_stale[k] = 1'b0;
        dep_stale[k] = 1'b0;
      end else begin
        wpp_stale[k] = (op_kind[k] == `NEL_OP_WPP_LOAD)
            || ((op_kind[k] != `NEL_OP_WPP_SAVE) && (k + 1 < nops) && wpp_stale[k+1]);
        dep_stale[k] = (op_kind[k] == `NEL_OP_DEP_LOAD)
            || ((op_kind[k] != `NEL_OP_DEP_SAVE) && (k + 1 < nops) && dep_stale[k+1]);
      end
    end
    fd = $fopen("bytes.txt", "r");
    if (fd == 0) $fatal(1, "tb_bin: cannot open bytes.txt");
    while (!$feof(
        fd
    )) begin
      code = $fscanf(fd, "B %h %d %d %d\n", data, sub, seg, cid);
      if (code != 4) break;
      by_tab[nbytes] = data;
      sub_tab[nbytes] = sub[0];
      seg_tab[nbytes] = seg[0];
      byte_case[nbytes] = cid;
      if (case_byte[cid] < 0) case_byte[cid] = nbytes;
      nbytes++;
    end
    $fclose(fd);
    $display("tb_bin: %0d operations, %0d bytes, %0d cases", nops, nbytes, ncases - 1);
  end

  // Present both candidates from registered owner state
  task automatic set_op(input int k, output logic [3:0] op, output logic [7:0] ctx,
                        output logic [2:0] n, output logic align);
    if (k < nops) begin
      op    = op_kind[k][3:0];
      ctx   = op_ctx[k][7:0];
      n     = op_n[k][2:0];
      align = op_align[k];
    end else begin
      op    = `NEL_OP_NONE;
      ctx   = 8'd0;
      n     = STALL_IDLE;
      align = 1'b0;
    end
  endtask

  always_comb begin
    c0_op    = `NEL_OP_NONE;
    c0_ctx   = 8'd0;
    c0_n     = STALL_IDLE;
    c0_align = 1'b0;
    c1_op    = `NEL_OP_NONE;
    c1_ctx   = 8'd0;
    c1_n     = STALL_IDLE;
    c1_align = 1'b0;
    if (cur < 0) begin
      set_op(nxt, c0_op, c0_ctx, c0_n, c0_align);
    end else begin
      case (op_kind[cur])
        `NEL_OP_BYP: begin
          c0_op    = `NEL_OP_BYP;
          c0_n     = cont_n[2:0];
          c0_align = op_align[cur];
          set_op(cur + 1, c1_op, c1_ctx, c1_n, c1_align);
        end
        `NEL_OP_REG, `NEL_OP_TRM: begin
          if (op_val[cur][0]) begin
            set_op(cur + 1, c1_op, c1_ctx, c1_n, c1_align);
            c0_op    = alt_kind[cur][3:0];
            c0_ctx   = alt_ctx[cur][7:0];
            c0_n     = alt_n[cur][2:0];
            c0_align = alt_align[cur];
          end else begin
            set_op(cur + 1, c0_op, c0_ctx, c0_n, c0_align);
            c1_op    = alt_kind[cur][3:0];
            c1_ctx   = alt_ctx[cur][7:0];
            c1_n     = alt_n[cur][2:0];
            c1_align = alt_align[cur];
          end
        end
        default: begin
          set_op(cur + 1, c0_op, c0_ctx, c0_n, c0_align);
          c1_op    = alt_kind[cur][3:0];
          c1_ctx   = alt_ctx[cur][7:0];
          c1_n     = alt_n[cur][2:0];
          c1_align = alt_align[cur];
        end
      endcase
    end
  end

  // Consume bypass bins as the owner's bypass FSM would
  always_comb begin
    int remaining;
    int used;
    byp_used = 3'd0;
    byp_done = 1'b0;
    if (cur >= 0 && s2_op == `NEL_OP_BYP) begin
      remaining = op_cnt[cur] - grp_bins;
      used = int'(s2_byp_n);
      if (part_limit < used) used = part_limit;
      if (remaining < used) used = remaining;
      byp_used = used[2:0];
      byp_done = (used == remaining);
    end
  end

  always_comb begin
    int k;
    k = (cur >= 0) ? cur : nxt;
    if (k >= nops) k = nops - 1;
    seg_qp = op_qp[k][6:0];
    init_type = op_itype[k][1:0];
    perf_slot = perf_index(case_kind[op_case[k]]);
    perf_now = (perf_slot != 0);
    starve_now = (case_kind[op_case[k]] == KIND_ALIGN_STARVED);
  end

  // Offer bytes with random gaps
  assign by_valid    = !abort && rst_n && (bp < nbytes) && !gap;
  assign by_data     = (bp < nbytes) ? by_tab[bp] : 8'h00;
  assign by_sub_last = (bp < nbytes) ? sub_tab[bp] : 1'b0;
  assign by_seg_last = (bp < nbytes) ? seg_tab[bp] : 1'b0;

  task automatic fail(input string msg);
    failed++;
    if (failed <= 20)
      $error(
          "tb_bin: %s (op %0d, case %0d, cycle %0d)",
          msg,
          cur,
          (cur >= 0) ? op_case[cur] : -1,
          cycle
      );
  endtask

  // Skip the rest of the current case after an abort or a reset. The cold reset case holds no
  // bytes, so the bytes taken while it ran belong to the next case and are offered again.
  task automatic skip_case();
    int k;
    k = (cur >= 0) ? cur : nxt;
    if (k >= nops) k = nops - 1;
    nxt <= next_case_op(k);
    if (bp < next_case_byte(k) || case_kind[op_case[k]] == KIND_COLD_RESET) bp <= next_case_byte(k);
    cur <= -1;
    grp_bins <= 0;
  endtask

  // Check every result and advance the owner
  always @(posedge clk) begin
    cycle <= cycle + 1;

    // Add the counted bins to the case of the operation that S2 held a cycle before
    if (cnt_case >= 0)
      case_bins[cnt_case] <= case_bins[cnt_case] + int'(cnt_reg) + int'(cnt_byp) + int'(cnt_trm);
    cnt_case <= (rst_n && cur >= 0) ? op_case[cur] : -1;

    if (reset_hold > 0) begin
      reset_hold <= reset_hold - 1;
      if (reset_hold == 1) skip_case();
    end
    if (!rst_n) begin
      abort        <= 1'b0;
      gap          <= 1'b0;
      cold_deposit <= 1'b0;
    end else if (cur >= 0 && case_kind[op_case[cur]] == KIND_COLD_RESET) begin
      // Reset for three cycles with power-up values in the saved sets, then resume at the
      // loads of the next case
      reset_hold              <= 3;
      cold_deposit            <= 1'b1;
      cold_resets             <= cold_resets + 1;
      case_skip[op_case[cur]] <= 1'b1;
    end else if (resets_done < NUM_RESETS && cur >= 0 && cur >= reset_at[resets_done] && !perf_now
                 && op_err[cur] == 0 && !save_after[cur] && case_kind[op_case[cur]] < KIND_COLD_RESET
                 && reset_keeps_sets(cur)) begin
      // Reset under traffic for one cycle or three, then resume at the next case; the skipped
      // part holds no save, and no later load precedes a save of its set
      reset_hold              <= (resets_done % 2 == 0) ? 1 : 3;
      resets_done             <= resets_done + 1;
      case_skip[op_case[cur]] <= 1'b1;
    end else begin
      abort <= 1'b0;
      if (by_valid && !by_ready) gap <= gap;
      else gap <= perf_now ? 1'b0 : ($urandom_range(0, 99) < (starve_now ? STARVED_GAP : 15));
      if (by_valid && by_ready) bp <= bp + 1;
      part_limit <= perf_now ? 4 : $urandom_range(1, 4);

      // Count throughput over the perf cases
      for (int p = 1; p <= NUM_PERF; p++) begin
        if (perf_on[p])
          perf_bins[p] <= perf_bins[p] + longint'(cnt_reg) + longint'(cnt_byp) + longint'(cnt_trm);
      end

      if (abort) begin
        skip_case();
      end else if (cur < 0) begin
        if (core_err) fail("error while idle");
        if (s2_fire && nxt < nops) begin
          cur <= nxt;
          cont_n <= perf_now ? 4 : $urandom_range(1, 4);
        end
      end else begin
        idle_cycles <= s2_fire ? 0 : idle_cycles + 1;
        if (s2_op != op_kind[cur][3:0]) begin
          fail($sformatf("S2 holds op %0d, expected %0d", s2_op, op_kind[cur]));
          abort <= 1'b1;
        end else if (core_err) begin
          if (op_err[cur] == 0) fail($sformatf("unexpected error 0x%02x", core_err_code));
          else if (core_err_code != op_err[cur][7:0])
            fail($sformatf("error 0x%02x, expected 0x%02x", core_err_code, op_err[cur]));
          else begin
            passed++;
            errors_seen++;
            if (op_err[cur] == `NEL_ERR_ALIGN_OFFSET) align_errors++;
            case_end[op_case[cur]] <= 1'b1;
            if (op_kind[cur] == `NEL_OP_BYP)
              case_expect[op_case[cur]] <= case_expect[op_case[cur]] + grp_bins;
          end
          abort <= 1'b1;
        end else if (idle_cycles > HANG_LIMIT) begin
          fail("no progress");
          abort <= 1'b1;
        end else if (s2_fire) begin
          if (op_err[cur] != 0 && (op_kind[cur] != `NEL_OP_BYP || byp_done))
            fail("operation expected to fail completed");
          if (op_err[cur] == `NEL_ERR_ALIGN_OFFSET)
            fail("aligned operation fired with ivlOffset of 256 or more");
          case (op_kind[cur])
            `NEL_OP_REG, `NEL_OP_TRM: begin
              if (s2_bin != op_val[cur][0])
                fail($sformatf("bin %0d, expected %0d", s2_bin, op_val[cur][0]));
              else passed++;
            end
            `NEL_OP_BYP: begin
              for (int j = 0; j < int'(byp_used); j++) begin
                if (s2_byp_bits[3-j] != op_val[cur][op_cnt[cur]-1-(grp_bins+j)]) begin
                  fail($sformatf("bypass bin %0d of group", grp_bins + j));
                end else begin
                  passed++;
                end
              end
            end
            `NEL_OP_RAW: begin
              if (s2_raw != op_val[cur][15:0])
                fail($sformatf("raw 0x%04x, expected 0x%04x", s2_raw, op_val[cur][15:0]));
              else passed++;
            end
            default: begin
            end
          endcase

          // Measure the perf cases from their init to their end of segment
          if (op_kind[cur] == `NEL_OP_INIT && perf_slot != 0) begin
            perf_on[perf_slot]    <= 1'b1;
            perf_start[perf_slot] <= cycle;
          end
          if (op_kind[cur] == `NEL_OP_TRM && op_val[cur][0] && op_ctx[cur] == 0 && perf_slot != 0
              && perf_on[perf_slot]) begin
            perf_on[perf_slot]     <= 1'b0;
            perf_cycles[perf_slot] <= cycle - perf_start[perf_slot];
          end

          // Close the case after its last operation
          if ((op_kind[cur] != `NEL_OP_BYP || byp_done) && op_err[cur] == 0
              && (cur + 1 >= nops || op_case[cur+1] != op_case[cur]))
            case_end[op_case[cur]] <= 1'b1;
          if (op_kind[cur] == `NEL_OP_BYP && op_align[cur] && byp_done && op_cnt[cur] > 16)
            align_long++;

          if (op_kind[cur] == `NEL_OP_BYP && !byp_done) begin
            grp_bins <= grp_bins + int'(byp_used);
            cont_n   <= perf_now ? 4 : $urandom_range(1, 4);
          end else begin
            grp_bins <= 0;
            cont_n <= perf_now ? 4 : $urandom_range(1, 4);
            cur <= (cur + 1 < nops) ? cur + 1 : -1;
            if (cur + 1 >= nops) nxt <= nops;
          end
        end
      end
    end
  end

  assign rst_n = (reset_hold == 0) && (cycle > 4);

  // Check the bins resolved per cycle: an aligned operation takes the least of n, 4 and the
  // bits buffered, and an unaligned one takes a single bin right after a regular bin
  always @(posedge clk) begin
    int   expect_n;
    logic byp_now;
    reg_fired <= rst_n && s2_fire && (s2_op == `NEL_OP_REG);
    byp_now = rst_n && !abort && !core_err && cur >= 0 && s2_op == `NEL_OP_BYP;
    if (byp_now && op_kind[cur] == `NEL_OP_BYP && op_align[cur]) begin
      expect_n = int'(dut.s2_n_reg);
      if (expect_n > 4) expect_n = 4;
      if (int'(dut.fd_bits) < expect_n) expect_n = int'(dut.fd_bits);
      if (int'(s2_byp_n) != expect_n)
        fail($sformatf("aligned bypass resolves %0d bins, expected %0d", s2_byp_n, expect_n));
      else align_checks <= align_checks + 1;
      if (grp_bins == 0 && reg_fired) begin
        align_first <= align_first + 1;
        if (s2_byp_n == 3'd4) align_first_four <= align_first_four + 1;
      end
      if (grp_bins == 0 && dut.u_ade.range_reg == 9'd256) align_repeat <= align_repeat + 1;
      if (expect_n < 4 && expect_n < int'(dut.s2_n_reg)) align_starved <= align_starved + 1;
    end else if (byp_now && op_kind[cur] == `NEL_OP_BYP && grp_bins == 0 && reg_fired) begin
      if (s2_byp_n > 3'd1)
        fail($sformatf("bypass after a regular bin resolves %0d bins", s2_byp_n));
      else plain_first <= plain_first + 1;
    end
  end

  // StatCoeff counters: predict INIT and the copies from S2 as the core sequences them,
  // and write the counters at random in the other cycles
  localparam int STAT_MAX = 56;
  localparam int COPY_KINDS = 4;
  localparam string COPY_NAMES[COPY_KINDS] = '{"WPP_SAVE", "WPP_LOAD", "DEP_SAVE", "DEP_LOAD"};

  logic       load_phase = 1'b0;
  logic       init_busy = 1'b0;
  logic       wr_want = 1'b0;
  logic [1:0] wr_idx_next = 2'd0;
  logic [5:0] wr_value_next = 6'd0;
  logic       init_now;
  logic       copy_now;
  int         copy_kind;
  logic [3:0] source_nonzero;
  logic       mismatch;
  logic [5:0] model_work           [         4];
  logic [5:0] model_wpp            [         4];
  logic [5:0] model_dep            [         4];
  logic [3:0] known_work = 4'd0;
  logic [3:0] known_wpp = 4'd0;
  logic [3:0] known_dep = 4'd0;
  logic       wrote_last = 1'b0;
  int         copied_last = -1;
  logic       event_last = 1'b0;
  int         stat_passed = 0;
  int         stat_writes = 0;
  int         init_clears = 0;
  int         init_after = 0;
  int         copies_seen          [COPY_KINDS] = '{0, 0, 0, 0};
  int         copies_full          [COPY_KINDS] = '{0, 0, 0, 0};
  int         writes_before        [COPY_KINDS] = '{0, 0, 0, 0};
  int         writes_after         [COPY_KINDS] = '{0, 0, 0, 0};

  function automatic int copy_index(logic [3:0] op);
    case (op)
      `NEL_OP_WPP_SAVE: return 0;
      `NEL_OP_WPP_LOAD: return 1;
      `NEL_OP_DEP_SAVE: return 2;
      default: return 3;
    endcase
  endfunction

  function automatic logic [3:0] nonzero(logic [5:0] set[4], logic [3:0] known);
    for (int i = 0; i < 4; i++) nonzero[i] = known[i] && (set[i] != 6'd0);
  endfunction

  always_comb begin
    init_now = (s2_op == `NEL_OP_INIT) && !init_busy && !core_err;
    copy_now = (((s2_op == `NEL_OP_WPP_LOAD) || (s2_op == `NEL_OP_DEP_LOAD)) && !load_phase && !core_err)
        || (((s2_op == `NEL_OP_WPP_SAVE) || (s2_op == `NEL_OP_DEP_SAVE)) && s2_fire);
    copy_kind = copy_index(s2_op);
    case (copy_kind)
      1: source_nonzero = nonzero(model_wpp, known_wpp);
      3: source_nonzero = nonzero(model_dep, known_dep);
      default: source_nonzero = nonzero(model_work, known_work);
    endcase
  end

  assign stat_wr_en    = rst_n && wr_want && !init_now && !copy_now;
  assign stat_wr_idx   = wr_idx_next;
  assign stat_wr_value = wr_value_next;

  always @(posedge clk) begin
    // Compare the working counters that the model knows, and count one check per event
    mismatch = 1'b0;
    for (int i = 0; i < 4; i++) begin
      if (known_work[i] && stat_coeff[6*i+:6] !== model_work[i]) begin
        fail($sformatf("StatCoeff[%0d] %0d, expected %0d", i, stat_coeff[6*i+:6], model_work[i]));
        mismatch = 1'b1;
      end
    end
    if (event_last && known_work != 4'd0 && !mismatch) stat_passed <= stat_passed + 1;

    // Count the cases that the checks must reach
    if (copy_now) begin
      copies_seen[copy_kind] <= copies_seen[copy_kind] + 1;
      if (source_nonzero != 4'd0) copies_full[copy_kind] <= copies_full[copy_kind] + 1;
      if (wrote_last) writes_before[copy_kind] <= writes_before[copy_kind] + 1;
    end
    if (stat_wr_en && copied_last >= 0) writes_after[copied_last] <= writes_after[copied_last] + 1;
    if (init_now && nonzero(model_work, known_work) != 4'd0) init_clears <= init_clears + 1;
    if (stat_wr_en && init_busy) init_after <= init_after + 1;
    if (stat_wr_en) stat_writes <= stat_writes + 1;
    wrote_last  <= stat_wr_en;
    copied_last <= copy_now ? copy_kind : -1;
    event_last  <= stat_wr_en || init_now || copy_now;

    // Update the model in the order of the store: copy, clear, write
    if (copy_now) begin
      case (s2_op)
        `NEL_OP_WPP_SAVE: begin
          model_wpp <= model_work;
          known_wpp <= known_work;
        end
        `NEL_OP_DEP_SAVE: begin
          model_dep <= model_work;
          known_dep <= known_work;
        end
        default: begin
        end
      endcase
    end
    for (int i = 0; i < 4; i++) begin
      if (copy_now && s2_op == `NEL_OP_WPP_LOAD) model_work[i] <= model_wpp[i];
      if (copy_now && s2_op == `NEL_OP_DEP_LOAD) model_work[i] <= model_dep[i];
      if (init_now) model_work[i] <= 6'd0;
      if (stat_wr_en && int'(stat_wr_idx) == i) model_work[i] <= stat_wr_value;
    end
    if (copy_now && s2_op == `NEL_OP_WPP_LOAD) known_work <= known_wpp;
    else if (copy_now && s2_op == `NEL_OP_DEP_LOAD) known_work <= known_dep;
    else if (init_now) known_work <= 4'hF;
    else if (stat_wr_en) known_work[stat_wr_idx] <= 1'b1;

    // Clear the saved counters at reset, over a save in the same cycle. A load that S2 holds
    // at the cold reset copies the power-up values, which the model does not know.
    if (!rst_n) begin
      for (int i = 0; i < 4; i++) begin
        model_wpp[i] <= 6'd0;
        model_dep[i] <= 6'd0;
      end
      known_wpp <= 4'hF;
      known_dep <= 4'hF;
      if (cold_deposit) known_work <= 4'h0;
    end

    // Follow the load phase and the INIT run of S2
    if (!rst_n || abort) begin
      load_phase <= 1'b0;
      init_busy  <= 1'b0;
    end else begin
      if ((s2_op == `NEL_OP_WPP_LOAD || s2_op == `NEL_OP_DEP_LOAD) && !load_phase && !core_err)
        load_phase <= 1'b1;
      else if (s2_fire) load_phase <= 1'b0;
      if (init_now) init_busy <= 1'b1;
      else if (s2_fire) init_busy <= 1'b0;
    end

    // Draw the next write, most often next to INIT and the copies, and often near the bound
    wr_want <= $urandom_range(0, 99) < ((s2_op >= `NEL_OP_INIT) ? 70 : 40);
    wr_idx_next <= 2'($urandom_range(0, 3));
    if ($urandom_range(0, 3) == 0) wr_value_next <= 6'(STAT_MAX - $urandom_range(0, 3));
    else wr_value_next <= 6'($urandom_range(0, STAT_MAX));
  end

  // Give the saved sets power-up values while the cold reset is asserted: counters above the
  // bound, and context states drawn at random with one of pStateIdx 63 in each set
  always @(negedge clk) begin
    if (cold_deposit) begin
      for (int i = 0; i < NUM_CTX; i++) begin
        dut.u_ctx.wpp_reg[i] = 7'($urandom);
        dut.u_ctx.dep_reg[i] = 7'($urandom);
      end
      dut.u_ctx.wpp_reg[$urandom_range(0, NUM_CTX-1)] = {1'($urandom), 6'd63};
      dut.u_ctx.dep_reg[$urandom_range(0, NUM_CTX-1)] = {1'($urandom), 6'd63};
      for (int i = 0; i < 4; i++) begin
        dut.u_ctx.stat_wpp_reg[i] = 6'($urandom_range(STAT_MAX + 1, 63));
        dut.u_ctx.stat_dep_reg[i] = 6'($urandom_range(STAT_MAX + 1, 63));
      end
    end
  end

  // Saved context sets: reset clears both to state 0, a save copies the working set, and
  // the working set must hold the saved set exactly after a load
  logic [6:0] model_ctx_wpp[NUM_CTX];
  logic [6:0] model_ctx_dep[NUM_CTX];
  logic [6:0] ctx_expect   [NUM_CTX];
  logic       ctx_check = 1'b0;
  int         ctx_check_kind = 0;
  logic       saved_wpp = 1'b0;
  logic       saved_dep = 1'b0;
  logic       cold_check = 1'b0;
  int         ctx_errors = 0;
  int         ctx_passed = 0;
  int         loads_after_save[2] = '{0, 0};
  int         loads_after_reset[2] = '{0, 0};
  int         cold_passed[2] = '{0, 0};

  always @(posedge clk) begin
    int   wrong;
    logic stat_zero;

    // Compare the working contexts one cycle after a load, and the counters after a load that
    // no save preceded since reset
    if (ctx_check) begin
      wrong = 0;
      for (int i = 0; i < NUM_CTX; i++) begin
        if (dut.u_ctx.ctx_reg[i] !== ctx_expect[i]) begin
          if (wrong == 0)
            fail($sformatf("context %0d holds state 0x%02x after %s, expected 0x%02x", i,
                           dut.u_ctx.ctx_reg[i], COPY_NAMES[ctx_check_kind], ctx_expect[i]));
          wrong++;
        end
      end
      ctx_errors <= ctx_errors + wrong;
      if (wrong == 0) ctx_passed <= ctx_passed + 1;
      stat_zero = (stat_coeff === 24'd0);
      if (cold_check && !stat_zero)
        fail($sformatf("StatCoeff 0x%06x after %s with no save since reset, expected 0", stat_coeff,
                       COPY_NAMES[ctx_check_kind]));
      if (cold_check && stat_zero && wrong == 0)
        cold_passed[ctx_check_kind/2] <= cold_passed[ctx_check_kind/2] + 1;
    end
    ctx_check  <= 1'b0;
    cold_check <= 1'b0;

    // Follow the saves and loads, then reset; a load that S2 holds at the cold reset copies
    // power-up values and is not checked
    if (copy_now && !cold_deposit) begin
      case (s2_op)
        `NEL_OP_WPP_SAVE: begin
          for (int i = 0; i < NUM_CTX; i++) model_ctx_wpp[i] <= dut.u_ctx.ctx_reg[i];
          saved_wpp <= 1'b1;
        end
        `NEL_OP_DEP_SAVE: begin
          for (int i = 0; i < NUM_CTX; i++) model_ctx_dep[i] <= dut.u_ctx.ctx_reg[i];
          saved_dep <= 1'b1;
        end
        `NEL_OP_WPP_LOAD: begin
          ctx_expect <= model_ctx_wpp;
          cold_check <= !saved_wpp;
          if (saved_wpp) loads_after_save[0] <= loads_after_save[0] + 1;
          else loads_after_reset[0] <= loads_after_reset[0] + 1;
        end
        default: begin
          ctx_expect <= model_ctx_dep;
          cold_check <= !saved_dep;
          if (saved_dep) loads_after_save[1] <= loads_after_save[1] + 1;
          else loads_after_reset[1] <= loads_after_reset[1] + 1;
        end
      endcase
      ctx_check      <= (s2_op == `NEL_OP_WPP_LOAD) || (s2_op == `NEL_OP_DEP_LOAD);
      ctx_check_kind <= copy_kind;
    end
    if (!rst_n) begin
      for (int i = 0; i < NUM_CTX; i++) begin
        model_ctx_wpp[i] <= 7'd0;
        model_ctx_dep[i] <= 7'd0;
      end
      saved_wpp <= 1'b0;
      saved_dep <= 1'b0;
    end
  end

  // Run until every case is done
  initial begin
    #0;
    for (int r = 0; r < 3; r++) reset_at[r] = $urandom_range(plain_ops / 4, plain_ops - 2) + r;
    reset_at[3] = (plain_ops + 2 < cold_ops) ? $urandom_range(plain_ops, cold_ops - 2) : nops;
    wait (cycle > 10);
    while ((cur >= 0 || nxt < nops) && cycle < 64'd5000000) begin
      @(posedge clk);
      if (cycle % 50000 == 0)
        $display(
            "tb_bin: cycle %0d, op %0d of %0d, %0d checks passed",
            cycle,
            (cur >= 0) ? cur : nxt,
            nops,
            passed
        );
    end
    if (cur >= 0 || nxt < nops) fail("run did not finish");
    repeat (3) @(posedge clk);
    for (int p = 1; p <= NUM_PERF; p++) begin
      if (perf_cycles[p] == 0) fail("perf case not measured");
      else
        $display(
            "tb_bin: %s: %0d bins in %0d cycles, %0.3f bins per cycle",
            (p == 1) ? "regular-only" : ((p == 2) ? "bypass-heavy" : "aligned bypass-heavy"),
            perf_bins[p],
            perf_cycles[p],
            real'(perf_bins[p]) / real'(perf_cycles[p])
        );
    end
    $display("tb_bin: %0d expected errors seen, %0d resets under traffic", errors_seen,
             resets_done);

    // Require both loads right after a reset with power-up values, and loads after saves
    $display("tb_bin: %0d resets with power-up values in the saved sets", cold_resets);
    for (int k = 0; k < 2; k++) begin
      $display(
          "tb_bin: %s: %0d loads with no save since reset, %0d of them gave state 0 and counters 0, %0d loads after a save",
          COPY_NAMES[2*k+1], loads_after_reset[k], cold_passed[k], loads_after_save[k]);
      if (loads_after_reset[k] == 0) fail($sformatf("no %s with no save since reset", COPY_NAMES[2*k+1]));
      if (loads_after_save[k] == 0) fail($sformatf("no %s after a save", COPY_NAMES[2*k+1]));
    end
    if (cold_resets == 0) fail("no reset with power-up values in the saved sets");
    $display("tb_bin: %0d loads gave the saved contexts, %0d context states differed", ctx_passed,
             ctx_errors);

    // Require every counter case to have been reached
    $display(
        "tb_bin: %0d counter writes, %0d INIT clears of nonzero counters, %0d writes during INIT",
        stat_writes, init_clears, init_after);
    for (int k = 0; k < COPY_KINDS; k++) begin
      $display(
          "tb_bin: %s: %0d copies, %0d of nonzero counters, %0d writes the cycle before, %0d after",
          COPY_NAMES[k], copies_seen[k], copies_full[k], writes_before[k], writes_after[k]);
      if (copies_full[k] == 0) fail($sformatf("no %s of nonzero counters", COPY_NAMES[k]));
      if (writes_before[k] == 0) fail($sformatf("no write in the cycle before %s", COPY_NAMES[k]));
      if (writes_after[k] == 0) fail($sformatf("no write in the cycle after %s", COPY_NAMES[k]));
    end
    if (init_clears == 0) fail("no INIT cleared a nonzero counter");
    if (init_after == 0) fail("no counter write during INIT");

    // Compare the bins counted in every case that ran to its end
    begin
      int counted;
      int skipped;
      int open;
      counted = 0;
      skipped = 0;
      open = 0;
      for (int c = 1; c < ncases; c++) begin
        if (case_op[c] < 0) continue;
        if (case_skip[c]) skipped++;
        else if (!case_end[c]) open++;
        else if (case_bins[c] != case_expect[c])
          fail($sformatf("case %0d counts %0d bins, not %0d", c, case_bins[c], case_expect[c]));
        else counted++;
      end
      $display("tb_bin: bin counts match in %0d cases, %0d cut by a reset", counted, skipped);
      if (open != 0) fail($sformatf("%0d cases did not reach their end", open));
      passed += counted;
    end

    // Require the aligned cases to reach every kind of aligned cycle
    $display(
        "tb_bin: %0d aligned bypass cycles, %0d first after a regular bin, %0d of them with 4 bins",
        align_checks, align_first, align_first_four);
    $display(
        "tb_bin: %0d alignments at range 256, %0d aligned cycles short of bits, %0d aligned groups over 16 bins",
        align_repeat, align_starved, align_long);
    $display("tb_bin: %0d ALIGN_OFFSET errors", align_errors);
    $display("tb_bin: %0d unaligned bypass groups right after a regular bin", plain_first);
    if (plain_ops < cold_ops) begin
      if (align_first_four == 0) fail("no aligned group resolved 4 bins right after a regular bin");
      if (align_repeat == 0) fail("no alignment at range 256");
      if (align_starved == 0) fail("no aligned cycle short of bits");
      if (align_long == 0) fail("no aligned group over 16 bins");
      if (align_errors == 0) fail("no ALIGN_OFFSET error");
    end
    if (plain_first == 0) fail("no unaligned bypass group right after a regular bin");
    passed += stat_passed + align_checks + plain_first + ctx_passed + cold_passed[0] + cold_passed[1];
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("tb_bin: failures");
    $finish;
  end

endmodule
