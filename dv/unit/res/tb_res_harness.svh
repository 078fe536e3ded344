// Residual coding testbench harness

  logic clk;
  logic rst_n;
  logic abort;
  logic tb_valid;
  logic [2:0] tb_log2;
  logic [1:0] tb_cidx;
  logic tb_lower;
  logic [1:0] tb_scan;
  logic tb_ts_allowed;
  logic tb_bypass;
  logic tb_sdh;
  logic tb_ts_ctx;
  logic tb_explicit;
  logic tb_implicit;
  logic rice_persist;
  logic bypass_align;
  wire [4*`NEL_STAT_W-1:0] stat_coeff;
  wire stat_wr_en;
  wire [1:0] stat_wr_idx;
  wire [`NEL_STAT_W-1:0] stat_wr_value;
  wire tb_done;
  wire res_err;
  wire [7:0] res_err_code;
  wire [3:0] c0_op, c1_op;
  wire [7:0] c0_ctx, c1_ctx;
  wire [2:0] c0_n, c1_n;
  wire c0_align, c1_align;
  logic [3:0] s2_op;
  logic s2_fire;
  logic s2_bin;
  logic [3:0] s2_byp_bits;
  logic [2:0] s2_byp_n;
  wire [2:0] byp_used;
  wire byp_done;
  wire rec_valid;
  wire [1:0] rec_kind;
  wire [63:0] rec_data;
  wire rec_last;
  wire rec_busy;
  logic rec_afull;

  nel_res #(
      .TAIL_OVERLAP(TAIL_OVERLAP)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .abort        (abort),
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
      .bypass_align (bypass_align),
      .stat_coeff   (stat_coeff),
      .stat_wr_en   (stat_wr_en),
      .stat_wr_idx  (stat_wr_idx),
      .stat_wr_value(stat_wr_value),
      .tb_done      (tb_done),
      .res_err      (res_err),
      .res_err_code (res_err_code),
      .res_c0_op    (c0_op),
      .res_c0_ctx   (c0_ctx),
      .res_c0_n     (c0_n),
      .res_c0_align (c0_align),
      .res_c1_op    (c1_op),
      .res_c1_ctx   (c1_ctx),
      .res_c1_n     (c1_n),
      .res_c1_align (c1_align),
      .s2_op        (s2_op),
      .s2_fire      (s2_fire),
      .s2_bin       (s2_bin),
      .s2_byp_bits  (s2_byp_bits),
      .s2_byp_n     (s2_byp_n),
      .res_byp_used (byp_used),
      .res_byp_done (byp_done),
      .res_rec_valid(rec_valid),
      .res_rec_kind (rec_kind),
      .res_rec_data (rec_data),
      .res_rec_last (rec_last),
      .res_rec_busy (rec_busy),
      .rec_afull    (rec_afull)
  );

  // Clock period, and the step between the drives within a cycle
  localparam realtime CLK_PERIOD = 10.0;
  localparam realtime DRIVE_STEP = CLK_PERIOD / 10;

  initial begin
    clk = 1'b0;
    forever #(CLK_PERIOD / 2) clk = ~clk;
  end

  // StatCoeff counters of nel_ctx: registered, one write per cycle
  logic [`NEL_STAT_W-1:0] stat_model[4];
  int stat_writes_up;
  int stat_writes_down;
  assign stat_coeff = {stat_model[3], stat_model[2], stat_model[1], stat_model[0]};
  always @(posedge clk) begin
    if (rst_n && stat_wr_en) begin
      if (stat_wr_value > stat_model[stat_wr_idx]) stat_writes_up++;
      else stat_writes_down++;
      stat_model[stat_wr_idx] <= stat_wr_value;
    end
  end

  // Counters of the model at the start of each block, from the generator's stat lines: the
  // flag, whether they follow from the previous block, and the four counters
  bit block_has_stat[$];
  bit block_persist[$];
  bit block_stat_follows[$];
  logic [4*`NEL_STAT_W-1:0] block_stat[$];
  int x_block[int];
  bit stat_pending;
  bit stat_pending_persist;
  bit stat_pending_follows;
  logic [4*`NEL_STAT_W-1:0] stat_pending_value;
  bit job_persist;
  bit final_has_stat;
  logic [4*`NEL_STAT_W-1:0] final_stat;

  // Bypass alignment: the flag of each block, from the generator's align marks or else from
  // +bypass_align, whether each bypass entry belongs to an aligned group (from the L lines),
  // and the generator's alignment of the sign group that each value of a greater-1 or
  // greater-2 flag starts, by the trace position of that flag (bit 0 for a value of 0)
  bit block_align[$];
  bit t_al[$];
  int sign_mark[int];
  bit align_marks;
  bit job_align;
  bit align_run;
  bit align_pending;
  bit align_pending_value;
  int trace_align_groups;
  int align_on_checks;
  int align_off_checks;
  int align_split_checks;
  int cur_align_block;

  // Trace entries
  localparam int K_X = 0;
  localparam int K_R = 1;
  localparam int K_B = 2;
  localparam int K_E = 3;
  localparam int K_ERR = 4;
  localparam int K_OTHER = 5;
  int t_kind[$];
  int t_a[$];
  int t_b[$];
  int t_f[$];

  // Blocks, and the generator's marks of their coded sub-blocks: the trace position after the
  // last bin, the record length, the escape flag and the number of remaining-level bins
  int block_start[$];
  int block_first_sb[$];
  int block_sb_count[$];
  bit block_err[$];
  int sb_pos[$];
  int sb_words[$];
  bit sb_escape[$];
  int sb_remaining[$];
  int sb_rec_start[$];

  // Remaining-level codes from the generator's code marks: the smallest margin of a prefix
  // below the overflow length of its Rice parameter in each coded sub-block, counting the
  // sub-block's starting Rice parameter with no prefix, whether a prefix of the block has
  // reached that length by the end of each sub-block and of the block, and the Rice parameter
  // that the block's last coded sub-block leaves
  bit code_marks;
  int sb_margin[$];
  bit sb_overflow[$];
  bit block_overflow[$];
  int block_end_rice[$];
  int margin_pending;
  bit overflow_pending;
  int codes_pending;
  int rice_pending;

  // Overflow length of a Rice parameter: the shortest prefix whose largest level lies outside
  // 16 bits, capped at 13
  function automatic int overflow_ones(input int rice);
    if (rice <= 4) return 13;
    if (rice <= 12) return 17 - rice;
    if (rice == 13) return 3;
    return 1;
  endfunction

  // Coefficient record words in coding order, and the first word of each record
  longint unsigned exp_words[$];
  int rec_start[$];

  // Blocks named by the TU records, in coding order, with cIdx and the lower flag
  int tu_block_cidx[$];
  bit tu_block_lower[$];

  // Bin core stand-in: the operation in S2 and the next trace entry
  int tpos;
  logic [3:0] hold_op;
  logic [7:0] hold_ctx;
  logic [2:0] hold_n;

  int passed;
  int failed;

  // Stop at the next cycle after 20 failures. Finishing inside the failing
  // check crashed the simulator when that check was itself an end check.
  bit stop_requested;
  task automatic fail(input string msg);
    failed++;
    $display("FAIL: %s%s", msg, fail_context());
    if (failed > 20) stop_requested = 1;
  endtask

  // Read the bin trace with the error and sub-block marks
  // Count the fields of a trace line
  function automatic int count_fields(input string line);
    int count;
    bit in_field;
    count = 0;
    in_field = 0;
    for (int i = 0; i < line.len(); i++) begin
      if (line.getc(i) == " " || line.getc(i) == "\t" || line.getc(i) == "\n" ||
          line.getc(i) == "\r") begin
        in_field = 0;
      end else if (!in_field) begin
        in_field = 1;
        count++;
      end
    end
    return count;
  endfunction

  // An X line holds log2, cIdx, scan, tb_ts_allowed, tb_bypass and tb_sdh, then optionally
  // the lower flag, then optionally tb_ts_ctx, tb_explicit and tb_implicit. A line of six or
  // nine fields takes the lower flag from the TU records.
  task automatic read_trace(input string path);
    int fd, n, a, b, c, d, e, f, g, h, x, y, kind;
    string line;
    stat_pending = 0;
    job_persist  = $test$plusargs("rice_persist");
    code_marks = 0;
    align_marks = 0;
    job_align = $test$plusargs("bypass_align");
    align_run = 0;
    align_pending = 0;
    trace_align_groups = 0;
    align_on_checks = 0;
    align_off_checks = 0;
    align_split_checks = 0;
    cur_align_block = 0;
    margin_pending = 99;
    overflow_pending = 0;
    codes_pending = 0;
    rice_pending = 0;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("FAIL: cannot open trace %s", path);
      $fatal(1);
    end
    while (!$feof(
        fd
    )) begin
      line = "";
      n = $fgets(line, fd);
      if (n <= 0) continue;
      kind = K_OTHER;
      a = 0;
      b = 0;
      c = 0;
      case (line.getc(
          0
      ))
        "X": begin
          g = 0;
          h = 0;
          x = 0;
          y = 0;
          // Count the fields, because a scan that runs out of input may return -1
          n = $sscanf(line, "X %d %d %d %d %d %d %d %d %d %d", a, b, c, d, e, f, g, h, x, y);
          n = count_fields(line) - 1;
          if (n == 9) begin
            y = x;
            x = h;
            h = g;
            g = 0;
          end
          if (n != 6 && n != 7 && n != 9 && n != 10) begin
            $display("FAIL: X line of %0d fields in %s: %s", n, path, line);
            $fatal(1);
          end
          kind = K_X;
          c = c | (d << 2) | (e << 3) | (f << 4) | (g << 5) | ((n == 7 || n == 10) ? 64 : 0) |
              (h << 7) | (x << 8) | (y << 9);
          block_err.push_back(t_kind.size() != 0 && t_kind[t_kind.size()-1] == K_ERR);
          block_start.push_back(t_kind.size());
          block_first_sb.push_back(sb_pos.size());
          block_sb_count.push_back(0);
          x_block[t_kind.size()] = block_start.size() - 1;
          block_has_stat.push_back(stat_pending);
          block_persist.push_back(stat_pending ? stat_pending_persist : job_persist);
          block_stat_follows.push_back(stat_pending && stat_pending_follows);
          block_stat.push_back(stat_pending ? stat_pending_value : '0);
          stat_pending = 0;
          block_overflow.push_back(0);
          block_end_rice.push_back(0);
          block_align.push_back(align_pending ? align_pending_value : job_align);
          align_pending = 0;
          margin_pending = 99;
          overflow_pending = 0;
          codes_pending = 0;
        end
        "R": begin
          n = $sscanf(line, "R %d %d", a, b);
          kind = K_R;
        end
        "B": begin
          n = $sscanf(line, "B %d", a);
          kind = K_B;
        end
        "E": kind = K_E;
        "L": begin
          align_run = 1;
          trace_align_groups++;
          continue;
        end
        "#": begin
          c = -1;
          d = 0;
          n = $sscanf(line, "# sb %d %d %d %d", a, b, c, d);
          if (n >= 2) begin
            if (block_sb_count.size() == 0) begin
              $display("FAIL: sub-block mark before the first block of %s", path);
              $fatal(1);
            end
            sb_pos.push_back(t_kind.size());
            sb_words.push_back(a);
            sb_escape.push_back(b != 0);
            sb_remaining.push_back(c);
            block_sb_count[block_sb_count.size()-1]++;
            overflow_pending = overflow_pending || (margin_pending <= 0);
            if (overflow_ones(d) < margin_pending) margin_pending = overflow_ones(d);
            sb_margin.push_back(margin_pending);
            sb_overflow.push_back(overflow_pending);
            block_overflow[block_overflow.size()-1] = overflow_pending;
            block_end_rice[block_end_rice.size()-1] = (codes_pending != 0) ? rice_pending : d;
            margin_pending = 99;
            codes_pending = 0;
            continue;
          end
          if (line.substr(0, 6) == "# codes") begin
            code_marks = 1;
            continue;
          end
          if ($sscanf(line, "# align %d", a) == 1) begin
            align_marks = 1;
            align_pending = 1;
            align_pending_value = (a != 0);
            continue;
          end
          if ($sscanf(line, "# sign_align %d %d", a, b) == 2) begin
            sign_mark[t_kind.size()] = (a != 0) | ((b != 0) << 1);
            continue;
          end
          if ($sscanf(line, "# code %d %d %d", a, b, c) == 3) begin
            if (overflow_ones(b) - a < margin_pending) margin_pending = overflow_ones(b) - a;
            codes_pending++;
            rice_pending = c;
            continue;
          end
          // A model stream of one slice per picture starts its counters at 0 in every job
          if (job_persist && line.substr(0, 4) == "# job") begin
            stat_pending = 1;
            stat_pending_persist = 1;
            stat_pending_follows = 0;
            stat_pending_value = '0;
            continue;
          end
          if ($sscanf(line, "# stat %d %d %d %d %d %d", a, b, c, d, e, f) == 6) begin
            stat_pending = 1;
            stat_pending_persist = (a != 0);
            stat_pending_follows = (b != 0);
            stat_pending_value = {f[5:0], e[5:0], d[5:0], c[5:0]};
            continue;
          end
          if ($sscanf(line, "# err %d", a) == 1) kind = K_ERR;
          else continue;
        end
        default: kind = K_OTHER;
      endcase
      t_al.push_back((kind == K_B) && align_run);
      if (kind != K_B) align_run = 0;
      t_kind.push_back(kind);
      t_a.push_back(a);
      t_b.push_back(b);
      t_f.push_back(c);
    end
    $fclose(fd);
    final_has_stat = stat_pending;
    final_stat = stat_pending_value;
  endtask

  // Read the coefficient and TU records of the record file, after the trace
  task automatic read_records(input string path);
    int fd, n, i, len;
    bit in_ctu;
    string line;
    longint unsigned word;
    longint unsigned words[$];
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("FAIL: cannot open records %s", path);
      $fatal(1);
    end
    in_ctu = 0;
    while (!$feof(
        fd
    )) begin
      line = "";
      n = $fgets(line, fd);
      if (n <= 0) continue;
      if (line.getc(0) == "#") begin
        if (line.substr(0, 4) == "# ctu") in_ctu = 1;
        else if (line.substr(0, 4) == "# job") in_ctu = 0;
        continue;
      end
      if (in_ctu && $sscanf(line, "%h", word) == 1) words.push_back(word);
    end
    $fclose(fd);
    i = 0;
    while (i < words.size()) begin
      len = int'(words[i][19:8]);
      // List the blocks of a TU: luma, Cb upper and lower, Cr upper and lower
      if (words[i][7:0] == 8'h13) begin
        if (words[i][30]) begin
          tu_block_cidx.push_back(0);
          tu_block_lower.push_back(0);
        end
        if (words[i][33]) begin
          for (int c = 1; c <= 2; c++) begin
            if (words[i][30+c]) begin
              tu_block_cidx.push_back(c);
              tu_block_lower.push_back(0);
            end
            if (words[i][44+c]) begin
              tu_block_cidx.push_back(c);
              tu_block_lower.push_back(1);
            end
          end
        end
      end
      if (words[i][7:0] == 8'h14) begin
        rec_start.push_back(exp_words.size());
        for (int k = 0; k <= len && i + k < words.size(); k++) exp_words.push_back(words[i+k]);
      end
      i += len + 1;
    end

    // Pair the generator's sub-block marks with the coefficient records
    if (sb_pos.size() != 0 && sb_pos.size() != rec_start.size()) begin
      $display("FAIL: %0d sub-block marks, %0d coefficient records", sb_pos.size(),
               rec_start.size());
      $fatal(1);
    end
    foreach (sb_words[k]) begin
      if (int'(exp_words[rec_start[k]][19:8]) + 1 != sb_words[k]) begin
        $display("FAIL: record %0d does not match its sub-block mark", k);
        $fatal(1);
      end
      sb_rec_start.push_back(rec_start[k]);
    end
  endtask

  // Take the lower flag of a block whose X line has no seventh field from the TU records,
  // which the model writes for the same blocks in the same order
  task automatic lower_from_tu_records();
    int k;
    k = 0;
    for (int p = 0; p < t_kind.size(); p++) begin
      if (t_kind[p] != K_X || t_f[p][6]) continue;
      if (k >= tu_block_cidx.size()) begin
        $display("FAIL: trace block at entry %0d has no block in the TU records", p);
        failed++;
        return;
      end
      if (tu_block_cidx[k] != t_b[p]) begin
        $display("FAIL: trace block at entry %0d has cIdx %0d, its TU record names %0d", p, t_b[p],
                 tu_block_cidx[k]);
        failed++;
        return;
      end
      t_f[p] = t_f[p] | (int'(tu_block_lower[k]) << 5);
      k++;
    end
    if (k != 0 && k != tu_block_cidx.size()) begin
      $display("FAIL: %0d blocks in the trace, %0d in the TU records", k, tu_block_cidx.size());
      failed++;
    end
  endtask

  // Hold the unit in reset for four cycles with idle inputs
  task automatic reset_unit();
    rst_n = 1'b0;
    abort = 1'b0;
    tb_valid = 1'b0;
    tb_log2 = 3'd2;
    tb_cidx = 2'd0;
    tb_lower = 1'b0;
    tb_scan = 2'd0;
    tb_ts_allowed = 1'b0;
    tb_bypass = 1'b0;
    tb_sdh = 1'b0;
    tb_ts_ctx = 1'b0;
    tb_explicit = 1'b0;
    tb_implicit = 1'b0;
    rice_persist = 1'b0;
    bypass_align = 1'b0;
    foreach (stat_model[i]) stat_model[i] = '0;
    stat_writes_up = 0;
    stat_writes_down = 0;
    s2_op = `NEL_OP_NONE;
    s2_fire = 1'b0;
    s2_bin = 1'b0;
    s2_byp_bits = 4'd0;
    s2_byp_n = 3'd1;
    rec_afull = 1'b0;
    hold_op = `NEL_OP_NONE;
    hold_ctx = 8'd0;
    hold_n = {1'b0, `NEL_STALL_HANDOFF};
    tpos = 0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
  endtask

  // Hand the block of the X entry at tpos over
  task automatic drive_block();
    tb_valid = 1'b1;
    tb_log2 = t_a[tpos][2:0];
    tb_cidx = t_b[tpos][1:0];
    tb_lower = t_f[tpos][5];
    tb_scan = t_f[tpos][1:0];
    tb_ts_allowed = t_f[tpos][2];
    tb_bypass = t_f[tpos][3];
    tb_sdh = t_f[tpos][4];
    tb_ts_ctx = t_f[tpos][7];
    tb_explicit = t_f[tpos][8];
    tb_implicit = t_f[tpos][9];
    cur_align_block = x_block[tpos];
    bypass_align = block_align[cur_align_block];
    tpos++;
  endtask

  // Check the regular bin in S2 against the trace and drive its value
  task automatic drive_regular(output bit ok);
    ok = 0;
    if (tpos >= t_kind.size() || t_kind[tpos] != K_R) begin
      fail($sformatf(
           "regular bin ctx %0d requested, trace entry %0d has kind %0d",
           hold_ctx,
           tpos,
           (tpos < t_kind.size()) ? t_kind[tpos] : -1
           ));
    end else if (t_a[tpos] != hold_ctx) begin
      fail($sformatf("context %0d requested, trace entry %0d has %0d", hold_ctx, tpos, t_a[tpos]));
    end else begin
      ok = 1;
      s2_bin = t_b[tpos][0];
    end
  endtask

  // Count the traced bypass bins for the group in S2 and drive their values
  task automatic drive_bypass(output int avail);
    if (hold_n < 3'd1 || hold_n > 3'd4) fail($sformatf("bypass count %0d", hold_n));
    avail = 0;
    while (avail < hold_n && tpos + avail < t_kind.size() && t_kind[tpos+avail] == K_B) avail++;
    for (int j = 0; j < 4; j++) begin
      if (j < avail) s2_byp_bits[3-j] = t_a[tpos+j][0];
    end
    if (avail == 0)
      fail($sformatf(
           "bypass bins requested, trace entry %0d has kind %0d",
           tpos,
           (tpos < t_kind.size()) ? t_kind[tpos] : -1
           ));
  endtask

  // Check the bins that the unit took from a bypass group and step past them
  task automatic take_bypass(input int avail, input bit past_trace);
    if (byp_used < 3'd1 || byp_used > s2_byp_n) begin
      fail($sformatf("byp_used %0d with %0d bins", byp_used, s2_byp_n));
    end else if (byp_used > avail && !past_trace) begin
      fail($sformatf("byp_used %0d past the traced group of %0d", byp_used, avail));
    end
    tpos += (byp_used > avail) ? avail : byp_used;
  endtask

  // Check the alignment of both candidates, with the late inputs driven from the trace. Only a
  // BYP candidate may be aligned. In a bypass group a BYP candidate continues the group. After
  // a regular bin the selected candidate starts at the next entry, and the generator's mark
  // gives the other one, which no other regular bin of a generated block leads to an aligned
  // group. A model trace has no such mark, so only the selected candidate is checked there.
  task automatic check_align(input bit in_trace);
    logic [3:0] op[2];
    bit al[2];
    bit known[2];
    bit want[2];
    bit sel;
    op[0] = c0_op;
    op[1] = c1_op;
    al[0] = c0_align;
    al[1] = c1_align;
    known[0] = 0;
    known[1] = 0;
    want[0] = 0;
    want[1] = 0;
    if (in_trace && hold_op == `NEL_OP_BYP) begin
      known[0] = 1;
      known[1] = 1;
      want[0] = t_al[tpos];
      want[1] = t_al[tpos];
    end else if (in_trace && hold_op == `NEL_OP_REG) begin
      sel = s2_bin;
      known[sel] = 1;
      want[sel] = (tpos + 1 < t_kind.size()) && t_al[tpos+1];
      if (sign_mark.exists(tpos)) begin
        known[!sel] = 1;
        want[!sel] = sign_mark[tpos][!sel];
        if (op[sel] == `NEL_OP_BYP && sign_mark[tpos][sel] != want[sel])
          fail($sformatf("sign_align mark at trace entry %0d disagrees with the L lines", tpos));
      end else if (align_marks) begin
        known[!sel] = 1;
      end
    end else if (in_trace) begin
      known[0] = 1;
      known[1] = 1;
    end
    for (int c = 0; c < 2; c++) begin
      if (op[c] != `NEL_OP_BYP) begin
        if (al[c]) fail($sformatf("candidate %0d of operation %0d is aligned", c, op[c]));
      end else if (known[c]) begin
        if (al[c] != want[c]) begin
          fail($sformatf(
               "bypass candidate %0d has align %0d, expected %0d, with operation %0d in S2",
               c,
               al[c],
               want[c],
               hold_op
               ));
        end else begin
          passed++;
          if (want[c]) align_on_checks++;
          else if (block_align[cur_align_block]) align_off_checks++;
        end
      end
    end
    if (hold_op == `NEL_OP_REG && known[0] && known[1] && op[0] == `NEL_OP_BYP &&
        op[1] == `NEL_OP_BYP && want[0] != want[1])
      align_split_checks++;
  endtask

  // Report the alignment checks, and fail a run with aligned groups that checked none of them
  task automatic report_align(input string unit, input bit need_split);
    if (trace_align_groups == 0 && !align_marks && !job_align) return;
    $display(
        "%s: bypass alignment, %0d aligned groups in the trace, %0d aligned and %0d unaligned bypass candidates checked under the flag%s",
        unit, trace_align_groups, align_on_checks, align_off_checks,
        align_marks ? $sformatf(", %0d greater-2 flags deciding", align_split_checks) : "");
    if (trace_align_groups != 0 && align_on_checks == 0) fail("no aligned candidate checked");
    if (align_marks && align_off_checks == 0) fail("no unaligned candidate under the flag checked");
    if (align_marks && need_split && align_split_checks == 0)
      fail("no greater-2 flag checked whose value decides the alignment");
  endtask

  // Load the candidate that the resolved bin selects into S2
  task automatic take_candidate(input bit sel);
    hold_op  = sel ? c1_op : c0_op;
    hold_ctx = sel ? c1_ctx : c0_ctx;
    hold_n   = sel ? c1_n : c0_n;
  endtask
