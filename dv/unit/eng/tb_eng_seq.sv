// Engine sequencer unit test

`timescale 1ns / 1ps

module tb_eng_seq;

  localparam int AW = 40;
  localparam int TIMEOUT = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  int passed = 0;
  int failed = 0;

  task automatic check(input bit ok, input string what);
    if (ok) passed++;
    else begin
      failed++;
      $error("FAIL %s", what);
    end
  endtask

  // Memory shared by both read streams
  logic [7:0] mem[bit [AW-1:0]];

  function automatic logic [7:0] mem_byte(input logic [AW-1:0] a);
    if (mem.exists(a)) return mem[a];
    return 8'h00;
  endfunction

  task automatic put_word(input logic [AW-1:0] a, input logic [63:0] w);
    for (int i = 0; i < 8; i++) mem[a+i] = w[8*i+:8];
  endtask

  // ------------------------------------------------------------------
  // Design under test: descriptor reader, sequencer and byte feed
  // ------------------------------------------------------------------

  logic disp_valid = 1'b0;
  logic disp_ready;
  logic close_arm = 1'b0;
  logic [4:0] disp_slot = '0;
  logic [AW-1:0] disp_rec_addr = '0;
  logic [31:0] disp_rec_size = '0;
  logic [31:0] disp_hdr_len = '0;
  logic [9:0] disp_seg_count = '0;
  logic eng_done_valid;
  logic [4:0] eng_done_slot;
  logic [7:0] eng_done_error;
  logic [31:0] eng_done_err_ctu;
  logic [31:0] eng_done_bins;
  logic [31:0] eng_done_cycles;
  logic eng_busy;

  logic cur_valid;
  logic [AW-1:0] cur_base;
  logic [31:0] cur_hdr_len;
  logic [9:0] cur_seg_count;
  logic nxt_valid;
  logic [AW-1:0] nxt_base;
  logic [31:0] nxt_hdr_len;
  logic [9:0] nxt_seg_count;
  logic pic_switch;
  logic pic_ready;
  logic [191:0] pic_words;
  logic [`NEL_TILE_COL_BD*`NEL_CTB_COL_W-1:0] tile_col_bd;
  logic [`NEL_TILE_ROW_BD*`NEL_CTB_ROW_W-1:0] tile_row_bd;
  logic [1:0] seg_count_q;
  logic [255:0] seg_head;
  logic [255:0] seg_second;
  logic [31:0] seg_head_len;
  logic [31:0] seg_second_len;
  logic head_entry_done;
  logic ds_fl_req;
  logic seg_pop;
  logic seg_flush;
  logic pic_fail;
  logic ep_valid;
  logic ep_ready;
  logic [31:0] ep_value;
  logic [9:0] ep_seg;
  logic ep_next_pic;
  logic read_err;

  logic ds_rq_valid;
  logic ds_rq_ready;
  logic [AW-1:0] ds_rq_addr;
  logic [31:0] ds_rq_len;
  logic ds_rd_valid;
  logic ds_rd_ready;
  logic [127:0] ds_rd_data;
  logic [15:0] ds_rd_keep;
  logic ds_rd_last;
  logic ds_rd_err;
  logic ds_fl_busy;

  logic bs_rq_valid;
  logic bs_rq_ready;
  logic [AW-1:0] bs_rq_addr;
  logic [31:0] bs_rq_len;
  logic bs_rd_valid;
  logic bs_rd_ready;
  logic [127:0] bs_rd_data;
  logic [15:0] bs_rd_keep;
  logic bs_rd_last;
  logic bs_rd_err;
  logic bs_fl_req;
  logic bs_fl_busy;

  logic sub_valid;
  logic sub_ready;
  logic [AW-1:0] sub_start;
  logic [AW-1:0] sub_end;
  logic sub_final;
  logic feed_flush;
  logic feed_drop;
  logic by_valid;
  logic by_ready;
  logic [7:0] by_data;
  logic by_sub_last;
  logic by_seg_last;
  logic by_err;

  logic seg_start;
  logic [63:0] seg_word0;
  logic [63:0] seg_word3;
  logic [9:0] seg_index;
  logic [17:0] seg_limit_ts;
  logic abort;
  logic halt;
  logic ctu_done = 1'b0;
  logic [17:0] cur_ctu_rs = '0;
  logic seg_end = 1'b0;
  logic seg_err = 1'b0;
  logic [7:0] seg_err_code = '0;
  logic res_err = 1'b0;
  logic core_err = 1'b0;
  logic stub_rec_valid = 1'b0;
  logic [63:0] stub_rec_data = '0;
  logic stub_rec_last = 1'b0;
  logic stub_abort_word = 1'b0;
  logic [63:0] abort_word = '0;

  // Start a record in the abort cycle, as the CTU record queue can
  wire own_rec_valid = stub_rec_valid || (stub_abort_word && abort);
  wire [1:0] own_rec_kind = 2'd0;
  wire [63:0] own_rec_data = stub_rec_valid ? stub_rec_data : abort_word;
  wire own_rec_last = stub_rec_valid && stub_rec_last;
  logic rec_afull;
  logic rs_valid;
  logic rs_ready = 1'b1;
  int rs_ready_pct = 100;
  int hdr_pad = 0;

  // Withhold the record source's ready on some cycles
  always @(posedge clk) rs_ready <= ($urandom_range(99, 0) < rs_ready_pct);
  logic [1:0] rs_kind;
  logic [63:0] rs_data;
  logic rs_last;
  logic [AW-1:0] rs_base;
  logic [31:0] rs_size;
  logic [31:0] rs_offset;

  nel_eng_desc #(
      .AXI_ADDR_WIDTH(AW)
  ) u_desc (
      .clk            (clk),
      .rst_n          (rst_n),
      .cur_valid      (cur_valid),
      .cur_base       (cur_base),
      .cur_hdr_len    (cur_hdr_len),
      .cur_seg_count  (cur_seg_count),
      .nxt_valid      (nxt_valid),
      .nxt_base       (nxt_base),
      .nxt_hdr_len    (nxt_hdr_len),
      .nxt_seg_count  (nxt_seg_count),
      .pic_switch     (pic_switch),
      .pic_ready      (pic_ready),
      .pic_words      (pic_words),
      .tile_col_bd    (tile_col_bd),
      .tile_row_bd    (tile_row_bd),
      .seg_count_q    (seg_count_q),
      .seg_head       (seg_head),
      .seg_second     (seg_second),
      .seg_head_len   (seg_head_len),
      .seg_second_len (seg_second_len),
      .head_entry_done(head_entry_done),
      .seg_pop        (seg_pop),
      .seg_flush      (seg_flush),
      .pic_fail       (pic_fail),
      .ep_valid       (ep_valid),
      .ep_ready       (ep_ready),
      .ep_value       (ep_value),
      .ep_seg         (ep_seg),
      .ep_next_pic    (ep_next_pic),
      .ds_rq_valid    (ds_rq_valid),
      .ds_rq_ready    (ds_rq_ready),
      .ds_rq_addr     (ds_rq_addr),
      .ds_rq_len      (ds_rq_len),
      .ds_rd_valid    (ds_rd_valid),
      .ds_rd_ready    (ds_rd_ready),
      .ds_rd_data     (ds_rd_data),
      .ds_rd_keep     (ds_rd_keep),
      .ds_rd_last     (ds_rd_last),
      .ds_rd_err      (ds_rd_err),
      .ds_fl_req      (ds_fl_req),
      .ds_fl_busy     (ds_fl_busy),
      .read_err       (read_err)
  );

  nel_eng_seq #(
      .AXI_ADDR_WIDTH(AW)
  ) u_seq (
      .clk             (clk),
      .rst_n           (rst_n),
      .disp_valid      (disp_valid || (close_arm && pic_switch)),
      .disp_ready      (disp_ready),
      .disp_slot       (disp_slot),
      .disp_rec_addr   (disp_rec_addr),
      .disp_rec_size   (disp_rec_size),
      .disp_hdr_len    (disp_hdr_len),
      .disp_seg_count  (disp_seg_count),
      .eng_done_valid  (eng_done_valid),
      .eng_done_slot   (eng_done_slot),
      .eng_done_error  (eng_done_error),
      .eng_done_err_ctu(eng_done_err_ctu),
      .eng_done_bins   (eng_done_bins),
      .eng_done_cycles (eng_done_cycles),
      .eng_busy        (eng_busy),
      .cur_valid       (cur_valid),
      .cur_base        (cur_base),
      .cur_hdr_len     (cur_hdr_len),
      .cur_seg_count   (cur_seg_count),
      .nxt_valid       (nxt_valid),
      .nxt_base        (nxt_base),
      .nxt_hdr_len     (nxt_hdr_len),
      .nxt_seg_count   (nxt_seg_count),
      .pic_switch      (pic_switch),
      .pic_ready       (pic_ready),
      .pic_size_ctb    (pic_words[128+`NEL_PIC_W2_SIZE_LSB+:`NEL_CTB_ADDR_W]),
      .pic_w_ctb       (pic_words[128+`NEL_PIC_W2_WIDTH_LSB+:`NEL_CTB_COL_W]),
      .num_tile_cols_m1(pic_words[64+40+:5]),
      .num_tile_rows_m1(pic_words[64+45+:5]),
      .tile_col_bd     (tile_col_bd),
      .tile_row_bd     (tile_row_bd),
      .seg_count_q     (seg_count_q),
      .seg_head        (seg_head),
      .seg_second      (seg_second),
      .seg_head_len    (seg_head_len),
      .seg_second_len  (seg_second_len),
      .head_entry_done (head_entry_done),
      .seg_pop         (seg_pop),
      .seg_flush       (seg_flush),
      .pic_fail        (pic_fail),
      .ep_valid        (ep_valid),
      .ep_ready        (ep_ready),
      .ep_value        (ep_value),
      .ep_seg          (ep_seg),
      .ep_next_pic     (ep_next_pic),
      .read_err        (read_err),
      .bs_rq_valid     (bs_rq_valid),
      .bs_rq_ready     (bs_rq_ready),
      .bs_rq_addr      (bs_rq_addr),
      .bs_rq_len       (bs_rq_len),
      .bs_fl_req       (bs_fl_req),
      .bs_fl_busy      (bs_fl_busy),
      .sub_valid       (sub_valid),
      .sub_ready       (sub_ready),
      .sub_start       (sub_start),
      .sub_end         (sub_end),
      .sub_final       (sub_final),
      .feed_flush      (feed_flush),
      .feed_drop       (feed_drop),
      .by_err          (by_err),
      .seg_start       (seg_start),
      .seg_word0       (seg_word0),
      .seg_word3       (seg_word3),
      .seg_index       (seg_index),
      .seg_limit_ts    (seg_limit_ts),
      .abort           (abort),
      .halt            (halt),
      .ctu_done        (ctu_done),
      .cur_ctu_rs      (cur_ctu_rs),
      .seg_end         (seg_end),
      .seg_err         (seg_err),
      .seg_err_code    (seg_err_code),
      .res_err         (res_err),
      .res_err_code    (`NEL_ERR_LEVEL_RANGE),
      .core_err        (core_err),
      .core_err_code   (`NEL_ERR_OVERRUN),
      .stop            (),
      .owner_request   (1'b1),
      .cu_rec_wait     (1'b0),
      .own_rec_valid   (own_rec_valid),
      .own_rec_busy    (1'b0),
      .own_rec_kind    (own_rec_kind),
      .own_rec_data    (own_rec_data),
      .own_rec_last    (own_rec_last),
      .rec_afull       (rec_afull),
      .rs_valid        (rs_valid),
      .rs_ready        (rs_ready),
      .rs_kind         (rs_kind),
      .rs_data         (rs_data),
      .rs_last         (rs_last),
      .rs_base         (rs_base),
      .rs_size         (rs_size),
      .rs_offset       (rs_offset),
      .seg_running     (),
      .cnt_reg         (1'b0),
      .cnt_byp         (3'd0),
      .cnt_trm         (1'b0)
  );

  nel_nal_feed #(
      .AXI_ADDR_WIDTH(AW)
  ) u_feed (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (feed_flush),
      .drop       (feed_drop),
      .rd_valid   (bs_rd_valid),
      .rd_ready   (bs_rd_ready),
      .rd_data    (bs_rd_data),
      .rd_keep    (bs_rd_keep),
      .rd_last    (bs_rd_last),
      .rd_err     (bs_rd_err),
      .sub_valid  (sub_valid),
      .sub_ready  (sub_ready),
      .sub_start  (sub_start),
      .sub_end    (sub_end),
      .sub_final  (sub_final),
      .by_valid   (by_valid),
      .by_ready   (by_ready),
      .by_data    (by_data),
      .by_sub_last(by_sub_last),
      .by_seg_last(by_seg_last),
      .by_err     (by_err)
  );

  // ------------------------------------------------------------------
  // Read stream models: one range current and one queued, random gaps
  // ------------------------------------------------------------------

  // Descriptor beats, counted from the start of a case, that answer with an error
  int ds_err_beats[$];
  int bs_hold = 0;

  nel_tb_stream #(
      .AW         (AW),
      .ERR_BY_BEAT(1)
  ) u_ds_model (
      .clk     (clk),
      .rst_n   (rst_n),
      .rq_valid(ds_rq_valid),
      .rq_ready(ds_rq_ready),
      .rq_addr (ds_rq_addr),
      .rq_len  (ds_rq_len),
      .rd_valid(ds_rd_valid),
      .rd_ready(ds_rd_ready),
      .rd_data (ds_rd_data),
      .rd_keep (ds_rd_keep),
      .rd_last (ds_rd_last),
      .rd_err  (ds_rd_err),
      .fl_req  (ds_fl_req),
      .fl_busy (ds_fl_busy)
  );

  nel_tb_stream #(
      .AW(AW)
  ) u_bs_model (
      .clk     (clk),
      .rst_n   (rst_n),
      .rq_valid(bs_rq_valid),
      .rq_ready(bs_rq_ready),
      .rq_addr (bs_rq_addr),
      .rq_len  (bs_rq_len),
      .rd_valid(bs_rd_valid),
      .rd_ready(bs_rd_ready),
      .rd_data (bs_rd_data),
      .rd_keep (bs_rd_keep),
      .rd_last (bs_rd_last),
      .rd_err  (bs_rd_err),
      .fl_req  (bs_fl_req),
      .fl_busy (bs_fl_busy)
  );

  // ------------------------------------------------------------------
  // Stub owner: consumes the segment's bytes and writes two records per CTU
  // ------------------------------------------------------------------

  int seg_ctus[1024];
  int seg_err_after[1024];
  int seg_err_kind[1024];
  int seg_bytes[1024];
  int seg_subs[1024];
  int seg_bs_err[1024];
  logic [AW-1:0] bs_err_q[$];
  int bytes_seen;
  int subs_seen;
  bit stub_busy = 1'b0;
  bit abort_seen = 1'b0;

  // Stop the stub owner when the sequencer aborts the segment on its own, as after a read given up
  always @(posedge clk) begin
    if (abort && stub_busy) abort_seen <= 1'b1;
  end

  task automatic push_rec(input logic [63:0] w, input bit last);
    while (rec_afull) @(posedge clk);
    stub_rec_valid <= 1'b1;
    stub_rec_data  <= w;
    stub_rec_last  <= last;
    @(posedge clk);
    stub_rec_valid <= 1'b0;
  endtask

  always @(posedge clk) begin
    if (by_valid && by_ready) begin
      bytes_seen <= bytes_seen + 1;
      if (by_sub_last) subs_seen <= subs_seen + 1;
    end
  end

  assign by_ready = stub_busy;

  initial begin
    forever begin
      @(posedge clk);
      if (seg_start) begin
        automatic int idx = int'(seg_index);
        automatic int ts = int'(seg_word3[35:18]);
        automatic int rs = int'(seg_word0[37:20]);
        automatic int n = seg_ctus[idx];
        automatic bit aborted = 1'b0;
        bytes_seen = 0;
        subs_seen  = 0;
        abort_seen = 1'b0;
        stub_busy <= 1'b1;
        check(seg_limit_ts > 18'(ts), $sformatf(
              "segment %0d limit %0d above its start %0d", idx, seg_limit_ts, ts));

        // The next good record above the start sets the limit, however many entry points come first
        if (later_segs.size() == 0) begin
          automatic int limit = pic_w_ctb * pic_h_ctb;
          if ((idx + 1 < segs.size()) && !segs[idx+1].bad && (segs[idx+1].ts > ts) &&
              (segs[idx+1].ts < limit)) begin
            limit = segs[idx+1].ts;
          end
          check(seg_limit_ts == 18'(limit), $sformatf(
                "segment %0d limit %0d, expected %0d", idx, seg_limit_ts, limit));
        end
        for (int c = 0; c < n && !aborted && !abort_seen; c++) begin
          cur_ctu_rs <= 18'(rs + c);
          if (seg_bs_err[idx] >= 0) begin
            // Write the CTU record, then wait for the read error to abort the segment
            automatic int waited = 0;
            push_rec({26'd0, 18'(rs + c), 12'd0, `NEL_REC_CTU}, 1'b1);
            abort_word <= {26'd0, 18'(rs + c), 12'd1, 8'h11};
            stub_abort_word <= 1'b1;
            while (!abort && waited < TIMEOUT) begin
              @(posedge clk);
              waited++;
            end
            @(posedge clk);
            stub_abort_word <= 1'b0;
            check(waited < TIMEOUT, $sformatf("segment %0d aborted on the read error", idx));
            aborted = 1'b1;
          end else if (seg_err_after[idx] == c) begin
            // Start a record and fail inside it
            push_rec({26'd0, 18'(rs + c), 12'd1, 8'h11}, 1'b0);
            repeat (3) @(posedge clk);
            case (seg_err_kind[idx])
              1: res_err <= 1'b1;
              2: core_err <= 1'b1;
              default: begin
                seg_err <= 1'b1;
                seg_err_code <= `NEL_ERR_SYNTAX;
              end
            endcase
            @(posedge clk);
            seg_err  <= 1'b0;
            res_err  <= 1'b0;
            core_err <= 1'b0;
            aborted = 1'b1;
          end else begin
            push_rec({26'd0, 18'(rs + c), 12'd0, `NEL_REC_CTU}, 1'b1);
            push_rec({18'd0, 8'd0, 18'(rs + c), 12'd0, `NEL_REC_CTU_END}, 1'b1);
            ctu_done <= 1'b1;
            @(posedge clk);
            ctu_done <= 1'b0;
          end
        end
        if (!aborted) begin
          // Take every byte of the segment before its end
          automatic int waited = 0;
          while ((bytes_seen < seg_bytes[idx]) && waited < TIMEOUT && !abort_seen) begin
            @(posedge clk);
            waited++;
          end
        end
        if (!aborted && !abort_seen) begin
          repeat (4) @(posedge clk);
          check(bytes_seen == seg_bytes[idx], $sformatf(
                "segment %0d: %0d bytes, expected %0d", idx, bytes_seen, seg_bytes[idx]));
          check(subs_seen == seg_subs[idx], $sformatf(
                "segment %0d: %0d substreams, expected %0d", idx, subs_seen, seg_subs[idx]));
          seg_end <= 1'b1;
          @(posedge clk);
          seg_end <= 1'b0;
        end
        stub_busy <= 1'b0;
      end
    end
  end

  // ------------------------------------------------------------------
  // Record stream collection
  // ------------------------------------------------------------------

  logic [66:0] got_q[$];
  logic [AW-1:0] open_base_q[$];
  logic [31:0] open_offset_q[$];
  int done_count = 0;
  logic [7:0] done_error_q[$];
  logic [31:0] done_ctu_q[$];
  logic [4:0] done_slot_q[$];
  longint busy_cycles = 0;
  longint done_cycles_sum = 0;

  // Engine busy cycles and the cycles of the completions
  always @(posedge clk) begin
    if (rst_n && eng_busy) busy_cycles++;
    if (eng_done_valid) done_cycles_sum += eng_done_cycles;
  end

  always @(posedge clk) begin
    if (rs_valid && rs_ready) begin
      got_q.push_back({rs_kind, rs_last, rs_data});
      if (rs_kind == `NEL_RK_OPEN) begin
        open_base_q.push_back(rs_base);
        open_offset_q.push_back(rs_offset);
      end
    end
    if (eng_done_valid) begin
      done_count <= done_count + 1;
      done_error_q.push_back(eng_done_error);
      done_ctu_q.push_back(eng_done_err_ctu);
      done_slot_q.push_back(eng_done_slot);
    end
  end

  // ------------------------------------------------------------------
  // Picture builder
  // ------------------------------------------------------------------

  typedef struct {
    int ts;
    bit dep;
    bit bad;
    int ctus;
    int err_after;
    int err_kind;
    int bytes;
    int subs;
    int bs_err;
  } seg_t;

  typedef int int_q[$];
  seg_t segs[$];
  seg_t later_segs[$];
  logic [66:0] exp_q[$];
  int rec_beat[$];
  int entry_beat[$];
  int hdr_beats;
  int pic_w_ctb;
  int pic_h_ctb;

  function automatic logic [66:0] word_item(input logic [63:0] w, input bit last);
    return {`NEL_RK_WORD, last, w};
  endfunction

  // Write the header section and bitstream of one picture
  task automatic build_picture(input logic [AW-1:0] base, input logic [AW-1:0] bs_base,
                               output int hdr_len);
    logic [AW-1:0] a;
    logic [AW-1:0] d;
    int size = pic_w_ctb * pic_h_ctb;
    a = base;
    put_word(
        a, {
        2'd0, 3'd0, 3'd5, 3'd2, 3'd3, 3'd4, 13'(pic_h_ctb * 16), 14'(pic_w_ctb * 16), 12'd4, 8'h01
        });
    put_word(a + 8, 64'd0 | (64'(4'd8) << 3) | (64'(4'd8) << 7));
    put_word(a + 16, {27'd0, 18'(size), 9'(pic_h_ctb), 10'(pic_w_ctb)});
    put_word(a + 24, 64'd0);
    put_word(a + 32, 64'd0);
    rec_beat   = {};
    entry_beat = {};
    a += 40;
    put_word(a, {34'd0, 5'd0, 5'd0, 12'd1, 8'h03});
    put_word(a + 8, {16'(pic_h_ctb), 16'd0, 16'(pic_w_ctb), 16'd0});
    a += 16;
    d = bs_base;
    foreach (segs[k]) begin
      int n = segs[k].subs - 1;
      int words = 3 + (n + 1) / 2 + 2;
      int len = segs[k].bytes;
      logic [AW-1:0] nal_end;
      rec_beat.push_back(int'((a - base) / 16) + 1);
      entry_beat.push_back(int'((a + 32 - base) / 16) + 1);
      mem[d-1] = 8'hC1;
      for (int i = 0; i < len; i++) mem[d+i] = 8'($urandom_range(16, 255));
      nal_end = d + len;
      put_word(a, {
               segs[k].bad,
               4'd0,
               4'd0,
               1'b0,
               3'd5,
               1'b0,
               7'd30,
               1'b0,
               1'b0,
               2'd2,
               segs[k].dep,
               18'(segs[k].ts),
               12'(words),
               8'h04
               });
      put_word(a + 8, {16'(n), 8'(segs[k].bad ? 8'h10 : 8'h00), d});
      put_word(a + 16, {14'd0, 10'(k), nal_end});
      // Word 3 of a bad record is zero
      put_word(a + 24, segs[k].bad ? 64'd0 : {28'd0, 18'(segs[k].ts), 18'(segs[k].ts)});
      for (int e = 0; e < n; e += 2) begin
        logic [31:0] o0 = 32'((len * (e + 1)) / (n + 1));
        logic [31:0] o1 = 32'((len * (e + 2)) / (n + 1));
        put_word(a + 32 + 8 * (e / 2), {(e + 1 < n) ? o1 : 32'd0, o0});
      end
      put_word(a + 32 + 8 * ((n + 1) / 2), 64'h0);
      put_word(a + 40 + 8 * ((n + 1) / 2), 64'h0);
      seg_ctus[k] = segs[k].ctus;
      seg_err_after[k] = segs[k].err_after;
      seg_err_kind[k] = segs[k].err_kind;
      seg_bytes[k] = len;
      seg_subs[k] = segs[k].subs;
      seg_bs_err[k] = segs[k].bs_err;
      if (segs[k].bs_err >= 0) bs_err_q.push_back(d + segs[k].bs_err);
      a += 8 * (1 + words);
      d = nal_end + 64 + $urandom_range(0, 40);
    end
    hdr_len   = int'(a - base);
    hdr_beats = (hdr_len + 15) / 16;
  endtask

  // Expected CTU-section stream, from the sequencing rules
  task automatic expect_picture(input bit read_error = 1'b0);
    int expect_ts = 0;
    bit failed_seg = 1'b0;
    int first_err = 0;
    int first_err_ctu = -1;
    int missing = -1;
    int size = pic_w_ctb * pic_h_ctb;
    exp_q.push_back({`NEL_RK_OPEN, 1'b1, 64'd0});
    foreach (segs[k]) begin
      int status = 0;
      int last_ctu = 18'h3FFFF;
      int err_ctu = 18'h3FFFF;
      int ts = segs[k].ts;
      if (segs[k].bad) begin
        status = 8'h10;
        err_ctu = (ts < size) ? ts : 18'h3FFFF;
        failed_seg = 1'b1;
      end else if (segs[k].dep && failed_seg) begin
        status  = `NEL_ERR_DEP_SKIPPED;
        err_ctu = ts;
      end else if (ts >= size || ts < expect_ts) begin
        status = `NEL_ERR_SLICE_ADDR;
        err_ctu = ts;
        failed_seg = 1'b1;
      end else begin
        if (ts > expect_ts && missing < 0) begin
          missing = expect_ts;
          if (first_err == 0) begin
            first_err = `NEL_ERR_MISSING_CTU;
          end
        end
        for (int c = 0; c < segs[k].ctus; c++) begin
          if (segs[k].bs_err >= 0) begin
            // A read error is not tied to a CTU in the completion, only in the records
            exp_q.push_back(word_item({26'd0, 18'(ts + c), 12'd0, 8'h10}, 1'b1));
            exp_q.push_back({`NEL_RK_WORD, 1'b0, 26'd0, 18'(ts + c), 12'd1, 8'h11});
            exp_q.push_back({`NEL_RK_DROP, 1'b1, 64'd0});
            exp_q.push_back(word_item({18'd0, 8'h20, 18'(ts + c), 12'd0, 8'h16}, 1'b1));
            status = `NEL_ERR_AXI_READ;
            err_ctu = ts + c;
            last_ctu = ts + c;
            expect_ts = ts + c + 1;
            failed_seg = 1'b1;
            if (first_err == 0) begin
              first_err = status;
              first_err_ctu = -1;
            end
            break;
          end
          if (segs[k].err_after == c) begin
            exp_q.push_back({`NEL_RK_WORD, 1'b0, 26'd0, 18'(ts + c), 12'd1, 8'h11});
            exp_q.push_back({`NEL_RK_DROP, 1'b1, 64'd0});
            status = (segs[k].err_kind == 1) ? `NEL_ERR_LEVEL_RANGE :
                ((segs[k].err_kind == 2) ? `NEL_ERR_OVERRUN : `NEL_ERR_SYNTAX);
            exp_q.push_back(word_item({18'd0, 8'(status), 18'(ts + c), 12'd0, 8'h16}, 1'b1));
            err_ctu = ts + c;
            expect_ts = ts + c + 1;
            failed_seg = 1'b1;
            break;
          end
          exp_q.push_back(word_item({26'd0, 18'(ts + c), 12'd0, 8'h10}, 1'b1));
          exp_q.push_back(word_item({18'd0, 8'd0, 18'(ts + c), 12'd0, 8'h16}, 1'b1));
          last_ctu = ts + c;
        end
        if (status == 0) begin
          expect_ts  = ts + segs[k].ctus;
          failed_seg = 1'b0;
        end
      end
      if (status != 0 && first_err == 0) begin
        first_err = status;
        first_err_ctu = (err_ctu == 18'h3FFFF) ? -1 : err_ctu;
      end
      exp_q.push_back(word_item({26'd0, 8'(status), 10'(k), 12'd1, 8'h17}, 1'b0));
      exp_q.push_back(word_item({10'd0, 18'(err_ctu), 18'(last_ctu), 18'(ts)}, 1'b1));
    end
    if (expect_ts < size && missing < 0) begin
      missing = expect_ts;
      if (first_err == 0) first_err = `NEL_ERR_MISSING_CTU;
    end
    if (first_err == `NEL_ERR_MISSING_CTU) first_err_ctu = missing;
    if (read_error && (first_err == 0)) begin
      // Retried descriptor reads lose nothing, and only mark the picture
      first_err = `NEL_ERR_AXI_READ;
      first_err_ctu = -1;
    end
    exp_q.push_back(
        word_item(
        {18'd0, (missing < 0) ? 18'h3FFFF : 18'(missing), 8'(first_err), 12'd0, 8'h18}, 1'b1));
    exp_q.push_back({`NEL_RK_CLOSE, 1'b1, 64'd0});
    exp_err_q.push_back(8'(first_err));
    exp_ctu_q.push_back((first_err_ctu < 0) ? 32'hFFFFFFFF : 32'(first_err_ctu));
  endtask

  logic [ 7:0] exp_err_q[$];
  logic [31:0] exp_ctu_q[$];

  // Dispatch pictures and compare the record stream of each. The descriptor beats in errs answer
  // with an error, counted over the case. A picture in read_errors has its reads retried, and one
  // in given_up has them given up, so it ends early with a picture end record carrying AXI_READ.
  // Pictures after the first take their segments from later_segs when it is set.
  // With at_close set, each picture after the first is offered in the cycle in which the picture
  // before it hands over its CLOSE, so that it starts in the next cycle with no pending picture.
  task automatic run_case(input string name, input int pictures, input int errs[$] = {},
                          input bit [7:0] read_errors = 8'd0, input bit [7:0] given_up = 8'd0,
                          input bit at_close = 1'b0);
    logic [AW-1:0] base;
    int hdr_len;
    int waited;
    int exp_start[$];
    int got_start[$];
    got_q = {};
    exp_q = {};
    exp_err_q = {};
    exp_ctu_q = {};
    done_error_q = {};
    done_ctu_q = {};
    done_slot_q = {};
    open_base_q = {};
    open_offset_q = {};
    done_count = 0;
    check(!eng_busy, $sformatf("%s: engine idle at the start", name));
    busy_cycles = 0;
    done_cycles_sum = 0;
    ds_err_beats = errs;
    u_ds_model.beats = 0;
    $display("tb_eng_seq: case %s", name);
    for (int p = 0; p < pictures; p++) begin
      if ((p == 1) && (later_segs.size() != 0)) segs = later_segs;
      base = AW'(40'h100000 + 40'h10000 * p);
      build_picture(base, base + 40'h8000, hdr_len);
      exp_start.push_back(exp_q.size());
      expect_picture(read_errors[p] || given_up[p]);
      @(negedge clk);
      disp_slot <= 5'(p + 3);
      disp_rec_addr <= base;
      disp_rec_size <= 32'h10000;
      disp_hdr_len <= 32'(hdr_len + hdr_pad);
      disp_seg_count <= 10'(segs.size());
      if (at_close && (p > 0)) begin
        // Offer the picture in the CLOSE cycle of the one before
        close_arm <= 1'b1;
        @(posedge clk iff pic_switch);
        check(disp_ready && !nxt_valid, $sformatf(
              "%s: picture %0d taken in the CLOSE cycle of the picture before", name, p));
        close_arm <= 1'b0;
      end else begin
        disp_valid <= 1'b1;
        @(posedge clk);
        while (!disp_ready) @(posedge clk);
        @(negedge clk);
        disp_valid <= 1'b0;
      end
    end
    exp_start.push_back(exp_q.size());
    waited = 0;
    while (done_count < pictures && waited < TIMEOUT) begin
      @(posedge clk);
      waited++;
    end
    check(done_count == pictures, $sformatf("%s: %0d completions", name, done_count));

    // The busy cycles of the case are the sum of the completions' cycles
    waited = 0;
    while (eng_busy && waited < TIMEOUT) begin
      @(posedge clk);
      waited++;
    end
    @(negedge clk);
    check(busy_cycles == done_cycles_sum, $sformatf(
          "%s: %0d busy cycles, completions hold %0d", name, busy_cycles, done_cycles_sum));
    check(ds_err_beats.size() == 0, $sformatf(
          "%s: %0d descriptor errors not reached", name, ds_err_beats.size()));

    // Split the items at each OPEN
    foreach (got_q[i]) if (got_q[i][66:65] == `NEL_RK_OPEN) got_start.push_back(i);
    got_start.push_back(got_q.size());
    check(got_start.size() == pictures + 1, $sformatf(
          "%s: %0d pictures opened", name, got_start.size() - 1));
    for (int p = 0; p < pictures && p + 1 < got_start.size(); p++) begin
      int n = got_start[p+1] - got_start[p];
      int m = exp_start[p+1] - exp_start[p];
      int first = -1;
      for (int i = 0; i < n && i < m; i++) begin
        logic [66:0] g = got_q[got_start[p]+i];
        logic [66:0] e = exp_q[exp_start[p]+i];
        if (g[66:65] != `NEL_RK_WORD) begin
          g[64:0] = {1'b1, 64'd0};
          e[64:0] = {1'b1, 64'd0};
        end
        if (g != e) begin
          first = i;
          break;
        end
      end
      if ((first < 0) && (n != m)) first = (n < m) ? n : m;
      if (given_up[p]) begin
        // Whatever was decoded before the reads were given up matches, and the picture is closed
        logic [66:0] end_word = (n >= 2) ? got_q[got_start[p+1]-2] : 67'd0;
        check(n >= 3, $sformatf("%s: picture %0d given up with %0d items", name, p, n));
        check(
            (got_q[got_start[p+1]-1][66:65] == `NEL_RK_CLOSE) && (end_word[7:0] == 8'h18) &&
              (end_word[27:20] == `NEL_ERR_AXI_READ),
            $sformatf("%s: picture %0d ends with a picture end record carrying AXI_READ", name, p));
        check((first < 0) || (first + 8 >= n), $sformatf(
              "%s: picture %0d differs at item %0d of %0d before its reads were given up",
              name,
              p,
              first,
              n
              ));
      end else begin
        check(first < 0, $sformatf(
              "%s: picture %0d item %0d of %0d (expected %0d) %h expected %h",
              name,
              p,
              first,
              n,
              m,
              (first >= 0 && first < n) ? got_q[got_start[p]+first] : 67'd0,
              (first >= 0 && first < m) ? exp_q[exp_start[p]+first] : 67'd0
              ));
      end
    end
    for (int i = 0; i < done_error_q.size() && i < exp_err_q.size(); i++) begin
      check(done_error_q[i] == exp_err_q[i], $sformatf(
            "%s: completion error %h expected %h", name, done_error_q[i], exp_err_q[i]));
      check(done_ctu_q[i] == exp_ctu_q[i], $sformatf(
            "%s: completion CTU %h expected %h", name, done_ctu_q[i], exp_ctu_q[i]));
    end
    foreach (open_offset_q[i]) check(open_offset_q[i] != 0, "OPEN carries the header length");
    bs_hold = 0;
    later_segs = {};
  endtask

  // Descriptor beat holding the record of segment k, or its first entry-point word, in the layout
  // that build_picture writes (a 40-byte picture record and a 16-byte tiles record come first)
  function automatic int seg_beat(input int k, input bit entry);
    int at = 56;
    for (int j = 0; j < k; j++) at += 8 * (1 + 3 + segs[j].subs / 2 + 2);
    return (at + (entry ? 32 : 0)) / 16 + 1;
  endfunction

  function automatic int pic_beats();
    int at = 56;
    foreach (segs[j]) at += 8 * (1 + 3 + segs[j].subs / 2 + 2);
    return (at + 15) / 16;
  endfunction

  function automatic int_q run_of(input int first, input int count);
    int_q q;
    for (int i = 0; i < count; i++) q.push_back(first + i);
    return q;
  endfunction

  function automatic seg_t mk(input int ts, input bit dep, input bit bad, input int ctus,
                              input int err_after, input int bytes, input int subs,
                              input int bs_err = -1, input int err_kind = 0);
    seg_t s;
    s.bs_err = bs_err;
    s.ts = ts;
    s.dep = dep;
    s.bad = bad;
    s.ctus = ctus;
    s.err_after = err_after;
    s.err_kind = err_kind;
    s.bytes = bytes;
    s.subs = subs;
    return s;
  endfunction

  initial begin
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    pic_w_ctb = 4;
    pic_h_ctb = 3;

    // Three good segments, one with substreams
    segs = {mk(0, 0, 0, 4, -1, 60, 1), mk(4, 0, 0, 4, -1, 200, 3), mk(8, 1, 0, 4, -1, 90, 2)};
    run_case("good segments", 1);

    // A bad record, a dependent segment after it, and a gap
    segs = {
      mk(0, 0, 0, 3, -1, 50, 1),
      mk(3, 0, 1, 2, -1, 40, 1),
      mk(5, 1, 0, 2, -1, 40, 1),
      mk(7, 0, 0, 5, -1, 80, 2)
    };
    run_case("bad record and dependent skip", 1);

    // Segment address going backward and a missing tail
    segs = {mk(0, 0, 0, 5, -1, 50, 1), mk(3, 0, 0, 2, -1, 40, 1), mk(5, 0, 0, 4, -1, 40, 1)};
    run_case("slice address below expected and missing tail", 1);

    // Error abort, dependent skip, then an independent segment at a higher address
    segs = {mk(0, 0, 0, 4, 2, 120, 2), mk(4, 1, 0, 2, -1, 40, 1), mk(6, 0, 0, 6, -1, 100, 3)};
    run_case("error abort", 1);

    // Read error on the bitstream stream in mid-CTU, then an independent segment
    segs = {
      mk(0, 0, 0, 3, -1, 60, 1),
      mk(3, 0, 0, 4, -1, 300, 2, 150),
      mk(4, 1, 0, 2, -1, 40, 1),
      mk(6, 0, 0, 6, -1, 100, 3)
    };
    run_case("bitstream read error", 1);

    // Two pictures back to back
    segs = {mk(0, 0, 0, 6, -1, 70, 2), mk(6, 0, 0, 6, -1, 70, 1)};
    run_case("two pictures", 2);

    // Segments with more entry points than the reader queues, whose next records are read ahead
    segs = {mk(0, 0, 0, 5, -1, 400, 20), mk(5, 0, 0, 7, -1, 90, 3)};
    run_case("entry points past the queue", 2);
    segs = {mk(0, 0, 0, 3, -1, 300, 18), mk(3, 0, 0, 4, -1, 400, 19), mk(7, 0, 0, 5, -1, 60, 2)};
    run_case("entry points past the queue in two records in a row", 2);

    // Descriptor read errors that are retried, at each place in the header section
    segs = {mk(0, 0, 0, 4, -1, 60, 1), mk(4, 0, 0, 4, -1, 200, 5), mk(8, 1, 0, 4, -1, 90, 2)};
    run_case("descriptor read error on the picture record", 1, {1}, 8'b1);
    run_case("descriptor read error on a slice record", 1, {seg_beat(1, 0)}, 8'b1);
    // The beat after the first entry-point word, since the first one still holds record words
    run_case("descriptor read error on entry points", 1, {seg_beat(1, 1) + 1}, 8'b1);
    run_case("three descriptor read errors in a row", 1, run_of(seg_beat(2, 0), 3), 8'b1);
    run_case("descriptor read error on the pending picture", 2, {pic_beats() + 1}, 8'b10);

    // Descriptor reads given up before the first segment, while a segment waits for its
    // record after it, its bytes, or decodes, and on the pending picture
    run_case("descriptor reads given up at the picture record", 1, run_of(1, 4), 8'b0, 8'b1);
    run_case("descriptor reads given up at the next record", 1, run_of(seg_beat(1, 0), 4), 8'b0,
             8'b1);
    bs_hold = 3000;
    run_case("descriptor reads given up while bytes are awaited", 1, run_of(seg_beat(2, 0), 4),
             8'b0, 8'b1);
    segs = {mk(0, 0, 0, 6, -1, 600, 1), mk(6, 0, 0, 3, -1, 60, 1), mk(9, 0, 0, 3, -1, 60, 1)};
    run_case("descriptor reads given up while a segment decodes", 1, run_of(seg_beat(2, 0), 4),
             8'b0, 8'b1);
    run_case("pending picture given up", 3, run_of(pic_beats() + 1, 4), 8'b0, 8'b010);

    // A picture that ends on a bad last segment while the reader still skips the segment's long
    // record, with the next picture queued but not started, then that picture decoded in full.
    // Segment 0 is the same in both, because the stub owner looks its segments up by index.
    segs = {mk(0, 0, 0, 6, -1, 70, 2), mk(6, 0, 1, 6, -1, 40, 2001)};
    later_segs = {mk(0, 0, 0, 6, -1, 70, 2), mk(6, 0, 0, 6, -1, 70, 3)};
    run_case("picture end while its header section streams", 2);

    // Errors from the residual unit and the core, a bad record outside the picture, a gap alone,
    // and a skipped dependent segment with entry points, with the record source held back
    rs_ready_pct = 60;
    segs = {
      mk(0, 0, 0, 3, 1, 60, 1, -1, 1),
      mk(3, 1, 0, 2, -1, 90, 3),
      mk(5, 0, 0, 3, 2, 60, 1, -1, 2),
      mk(20, 0, 1, 2, -1, 40, 1),
      mk(8, 0, 0, 4, -1, 60, 2)
    };
    run_case("residual and core errors with the record source held", 1);
    segs = {mk(0, 0, 0, 4, -1, 60, 1), mk(6, 0, 0, 6, -1, 70, 2)};
    run_case("gap alone", 2);

    // A record FIFO that fills, and header sections with words after the last record
    rs_ready_pct = 5;
    hdr_pad = 40;
    segs = {mk(0, 0, 0, 6, -1, 70, 2), mk(6, 0, 0, 6, 3, 70, 1)};
    run_case("record FIFO full and header tail", 2);
    hdr_pad = 0;
    rs_ready_pct = 100;

    // Bad records as the picture's first error: whose header failed before its address, so that
    // the address is all ones, first in the picture and after a good segment, and one inside the
    // picture. Neither the slice end record nor the completion may take the all-ones address for
    // a CTU.
    segs = {mk(18'h3FFFF, 0, 1, 2, -1, 40, 1), mk(0, 0, 0, 12, -1, 120, 3)};
    run_case("first bad record with an unknown address", 1);
    segs = {
      mk(0, 0, 0, 4, -1, 60, 1),
      mk(18'h3FFFF, 0, 1, 2, -1, 40, 1),
      mk(4, 1, 0, 2, -1, 40, 1),
      mk(4, 0, 0, 8, -1, 90, 2)
    };
    run_case("later bad record with an unknown address", 1);
    segs = {mk(0, 0, 0, 4, -1, 60, 1), mk(4, 0, 1, 2, -1, 40, 1), mk(4, 0, 0, 8, -1, 90, 2)};
    run_case("later bad record with an address inside the picture", 1);

    // A good picture after the failures
    segs = {mk(0, 0, 0, 6, -1, 70, 2), mk(6, 0, 0, 6, -1, 70, 1)};
    run_case("good picture after failures", 1);

    // Pictures that start in the cycle after the CLOSE of the one before, with no pending picture
    segs = {mk(0, 0, 0, 6, -1, 70, 2), mk(6, 0, 0, 6, -1, 70, 1)};
    run_case("pictures offered in the CLOSE cycle", 3, .at_close(1'b1));

    repeat (20) @(posedge clk);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("tb_eng_seq: failures");
    $finish;
  end

  initial begin
    repeat (2000000) @(posedge clk);
    $error("tb_eng_seq: time limit");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule

// Read stream model with one current and one queued range
module nel_tb_stream #(
    parameter int AW          = 40,
    parameter bit ERR_BY_BEAT = 0
) (
    input  logic          clk,
    input  logic          rst_n,
    input  logic          rq_valid,
    output logic          rq_ready,
    input  logic [AW-1:0] rq_addr,
    input  logic [  31:0] rq_len,
    output logic          rd_valid,
    input  logic          rd_ready,
    output logic [ 127:0] rd_data,
    output logic [  15:0] rd_keep,
    output logic          rd_last,
    output logic          rd_err,
    input  logic          fl_req,
    output logic          fl_busy
);

  logic [AW-1:0] q_addr[$];
  logic [AW-1:0] q_end[$];
  logic [AW-1:0] beat;
  bit active = 1'b0;
  int flush_wait = 0;
  int beats = 0;
  wire held = !ERR_BY_BEAT && (tb_eng_seq.bs_hold != 0);

  // Hold new ranges for a while when the testbench asks, to stretch the wait for a segment's bytes
  always @(posedge clk) begin
    if (held) tb_eng_seq.bs_hold <= tb_eng_seq.bs_hold - 1;
  end


  always @(posedge clk) begin
    if (!rst_n) begin
      rd_valid <= 1'b0;
      rd_err   <= 1'b0;
      active = 1'b0;
      q_addr = {};
      q_end  = {};
    end else begin
      if (rq_valid && rq_ready && rq_len != 0) begin
        q_addr.push_back(rq_addr);
        q_end.push_back(rq_addr + rq_len);
      end
      if (rd_valid && rd_ready) begin
        rd_valid <= 1'b0;
        if (rd_last) active = 1'b0;
        else beat = beat + 16;
      end
      if (ERR_BY_BEAT && rd_valid && rd_ready && rd_err) begin
        // An error response flushes the stream, as the fetch unit does
        q_addr = {};
        q_end = {};
        active = 1'b0;
        flush_wait = 6;
      end else if (fl_req) begin
        q_addr = {};
        q_end  = {};
        active = 1'b0;
        rd_valid <= 1'b0;
        flush_wait = 6;
      end else if (flush_wait != 0) begin
        flush_wait--;
      end else begin
        if (!active && q_addr.size() > 0) begin
          active = 1'b1;
          beat   = {q_addr[0][AW-1:4], 4'h0};
        end
        if (active && !(rd_valid && !rd_ready) && $urandom_range(0, 3) != 0) begin
          logic [127:0] d;
          logic [ 15:0] k;
          for (int i = 0; i < 16; i++) begin
            k[i] = (beat + i >= q_addr[0]) && (beat + i < q_end[0]);
            d[8*i+:8] = k[i] ? tb_eng_seq.mem_byte(beat + i) : 8'h00;
          end
          rd_valid <= 1'b1;
          rd_data  <= d;
          rd_keep  <= k;
          rd_last  <= (beat + 16 >= q_end[0]);
          rd_err   <= 1'b0;
          beats++;
          if (ERR_BY_BEAT) begin
            foreach (tb_eng_seq.ds_err_beats[i]) begin
              if (tb_eng_seq.ds_err_beats[i] == beats) begin
                rd_err  <= 1'b1;
                rd_last <= 1'b1;
                rd_keep <= '0;
                tb_eng_seq.ds_err_beats.delete(i);
                break;
              end
            end
          end
          foreach (tb_eng_seq.bs_err_q[i]) begin
            if ((tb_eng_seq.bs_err_q[i] >= beat) && (tb_eng_seq.bs_err_q[i] < beat + 16)) begin
              rd_err <= 1'b1;
              tb_eng_seq.bs_err_q.delete(i);
              break;
            end
          end
          if (beat + 16 >= q_end[0]) begin
            q_addr.pop_front();
            q_end.pop_front();
          end
        end
      end
    end

    // Drive the handshake outputs from registers, since the queues change with blocking
    // assignments at the clock edge and a combinational output would race the design's flops
    rq_ready <= rst_n && (q_addr.size() + (active ? 1 : 0) < 2) && (flush_wait == 0) && !held;
    fl_busy  <= (flush_wait != 0);
  end

endmodule
