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
  localparam logic [2:0] STALL_IDLE = 3'd7;

  // Operation and byte tables written by the stream generator
  int          op_kind   [  MAX_OPS];
  int          op_ctx    [  MAX_OPS];
  int          op_n      [  MAX_OPS];
  int          op_cnt    [  MAX_OPS];
  logic [31:0] op_val    [  MAX_OPS];
  int          alt_kind  [  MAX_OPS];
  int          alt_ctx   [  MAX_OPS];
  int          alt_n     [  MAX_OPS];
  int          op_qp     [  MAX_OPS];
  int          op_itype  [  MAX_OPS];
  int          op_err    [  MAX_OPS];
  int          op_case   [  MAX_OPS];
  logic        save_after[  MAX_OPS];
  int          case_kind [MAX_CASES];
  int          case_op   [MAX_CASES];
  int          case_byte [MAX_CASES];
  logic [ 7:0] by_tab    [MAX_BYTES];
  logic        sub_tab   [MAX_BYTES];
  logic        seg_tab   [MAX_BYTES];
  int          byte_case [MAX_BYTES];
  int          nops;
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
  logic [ `NEL_OP_W-1:0] c1_op;
  logic [`NEL_CTX_W-1:0] c1_ctx;
  logic [           2:0] c1_n;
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
      .c1_op        (c1_op),
      .c1_ctx       (c1_ctx),
      .c1_n         (c1_n),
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
      .cnt_rc_stall (cnt_rc_stall)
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
  int     reset_at        [3];
  int     reset_hold = 0;
  logic   perf_now;
  longint cycle = 0;

  // Throughput per perf case
  longint perf_start      [3] = '{0, 0, 0};
  longint perf_cycles     [3] = '{0, 0, 0};
  longint perf_bins       [3] = '{0, 0, 0};
  logic   perf_on         [3] = '{1'b0, 1'b0, 1'b0};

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

  // Load the generator output
  initial begin
    int fd;
    int code;
    int kind, ctx, n, cnt, akind, actx, an, qp, itype, err, cid, ckind;
    int sub, seg;
    logic [31:0] val;
    logic [7:0] data;
    string tag;
    nops   = 0;
    nbytes = 0;
    ncases = 0;
    for (int i = 0; i < MAX_CASES; i++) begin
      case_op[i]   = -1;
      case_byte[i] = -1;
      case_kind[i] = 0;
    end
    fd = $fopen("ops.txt", "r");
    if (fd == 0) $fatal(1, "tb_bin: cannot open ops.txt");
    while (!$feof(
        fd
    )) begin
      code = $fscanf(
          fd,
          "O %d %d %d %d %h %d %d %d %d %d %d %d %d\n",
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
          ckind
      );
      if (code != 13) break;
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
      if (case_op[cid] < 0) case_op[cid] = nops;
      case_kind[cid] = ckind;
      if (cid + 1 > ncases) ncases = cid + 1;
      nops++;
    end
    $fclose(fd);

    // Mark the operations that a save of the same case still follows
    for (int k = nops - 1; k >= 0; k--) begin
      save_after[k] = (op_kind[k] == `NEL_OP_WPP_SAVE) || (op_kind[k] == `NEL_OP_DEP_SAVE)
          || ((k + 1 < nops) && (op_case[k+1] == op_case[k]) && save_after[k+1]);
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
                        output logic [2:0] n);
    if (k < nops) begin
      op  = op_kind[k][3:0];
      ctx = op_ctx[k][7:0];
      n   = op_n[k][2:0];
    end else begin
      op  = `NEL_OP_NONE;
      ctx = 8'd0;
      n   = STALL_IDLE;
    end
  endtask

  always_comb begin
    c0_op  = `NEL_OP_NONE;
    c0_ctx = 8'd0;
    c0_n   = STALL_IDLE;
    c1_op  = `NEL_OP_NONE;
    c1_ctx = 8'd0;
    c1_n   = STALL_IDLE;
    if (cur < 0) begin
      set_op(nxt, c0_op, c0_ctx, c0_n);
    end else begin
      case (op_kind[cur])
        `NEL_OP_BYP: begin
          c0_op = `NEL_OP_BYP;
          c0_n  = cont_n[2:0];
          set_op(cur + 1, c1_op, c1_ctx, c1_n);
        end
        `NEL_OP_REG, `NEL_OP_TRM: begin
          if (op_val[cur][0]) begin
            set_op(cur + 1, c1_op, c1_ctx, c1_n);
            c0_op  = alt_kind[cur][3:0];
            c0_ctx = alt_ctx[cur][7:0];
            c0_n   = alt_n[cur][2:0];
          end else begin
            set_op(cur + 1, c0_op, c0_ctx, c0_n);
            c1_op  = alt_kind[cur][3:0];
            c1_ctx = alt_ctx[cur][7:0];
            c1_n   = alt_n[cur][2:0];
          end
        end
        default: begin
          set_op(cur + 1, c0_op, c0_ctx, c0_n);
          c1_op  = alt_kind[cur][3:0];
          c1_ctx = alt_ctx[cur][7:0];
          c1_n   = alt_n[cur][2:0];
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
    perf_now = (case_kind[op_case[k]] == KIND_PERF_REG) || (case_kind[op_case[k]] == KIND_PERF_BYP);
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

  // Skip the rest of the current case after an abort or a reset
  task automatic skip_case();
    int k;
    k = (cur >= 0) ? cur : nxt;
    if (k >= nops) k = nops - 1;
    nxt <= next_case_op(k);
    if (bp < next_case_byte(k)) bp <= next_case_byte(k);
    cur <= -1;
    grp_bins <= 0;
  endtask

  // Check every result and advance the owner
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (reset_hold > 0) begin
      reset_hold <= reset_hold - 1;
      if (reset_hold == 1) skip_case();
    end
    if (!rst_n) begin
      abort <= 1'b0;
      gap   <= 1'b0;
    end else if (resets_done < 3 && cur >= 0 && cur >= reset_at[resets_done] && !perf_now
                 && op_err[cur] == 0 && !save_after[cur]) begin
      // Reset under traffic, then resume at the next case; the skipped part holds no save
      reset_hold  <= 3;
      resets_done <= resets_done + 1;
    end else begin
      abort <= 1'b0;
      if (by_valid && !by_ready) gap <= gap;
      else gap <= perf_now ? 1'b0 : ($urandom_range(0, 99) < 15);
      if (by_valid && by_ready) bp <= bp + 1;
      part_limit <= perf_now ? 4 : $urandom_range(1, 4);

      // Count throughput over the perf cases
      for (int p = 1; p <= 2; p++) begin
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
          end
          abort <= 1'b1;
        end else if (idle_cycles > HANG_LIMIT) begin
          fail("no progress");
          abort <= 1'b1;
        end else if (s2_fire) begin
          if (op_err[cur] != 0 && (op_kind[cur] != `NEL_OP_BYP || byp_done))
            fail("operation expected to fail completed");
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
          if (op_kind[cur] == `NEL_OP_INIT && (case_kind[op_case[cur]] == KIND_PERF_REG || case_kind[op_case[cur]] == KIND_PERF_BYP)) begin
            perf_on[case_kind[op_case[cur]]] <= 1'b1;
            perf_start[case_kind[op_case[cur]]] <= cycle;
          end
          if (op_kind[cur] == `NEL_OP_TRM && op_val[cur][0] && op_ctx[cur] == 0 && perf_on[case_kind[op_case[cur]]] && (case_kind[op_case[cur]] == KIND_PERF_REG || case_kind[op_case[cur]] == KIND_PERF_BYP)) begin
            perf_on[case_kind[op_case[cur]]] <= 1'b0;
            perf_cycles[case_kind[op_case[cur]]] <= cycle - perf_start[case_kind[op_case[cur]]];
          end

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

  // Run until every case is done
  initial begin
    #0;
    for (int r = 0; r < 3; r++) reset_at[r] = $urandom_range(nops / 4, nops - 2) + r;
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
    for (int p = 1; p <= 2; p++) begin
      if (perf_cycles[p] == 0) fail("perf case not measured");
      else
        $display(
            "tb_bin: %s: %0d bins in %0d cycles, %0.3f bins per cycle",
            (p == 1) ? "regular-only" : "bypass-heavy",
            perf_bins[p],
            perf_cycles[p],
            real'(perf_bins[p]) / real'(perf_cycles[p])
        );
    end
    $display("tb_bin: %0d expected errors seen, %0d resets under traffic", errors_seen,
             resets_done);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("tb_bin: failures");
    $finish;
  end

endmodule
