// Engine picture and segment control
`include "nel_defs.vh"

module nel_eng_ctl #(
    parameter AXI_ADDR_WIDTH = 40
) (
    input  wire                      clk,
    input  wire                      rst_n,
    // Dispatch
    input  wire                      disp_valid,
    output wire                      disp_ready,
    input  wire [               4:0] disp_slot,
    input  wire [AXI_ADDR_WIDTH-1:0] disp_rec_addr,
    input  wire [              31:0] disp_rec_size,
    input  wire [              31:0] disp_hdr_len,
    input  wire [               9:0] disp_seg_count,
    output wire                      eng_busy,
    // Pictures held
    output wire                      cur_valid,
    output wire [               4:0] cur_slot,
    output wire [AXI_ADDR_WIDTH-1:0] cur_base,
    output wire [              31:0] cur_size,
    output wire [              31:0] cur_hdr_len,
    output wire [               9:0] cur_seg_count,
    output wire                      nxt_valid,
    output wire [AXI_ADDR_WIDTH-1:0] nxt_base,
    output wire [              31:0] nxt_hdr_len,
    output wire [               9:0] nxt_seg_count,
    output wire                      pic_switch,
    // Descriptor reader
    input  wire                      pic_ready,
    input  wire [              17:0] pic_size_ctb,
    input  wire [               1:0] seg_count_q,
    input  wire [             255:0] seg_head,
    input  wire [             255:0] seg_second,
    input  wire                      head_entry_done,
    output wire                      seg_pop,
    output wire                      seg_flush,
    input  wire                      pic_fail,
    input  wire                      read_err,
    // Bitstream ranges
    output wire [               9:0] seg_idx,
    output wire                      range_phase,
    output wire                      run_phase,
    output wire                      halt,
    output wire                      head_skip,
    output wire                      seg_go,
    output wire                      flush_now,
    output wire                      push_cancel,
    input  wire                      head_tagged,
    input  wire                      range_busy,
    input  wire                      sub_busy,
    output wire                      feed_drop,
    input  wire                      by_err,
    // Segment control
    output reg                       seg_start,
    output reg  [              63:0] seg_word0,
    output reg  [              63:0] seg_word3,
    output reg  [               9:0] seg_index,
    output reg  [              17:0] seg_limit_ts,
    output wire                      abort,
    input  wire                      ctu_done,
    input  wire [              17:0] cur_ctu_rs,
    input  wire                      seg_end,
    input  wire                      seg_err,
    input  wire [               7:0] seg_err_code,
    input  wire                      res_err,
    input  wire [               7:0] res_err_code,
    input  wire                      core_err,
    input  wire [               7:0] core_err_code,
    output wire                      seg_running,
    // Read stop
    output wire                      stop,
    input  wire                      owner_request,
    input  wire                      cu_rec_wait,
    input  wire                      rec_afull,
    // Records
    input  wire                      own_rec_valid,
    input  wire                      own_rec_busy,
    output reg                       item_valid,
    input  wire                      item_ready,
    output reg  [               1:0] item_kind,
    output reg  [              63:0] item_data,
    output reg                       item_last,
    output wire                      seg_begin,
    input  wire                      in_record,
    input  wire [              17:0] last_ctu,
    input  wire                      last_end_valid,
    input  wire [              17:0] last_end,
    input  wire [              17:0] ends_in,
    input  wire                      open_busy,
    // Completion fields
    output wire [               7:0] pic_err,
    output wire [              31:0] pic_err_ctu,
    output wire [              31:0] pic_bins,
    output wire [              31:0] pic_cycles,
    // Missing CTU conversion
    output wire                      cv_start,
    output wire [              17:0] missing_ts,
    input  wire                      cv_busy,
    input  wire [              17:0] cv_rs,
    // Bin counts
    input  wire                      cnt_reg,
    input  wire [               2:0] cnt_byp,
    input  wire                      cnt_trm
);

  localparam AW = AXI_ADDR_WIDTH;
  localparam [17:0] NO_CTU = 18'h3FFFF;
  localparam [7:0] TYPE_CTU_END = `NEL_REC_CTU_END;
  localparam [7:0] TYPE_SLICE_END = `NEL_REC_SLICE_END;
  localparam [7:0] TYPE_PICTURE_END = `NEL_REC_PICTURE_END;

  // Segment loop states
  localparam [3:0] M_IDLE = 4'd0;
  localparam [3:0] M_WAIT = 4'd1;
  localparam [3:0] M_RANGE = 4'd2;
  localparam [3:0] M_RUN = 4'd3;
  localparam [3:0] M_QUIET = 4'd4;
  localparam [3:0] M_DROP = 4'd5;
  localparam [3:0] M_CTU_END = 4'd6;
  localparam [3:0] M_SLICE_END0 = 4'd7;
  localparam [3:0] M_SLICE_END1 = 4'd8;
  localparam [3:0] M_POP = 4'd9;
  localparam [3:0] M_PIC_END = 4'd10;
  localparam [3:0] M_CONVERT = 4'd11;
  localparam [3:0] M_PIC_REC = 4'd12;
  localparam [3:0] M_CLOSE = 4'd13;
  localparam [3:0] M_OPEN = 4'd14;
  localparam [3:0] M_STOP = 4'd15;

  // Cycles with record room that a read stop waits at most
  localparam STOP_COUNT_W = 5;
  localparam [STOP_COUNT_W-1:0] STOP_CYCLES = 5'd31;

  // Pictures held
  reg cur_valid_reg;
  reg cur_valid_next;
  reg [4:0] cur_slot_reg;
  reg [4:0] cur_slot_next;
  reg [AW-1:0] cur_base_reg;
  reg [AW-1:0] cur_base_next;
  reg [31:0] cur_size_reg;
  reg [31:0] cur_size_next;
  reg [31:0] cur_hdr_reg;
  reg [31:0] cur_hdr_next;
  reg [9:0] cur_segs_reg;
  reg [9:0] cur_segs_next;
  reg nxt_valid_reg;
  reg nxt_valid_next;
  reg [4:0] nxt_slot_reg;
  reg [4:0] nxt_slot_next;
  reg [AW-1:0] nxt_base_reg;
  reg [AW-1:0] nxt_base_next;
  reg [31:0] nxt_size_reg;
  reg [31:0] nxt_size_next;
  reg [31:0] nxt_hdr_reg;
  reg [31:0] nxt_hdr_next;
  reg [9:0] nxt_segs_reg;
  reg [9:0] nxt_segs_next;

  // Segment loop
  reg [3:0] state_reg;
  reg [3:0] state_next;
  reg [9:0] seg_idx_reg;
  reg [9:0] seg_idx_next;
  reg failed_reg;
  reg failed_next;
  reg [17:0] expect_reg;
  reg [17:0] expect_next;
  reg [17:0] ctu_count_reg;
  reg [17:0] ctu_count_next;
  reg [7:0] status_reg;
  reg [7:0] status_next;
  reg [17:0] err_rs_reg;
  reg [17:0] err_rs_next;
  reg decoding_reg;
  reg decoding_next;
  reg head_skip_reg;
  reg head_skip_next;
  reg [7:0] pic_err_reg;
  reg [7:0] pic_err_next;
  reg [17:0] pic_err_rs_reg;
  reg [17:0] pic_err_rs_next;
  reg missing_valid_reg;
  reg missing_valid_next;
  reg [17:0] missing_ts_reg;
  reg [17:0] missing_ts_next;
  reg [31:0] bins_reg;
  reg [31:0] bins_next;
  reg [31:0] cycles_reg;
  reg [31:0] cycles_next;
  reg [STOP_COUNT_W-1:0] stop_count_reg;
  reg [STOP_COUNT_W-1:0] stop_count_next;

  // Error noted this cycle, the first one winning
  reg note_valid;
  reg [7:0] note_code;
  reg [17:0] note_rs;

  // Outputs of the segment loop
  reg abort_reg;
  reg abort_next;
  reg flush_next;
  reg feed_drop_reg;
  reg feed_drop_next;
  reg seg_start_next;
  reg [63:0] seg_word0_next;
  reg [63:0] seg_word3_next;
  reg [9:0] seg_index_next;
  reg [17:0] seg_limit_next;
  reg pop;
  reg flush_records;
  reg switch_pic;
  reg go;
  reg cancel_push;
  reg begin_seg;
  reg convert;

  // Segment record fields
  wire [63:0] head_w0 = seg_head[63:0];
  wire [63:0] head_w1 = seg_head[127:64];
  wire [63:0] head_w2 = seg_head[191:128];
  wire [63:0] head_w3 = seg_head[255:192];
  wire head_bad = head_w0[63];
  wire head_dependent = head_w0[38];
  wire [17:0] head_rs = head_w0[37:20];
  wire [17:0] head_ts = head_w3[35:18];
  wire [9:0] head_index = head_w2[49:40];
  wire [7:0] head_code = (head_w1[47:40] == 8'd0) ? `NEL_ERR_HDR_SLICE : head_w1[47:40];
  wire second_bad = seg_second[63];
  wire [17:0] second_ts = seg_second[192+35:192+18];
  wire second_same_pic = (seg_idx_reg + 1'b1 < cur_segs_reg) && (seg_count_q >= 2'd2);
  wire last_seg = (seg_idx_reg + 1'b1 >= cur_segs_reg);

  // A segment starts once the record after it is read, which sets its CTU limit
  wire head_ready = (seg_count_q != 2'd0) && (last_seg || (seg_count_q >= 2'd2));
  wire bin_error = seg_err || res_err || core_err;
  wire error_now = bin_error || by_err || pic_fail;
  wire [7:0] error_code = core_err ? core_err_code : (seg_err ? seg_err_code :
      (res_err ? res_err_code : `NEL_ERR_AXI_READ));
  wire [17:0] error_ts = head_ts + ctu_count_reg;
  wire [17:0] limit_ts = (second_same_pic && !second_bad && (second_ts > head_ts) &&
      (second_ts < pic_size_ctb)) ? second_ts : pic_size_ctb;

  always @* begin
    cur_valid_next = cur_valid_reg;
    cur_slot_next = cur_slot_reg;
    cur_base_next = cur_base_reg;
    cur_size_next = cur_size_reg;
    cur_hdr_next = cur_hdr_reg;
    cur_segs_next = cur_segs_reg;
    nxt_valid_next = nxt_valid_reg;
    nxt_slot_next = nxt_slot_reg;
    nxt_base_next = nxt_base_reg;
    nxt_size_next = nxt_size_reg;
    nxt_hdr_next = nxt_hdr_reg;
    nxt_segs_next = nxt_segs_reg;
    state_next = state_reg;
    seg_idx_next = seg_idx_reg;
    failed_next = failed_reg;
    expect_next = expect_reg;
    ctu_count_next = ctu_count_reg;
    status_next = status_reg;
    err_rs_next = err_rs_reg;
    decoding_next = decoding_reg;
    head_skip_next = head_skip_reg;
    pic_err_next = pic_err_reg;
    pic_err_rs_next = pic_err_rs_reg;
    missing_valid_next = missing_valid_reg;
    missing_ts_next = missing_ts_reg;
    bins_next = bins_reg;
    cycles_next = cycles_reg;
    stop_count_next = {STOP_COUNT_W{1'b0}};
    note_valid = 1'b0;
    note_code = `NEL_ERR_NONE;
    note_rs = NO_CTU;
    abort_next = 1'b0;
    flush_next = 1'b0;
    feed_drop_next = 1'b0;
    seg_start_next = 1'b0;
    seg_word0_next = seg_word0;
    seg_word3_next = seg_word3;
    seg_index_next = seg_index;
    seg_limit_next = seg_limit_ts;
    pop = 1'b0;
    flush_records = 1'b0;
    switch_pic = 1'b0;
    go = 1'b0;
    cancel_push = 1'b0;
    begin_seg = 1'b0;
    convert = 1'b0;
    item_valid = 1'b0;
    item_kind = `NEL_RK_WORD;
    item_data = 64'd0;
    item_last = 1'b1;

    // Count the picture's bins and cycles
    if (cur_valid_reg) begin
      cycles_next = cycles_reg + 1'b1;
      bins_next   = bins_reg + {31'd0, cnt_reg} + {29'd0, cnt_byp} + {31'd0, cnt_trm};
    end
    if (ctu_done && decoding_reg) begin
      ctu_count_next = ctu_count_reg + 1'b1;
    end
    if (read_err) begin
      note_valid = 1'b1;
      note_code  = `NEL_ERR_AXI_READ;
    end

    case (state_reg)
      M_IDLE: begin
        if (cur_valid_reg && (pic_ready || pic_fail) && !open_busy) begin
          state_next = M_OPEN;
        end
      end

      M_OPEN: begin
        item_valid = 1'b1;
        item_kind  = `NEL_RK_OPEN;
        if (item_ready) begin
          seg_idx_next = 10'd0;
          failed_next = 1'b0;
          expect_next = 18'd0;
          missing_valid_next = 1'b0;
          state_next = ((cur_segs_reg == 10'd0) || pic_fail) ? M_PIC_END : M_WAIT;
        end
      end

      M_WAIT: begin
        if (pic_fail) begin
          state_next = M_PIC_END;
        end else if (head_ready) begin
          begin_seg = 1'b1;
          ctu_count_next = 18'd0;
          err_rs_next = NO_CTU;
          if (head_bad) begin
            status_next = head_code;
            err_rs_next = (head_rs < pic_size_ctb) ? head_rs : NO_CTU;
            if (!note_valid) begin
              note_valid = 1'b1;
              note_code  = head_code;
              note_rs    = err_rs_next;
            end
            failed_next = 1'b1;
            head_skip_next = 1'b1;
            state_next = M_SLICE_END0;
          end else if (head_dependent && failed_reg) begin
            status_next = `NEL_ERR_DEP_SKIPPED;
            err_rs_next = head_rs;
            if (!note_valid) begin
              note_valid = 1'b1;
              note_code  = `NEL_ERR_DEP_SKIPPED;
              note_rs    = head_rs;
            end
            head_skip_next = 1'b1;
            state_next = M_SLICE_END0;
          end else if ((head_ts >= pic_size_ctb) || (head_ts < expect_reg)) begin
            status_next = `NEL_ERR_SLICE_ADDR;
            err_rs_next = head_rs;
            if (!note_valid) begin
              note_valid = 1'b1;
              note_code  = `NEL_ERR_SLICE_ADDR;
              note_rs    = head_rs;
            end
            failed_next = 1'b1;
            head_skip_next = 1'b1;
            state_next = M_SLICE_END0;
          end else begin
            if ((head_ts > expect_reg) && !missing_valid_reg) begin
              missing_valid_next = 1'b1;
              missing_ts_next = expect_reg;
              convert = 1'b1;
              if (!note_valid) begin
                note_valid = 1'b1;
                note_code  = `NEL_ERR_MISSING_CTU;
              end
            end
            status_next = `NEL_ERR_NONE;
            state_next  = M_RANGE;
          end
        end
      end

      M_RANGE: begin
        // Start once the segment's bytes are requested, here or ahead of time
        if (pic_fail) begin
          status_next = `NEL_ERR_AXI_READ;
          failed_next = 1'b1;
          flush_next = 1'b1;
          head_skip_next = 1'b1;
          state_next = M_SLICE_END0;
        end else if (head_tagged && !range_busy) begin
          go = 1'b1;
          seg_start_next = 1'b1;
          seg_word0_next = head_w0;
          seg_word3_next = head_w3;
          seg_index_next = head_index;
          seg_limit_next = limit_ts;
          decoding_next = 1'b1;
          state_next = M_RUN;
        end
      end

      M_RUN: begin
        if (error_now) begin
          // A read error carries no CTU in the completion, since the bad CTU end record has it
          status_next = error_code;
          err_rs_next = cur_ctu_rs;
          if (!note_valid) begin
            note_valid = 1'b1;
            note_code  = error_code;
            note_rs    = (error_code == `NEL_ERR_AXI_READ) ? NO_CTU : cur_ctu_rs;
          end
          failed_next = 1'b1;
          expect_next = error_ts + 1'b1;
          decoding_next = 1'b0;
          head_skip_next = 1'b1;
          if (by_err && !bin_error && !pic_fail) begin
            state_next = M_STOP;
          end else begin
            abort_next  = 1'b1;
            flush_next  = 1'b1;
            cancel_push = 1'b1;
            state_next  = M_DROP;
          end
        end else if (seg_end) begin
          status_next = `NEL_ERR_NONE;
          failed_next = 1'b0;
          expect_next = head_ts + ctu_count_reg;
          state_next  = M_QUIET;
        end
      end

      M_STOP: begin
        // Hold every bin after a read error, but let the owners push the records of the
        // syntax already decoded. An intra CU record waits for its mode derivation and room in
        // the coding-tree queue, so abort once the owner asks for a bin with no CU record
        // waiting, on a bin error, or after a bounded number of cycles with record room.
        if (bin_error || pic_fail || (owner_request && !cu_rec_wait) ||
            (stop_count_reg == STOP_CYCLES)) begin
          abort_next  = 1'b1;
          flush_next  = 1'b1;
          cancel_push = 1'b1;
          state_next  = M_DROP;
        end else begin
          stop_count_next = stop_count_reg + {{(STOP_COUNT_W - 1) {1'b0}}, !rec_afull};
        end
      end

      M_QUIET: begin
        // Reset the segment once every CTU end record is in the FIFO, as it closes its CTU
        if ((ends_in == ctu_count_reg) && !own_rec_valid) begin
          abort_next = 1'b1;
          feed_drop_next = 1'b1;
          decoding_next = 1'b0;
          state_next = M_SLICE_END0;
        end
      end

      M_DROP: begin
        // Wait out the owner words of the abort cycle, since one of them can start a record,
        // and the residual and coding-tree records that were complete before the error
        if (own_rec_valid || own_rec_busy) begin
          state_next = M_DROP;
        end else if (in_record) begin
          item_valid = 1'b1;
          item_kind  = `NEL_RK_DROP;
          if (item_ready) state_next = M_CTU_END;
        end else begin
          state_next = M_CTU_END;
        end
      end

      M_CTU_END: begin
        if (last_end_valid && (last_end == err_rs_reg)) begin
          state_next = M_SLICE_END0;
        end else begin
          item_valid = 1'b1;
          item_data  = {18'd0, status_reg, err_rs_reg, 12'd0, TYPE_CTU_END};
          if (item_ready) state_next = M_SLICE_END0;
        end
      end

      M_SLICE_END0: begin
        // Skip a segment queued ahead only when the one before ran past its start
        if (head_skip_reg && head_tagged) begin
          flush_next = 1'b1;
        end
        item_valid = 1'b1;
        item_last  = 1'b0;
        item_data  = {26'd0, status_reg, head_index, 12'd1, TYPE_SLICE_END};
        if (item_ready) state_next = M_SLICE_END1;
      end

      M_SLICE_END1: begin
        item_valid = 1'b1;
        item_data  = {10'd0, err_rs_reg, last_ctu, head_rs};
        if (item_ready) state_next = M_POP;
      end

      M_POP: begin
        if (pic_fail) begin
          state_next = M_PIC_END;
        end else if (head_entry_done && !sub_busy) begin
          pop = 1'b1;
          head_skip_next = 1'b0;
          seg_idx_next = seg_idx_reg + 1'b1;
          state_next = last_seg ? M_PIC_END : M_WAIT;
        end
      end

      M_PIC_END: begin
        // Drop the queued records of a picture whose descriptors could not be read
        flush_records = pic_fail;
        if ((expect_reg < pic_size_ctb) && !missing_valid_reg && !pic_fail) begin
          missing_valid_next = 1'b1;
          missing_ts_next = expect_reg;
          convert = 1'b1;
          if (!note_valid) begin
            note_valid = 1'b1;
            note_code  = `NEL_ERR_MISSING_CTU;
          end
        end
        state_next = M_CONVERT;
      end

      M_CONVERT: begin
        if (!cv_busy) begin
          if ((pic_err_reg == `NEL_ERR_MISSING_CTU) && (pic_err_rs_reg == NO_CTU)) begin
            pic_err_rs_next = missing_valid_reg ? cv_rs : NO_CTU;
          end
          state_next = M_PIC_REC;
        end
      end

      M_PIC_REC: begin
        item_valid = 1'b1;
        item_data = {
          18'd0, missing_valid_reg ? cv_rs : NO_CTU, pic_err_reg, 12'd0, TYPE_PICTURE_END
        };
        if (item_ready) state_next = M_CLOSE;
      end

      M_CLOSE: begin
        item_valid = 1'b1;
        item_kind  = `NEL_RK_CLOSE;
        if (item_ready) begin
          switch_pic = 1'b1;
          state_next = M_IDLE;
        end
      end

      default: begin
        state_next = M_IDLE;
      end
    endcase

    // Keep the first error of the picture
    if ((state_reg == M_OPEN) && item_ready) begin
      pic_err_next = read_err ? `NEL_ERR_AXI_READ : `NEL_ERR_NONE;
      pic_err_rs_next = NO_CTU;
    end else if (note_valid && (pic_err_reg == `NEL_ERR_NONE)) begin
      pic_err_next = note_code;
      pic_err_rs_next = note_rs;
    end

    // Move to the pending picture. A picture given up ends with the skip of its segment still set,
    // which would drop the entry points of the next picture's first segment.
    if (switch_pic) begin
      head_skip_next = 1'b0;
      cur_valid_next = nxt_valid_reg;
      cur_slot_next = nxt_slot_reg;
      cur_base_next = nxt_base_reg;
      cur_size_next = nxt_size_reg;
      cur_hdr_next = nxt_hdr_reg;
      cur_segs_next = nxt_segs_reg;
      nxt_valid_next = 1'b0;
      cycles_next = 32'd0;
      bins_next = 32'd0;
    end
    if (disp_valid && !nxt_valid_reg) begin
      if (!cur_valid_next) begin
        cur_valid_next = 1'b1;
        cur_slot_next = disp_slot;
        cur_base_next = disp_rec_addr;
        cur_size_next = disp_rec_size;
        cur_hdr_next = disp_hdr_len;
        cur_segs_next = disp_seg_count;
        cycles_next = 32'd0;
        bins_next = 32'd0;
      end else begin
        nxt_valid_next = 1'b1;
        nxt_slot_next  = disp_slot;
        nxt_base_next  = disp_rec_addr;
        nxt_size_next  = disp_rec_size;
        nxt_hdr_next   = disp_hdr_len;
        nxt_segs_next  = disp_seg_count;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      cur_valid_reg <= 1'b0;
      nxt_valid_reg <= 1'b0;
      state_reg <= M_IDLE;
      seg_idx_reg <= 10'd0;
      failed_reg <= 1'b0;
      expect_reg <= 18'd0;
      ctu_count_reg <= 18'd0;
      decoding_reg <= 1'b0;
      head_skip_reg <= 1'b0;
      pic_err_reg <= 8'd0;
      missing_valid_reg <= 1'b0;
      bins_reg <= 32'd0;
      cycles_reg <= 32'd0;
      abort_reg <= 1'b0;
      stop_count_reg <= {STOP_COUNT_W{1'b0}};
      feed_drop_reg <= 1'b0;
      seg_start <= 1'b0;
    end else begin
      cur_valid_reg <= cur_valid_next;
      nxt_valid_reg <= nxt_valid_next;
      state_reg <= state_next;
      seg_idx_reg <= seg_idx_next;
      failed_reg <= failed_next;
      expect_reg <= expect_next;
      ctu_count_reg <= ctu_count_next;
      decoding_reg <= decoding_next;
      head_skip_reg <= head_skip_next;
      pic_err_reg <= pic_err_next;
      missing_valid_reg <= missing_valid_next;
      bins_reg <= bins_next;
      cycles_reg <= cycles_next;
      abort_reg <= abort_next;
      stop_count_reg <= stop_count_next;
      feed_drop_reg <= feed_drop_next;
      seg_start <= seg_start_next;
    end
  end

  always @(posedge clk) begin
    cur_slot_reg <= cur_slot_next;
    cur_base_reg <= cur_base_next;
    cur_size_reg <= cur_size_next;
    cur_hdr_reg <= cur_hdr_next;
    cur_segs_reg <= cur_segs_next;
    nxt_slot_reg <= nxt_slot_next;
    nxt_base_reg <= nxt_base_next;
    nxt_size_reg <= nxt_size_next;
    nxt_hdr_reg <= nxt_hdr_next;
    nxt_segs_reg <= nxt_segs_next;
    status_reg <= status_next;
    err_rs_reg <= err_rs_next;
    pic_err_rs_reg <= pic_err_rs_next;
    missing_ts_reg <= missing_ts_next;
    seg_word0 <= seg_word0_next;
    seg_word3 <= seg_word3_next;
    seg_index <= seg_index_next;
    seg_limit_ts <= seg_limit_next;
  end

  // Mark the cycles of a running segment, one cycle late to line up with the counter events
  reg seg_run_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      seg_run_reg <= 1'b0;
    end else begin
      seg_run_reg <= (state_reg == M_RUN);
    end
  end

  // Ports
  assign disp_ready = !nxt_valid_reg;
  assign eng_busy = cur_valid_reg;
  assign cur_valid = cur_valid_reg;
  assign cur_slot = cur_slot_reg;
  assign cur_base = cur_base_reg;
  assign cur_size = cur_size_reg;
  assign cur_hdr_len = cur_hdr_reg;
  assign cur_seg_count = cur_segs_reg;
  assign nxt_valid = nxt_valid_reg;
  assign nxt_base = nxt_base_reg;
  assign nxt_hdr_len = nxt_hdr_reg;
  assign nxt_seg_count = nxt_segs_reg;
  assign pic_switch = switch_pic;
  assign seg_pop = pop;
  assign seg_flush = flush_records;
  assign seg_idx = seg_idx_reg;
  assign range_phase = (state_reg == M_RANGE) && !pic_fail;
  assign run_phase = (state_reg == M_RUN);
  // Count the bins of the cycle in which a read error arrives, since no bin raised it, but
  // none of the read stop or of the abort cycle
  assign halt = bin_error || abort_reg || stop;
  assign stop = (state_reg == M_STOP);
  assign head_skip = head_skip_reg;
  assign seg_go = go;
  assign flush_now = flush_next;
  assign push_cancel = cancel_push;
  assign feed_drop = feed_drop_reg;
  assign abort = abort_reg;
  assign seg_running = seg_run_reg;
  assign seg_begin = begin_seg;
  assign pic_err = pic_err_reg;
  assign pic_err_ctu = (pic_err_rs_reg == NO_CTU) ? 32'hFFFFFFFF : {14'd0, pic_err_rs_reg};
  assign pic_bins = bins_reg;
  assign pic_cycles = cycles_reg;
  assign cv_start = convert;
  assign missing_ts = missing_ts_reg;

endmodule
