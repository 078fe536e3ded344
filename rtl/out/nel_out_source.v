// Record source packer
module nel_out_source #(
    parameter AXI_ADDR_WIDTH = 40
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      rs_valid,
    output wire                      rs_ready,
    input  wire [               1:0] rs_kind,
    input  wire [              63:0] rs_data,
    input  wire                      rs_last,
    input  wire [AXI_ADDR_WIDTH-1:0] rs_base,
    input  wire [              31:0] rs_size,
    input  wire [              31:0] rs_offset,
    output wire                      rs_stall,
    output wire                      done_valid,
    output wire [              31:0] done_bytes,
    output wire [               7:0] done_error,
    output wire                      bq_valid,
    output wire [AXI_ADDR_WIDTH-1:0] bq_addr,
    output wire [               7:0] bq_len,
    output wire                      bq_lo_skip,
    output wire                      bq_hi_skip,
    output wire [               5:0] bq_words,
    input  wire                      bq_take,
    input  wire                      buf_rd_en,
    input  wire [               4:0] buf_rd_index,
    output wire [             127:0] buf_rd_data,
    input  wire                      buf_free,
    input  wire [               5:0] buf_free_words,
    input  wire                      b_valid,
    input  wire                      b_err
);

  `include "nel_defs.vh"

  // Item layout in the input FIFO
  localparam A = AXI_ADDR_WIDTH;
  localparam ITEM_WIDTH = 2 + 64 + 1 + A + 32 + 32;
  localparam BUF_WORDS = 64;
  localparam [6:0] BUF_FULL = BUF_WORDS;
  localparam [7:0] ERR_AXI_WRITE = `NEL_ERR_AXI_WRITE;
  localparam [7:0] ERR_REC_OVERFLOW = `NEL_ERR_REC_OVERFLOW;

  wire                  item_valid;
  reg                   item_take;
  wire [ITEM_WIDTH-1:0] item;
  wire [           1:0] item_kind = item[ITEM_WIDTH-1-:2];
  wire [          63:0] item_data = item[ITEM_WIDTH-3-:64];
  wire                  item_last = item[ITEM_WIDTH-67];
  wire [         A-1:0] item_base = item[64+:A];
  wire [          31:0] item_size = item[32+:32];
  wire [          31:0] item_offset = item[0+:32];
  wire                  fifo_ready;
  // One item is taken per cycle, so the level goes unused
  /* verilator lint_off UNUSEDSIGNAL */
  wire [           1:0] items_level;
  wire                  items_afull;
  /* verilator lint_on UNUSEDSIGNAL */

  nel_fifo #(
      .WIDTH     (ITEM_WIDTH),
      .DEPTH     (2),
      .AFULL_FREE(1)
  ) u_items (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(rs_valid),
      .s_ready(fifo_ready),
      .s_data ({rs_kind, rs_data, rs_last, rs_base, rs_size, rs_offset}),
      .m_valid(item_valid),
      .m_ready(item_take),
      .m_data (item),
      .level  (items_level),
      .afull  (items_afull)
  );

  // Job state
  reg          open_reg;
  reg          open_next;
  reg          closing_reg;
  reg          closing_next;
  reg          overflow_reg;
  reg          overflow_next;
  reg          in_record_reg;
  reg          in_record_next;
  reg  [A-1:0] cursor_reg;
  reg  [A-1:0] cursor_next;
  reg  [A-1:0] commit_reg;
  reg  [A-1:0] commit_next;
  reg  [A-1:0] drain_reg;
  reg  [A-1:0] drain_next;
  reg  [ 31:0] room_reg;
  reg  [ 31:0] room_next;
  reg  [ 31:0] room_commit_reg;
  reg  [ 31:0] room_commit_next;
  reg  [  6:0] pending_words_reg;
  reg  [  6:0] pending_words_next;
  reg  [  6:0] occ_reg;
  reg  [  6:0] occ_next;
  reg  [  6:0] inflight_reg;
  reg  [  6:0] inflight_next;
  reg  [ 31:0] job_bytes_reg;
  reg  [ 31:0] job_bytes_next;
  reg  [  7:0] job_error_reg;
  reg  [  7:0] job_error_next;

  // Write response tracking and closed jobs awaiting them
  reg  [  7:0] issued_reg;
  reg  [  7:0] issued_next;
  reg  [  7:0] received_reg;
  reg  [  7:0] received_next;
  reg  [  1:0] wait_valid_reg;
  reg  [  1:0] wait_valid_next;
  reg  [  7:0] wait_end_reg       [0:1];
  reg  [  7:0] wait_end_next      [0:1];
  reg  [ 31:0] wait_bytes_reg     [0:1];
  reg  [ 31:0] wait_bytes_next    [0:1];
  reg  [  7:0] wait_error_reg     [0:1];
  reg  [  7:0] wait_error_next    [0:1];
  reg          done_valid_reg;
  reg  [ 31:0] done_bytes_reg;
  reg  [  7:0] done_error_reg;

  // Packing buffer, even and odd words
  reg          word_write;
  wire [ 63:0] buf_lo_data;
  wire [ 63:0] buf_hi_data;

  nel_ram_dp #(
      .WIDTH(64),
      .DEPTH(32)
  ) u_buf_lo (
      .clk    (clk),
      .wr_en  (word_write && !cursor_reg[3]),
      .wr_addr(cursor_reg[8:4]),
      .wr_data(item_data),
      .rd_en  (buf_rd_en),
      .rd_addr(buf_rd_index),
      .rd_data(buf_lo_data)
  );

  nel_ram_dp #(
      .WIDTH(64),
      .DEPTH(32)
  ) u_buf_hi (
      .clk    (clk),
      .wr_en  (word_write && cursor_reg[3]),
      .wr_addr(cursor_reg[8:4]),
      .wr_data(item_data),
      .rd_en  (buf_rd_en),
      .rd_addr(buf_rd_index),
      .rd_data(buf_hi_data)
  );

  // Next burst from the committed words
  wire        full_block = (commit_reg[A-1:8] != drain_reg[A-1:8]);
  wire        tail_block = closing_reg && (commit_reg[7:0] != drain_reg[7:0]);
  wire [ 5:0] burst_end_word = full_block ? 6'd32 : {1'b0, commit_reg[7:3]};
  wire [ 5:0] burst_words = burst_end_word - {1'b0, drain_reg[7:3]};
  wire [ 3:0] burst_last_beat = full_block ? 4'hF : commit_reg[7:4] - {3'd0, !commit_reg[3]};
  wire [ 3:0] burst_beats_m1 = burst_last_beat - drain_reg[7:4];
  wire        burst_ready = open_reg && (full_block || tail_block);

  // Write responses belong to the oldest job still owed one
  wire        b_to_wait0 = wait_valid_reg[0] && (received_reg != wait_end_reg[0]);
  wire        b_to_wait1 = !b_to_wait0 && wait_valid_reg[1] && (received_reg != wait_end_reg[1]);
  wire        wait0_done = wait_valid_reg[0] && (received_reg == wait_end_reg[0]);

  // Bytes of the record that starts with the head word
  wire [11:0] item_length = item_data[`NEL_REC_LEN_LSB+:12];
  wire [12:0] record_words = {1'b0, item_length} + 13'd1;
  wire [31:0] record_bytes = {16'd0, record_words, 3'd0};
  wire        record_fits = (record_bytes <= room_reg);

  // A buffer full of one unfinished record, with nothing to drain
  wire        spill = (occ_reg == BUF_FULL) && (inflight_reg == 7'd0) && !burst_ready;

  always @* begin
    open_next = open_reg;
    closing_next = closing_reg;
    overflow_next = overflow_reg;
    in_record_next = in_record_reg;
    cursor_next = cursor_reg;
    commit_next = commit_reg;
    drain_next = drain_reg;
    room_next = room_reg;
    room_commit_next = room_commit_reg;
    pending_words_next = pending_words_reg;
    occ_next = occ_reg;
    inflight_next = inflight_reg;
    job_bytes_next = job_bytes_reg;
    job_error_next = job_error_reg;
    issued_next = issued_reg;
    received_next = received_reg;
    wait_valid_next = wait_valid_reg;
    wait_end_next[0] = wait_end_reg[0];
    wait_end_next[1] = wait_end_reg[1];
    wait_bytes_next[0] = wait_bytes_reg[0];
    wait_bytes_next[1] = wait_bytes_reg[1];
    wait_error_next[0] = wait_error_reg[0];
    wait_error_next[1] = wait_error_reg[1];
    item_take = 1'b0;
    word_write = 1'b0;

    // Release words to memory
    if (bq_take) begin
      drain_next = full_block ? {drain_reg[A-1:8] + 1'b1, 8'd0} : commit_reg;
      inflight_next = inflight_next + {1'b0, burst_words};
      issued_next = issued_reg + 1'b1;
    end
    if (buf_free) begin
      occ_next = occ_next - {1'b0, buf_free_words};
      inflight_next = inflight_next - {1'b0, buf_free_words};
    end

    // Take the head item
    if (item_valid) begin
      case (item_kind)
        `NEL_RK_OPEN: begin
          if (!open_reg && (occ_reg == 7'd0)) begin
            item_take = 1'b1;
            open_next = 1'b1;
            overflow_next = 1'b0;
            in_record_next = 1'b0;
            cursor_next = item_base + {{(A - 32) {1'b0}}, item_offset};
            commit_next = cursor_next;
            drain_next = cursor_next;
            room_next = (item_size > item_offset) ? item_size - item_offset : 32'd0;
            room_commit_next = room_next;
            pending_words_next = 7'd0;
            job_bytes_next = 32'd0;
            job_error_next = 8'd0;
          end
        end
        `NEL_RK_WORD: begin
          if (!open_reg || overflow_reg) begin
            item_take = 1'b1;
          end else if (!in_record_reg && !record_fits) begin
            // Discard the record that does not fit and all that follows
            item_take = 1'b1;
            overflow_next = 1'b1;
            if (job_error_reg == 8'd0) begin
              job_error_next = ERR_REC_OVERFLOW;
            end
          end else if (occ_reg != BUF_FULL) begin
            item_take = 1'b1;
            word_write = 1'b1;
            in_record_next = !item_last;
            cursor_next = cursor_reg + {{(A - 4) {1'b0}}, 4'd8};
            room_next = room_reg - 32'd8;
            occ_next = occ_next + 7'd1;
            if (item_last) begin
              commit_next = cursor_next;
              room_commit_next = room_next;
              job_bytes_next = job_bytes_reg + {22'd0, pending_words_reg + 7'd1, 3'd0};
              pending_words_next = 7'd0;
            end else begin
              pending_words_next = pending_words_reg + 7'd1;
            end
          end else if (spill) begin
            commit_next = cursor_reg;
            room_commit_next = room_reg;
            job_bytes_next = job_bytes_reg + {22'd0, pending_words_reg, 3'd0};
            pending_words_next = 7'd0;
          end
        end
        `NEL_RK_DROP: begin
          item_take = 1'b1;
          in_record_next = 1'b0;
          if (open_reg && !overflow_reg) begin
            cursor_next = commit_reg;
            room_next = room_commit_reg;
            occ_next = occ_next - pending_words_reg;
            pending_words_next = 7'd0;
          end
        end
        default: begin
          // Close once every committed word has gone to a burst
          if (!open_reg) begin
            item_take = 1'b1;
          end else if (!closing_reg) begin
            closing_next = 1'b1;
            in_record_next = 1'b0;
            cursor_next = commit_reg;
            room_next = room_commit_reg;
            occ_next = occ_next - pending_words_reg;
            pending_words_next = 7'd0;
          end else if ((drain_reg == commit_reg) && !wait_valid_reg[1]) begin
            item_take = 1'b1;
            open_next = 1'b0;
            closing_next = 1'b0;
          end
        end
      endcase
    end

    // Count write responses and keep the first error
    if (b_valid) begin
      received_next = received_reg + 1'b1;
      if (b_err) begin
        if (b_to_wait0) begin
          if (wait_error_reg[0] == 8'd0) wait_error_next[0] = ERR_AXI_WRITE;
        end else if (b_to_wait1) begin
          if (wait_error_reg[1] == 8'd0) wait_error_next[1] = ERR_AXI_WRITE;
        end else if (job_error_next == 8'd0) begin
          job_error_next = ERR_AXI_WRITE;
        end
      end
    end

    // Report the oldest closed job once its responses are in
    if (wait0_done) begin
      wait_valid_next = {1'b0, wait_valid_reg[1]};
      wait_end_next[0] = wait_end_reg[1];
      wait_bytes_next[0] = wait_bytes_reg[1];
      wait_error_next[0] = wait_error_next[1];
    end

    // Queue a job whose close was taken
    if (item_take && (item_kind == `NEL_RK_CLOSE) && open_reg) begin
      if (!wait_valid_next[0]) begin
        wait_valid_next[0] = 1'b1;
        wait_end_next[0]   = issued_reg;
        wait_bytes_next[0] = job_bytes_reg;
        wait_error_next[0] = job_error_next;
      end else begin
        wait_valid_next[1] = 1'b1;
        wait_end_next[1]   = issued_reg;
        wait_bytes_next[1] = job_bytes_reg;
        wait_error_next[1] = job_error_next;
      end
    end
  end

  // Control state
  always @(posedge clk) begin
    if (!rst_n) begin
      open_reg <= 1'b0;
      closing_reg <= 1'b0;
      overflow_reg <= 1'b0;
      in_record_reg <= 1'b0;
      pending_words_reg <= 7'd0;
      occ_reg <= 7'd0;
      inflight_reg <= 7'd0;
      issued_reg <= 8'd0;
      received_reg <= 8'd0;
      wait_valid_reg <= 2'b00;
      done_valid_reg <= 1'b0;
      job_error_reg <= 8'd0;
    end else begin
      open_reg <= open_next;
      closing_reg <= closing_next;
      overflow_reg <= overflow_next;
      in_record_reg <= in_record_next;
      pending_words_reg <= pending_words_next;
      occ_reg <= occ_next;
      inflight_reg <= inflight_next;
      issued_reg <= issued_next;
      received_reg <= received_next;
      wait_valid_reg <= wait_valid_next;
      done_valid_reg <= wait0_done;
      job_error_reg <= job_error_next;
    end
  end

  // Addresses and report payload
  always @(posedge clk) begin
    cursor_reg <= cursor_next;
    commit_reg <= commit_next;
    drain_reg <= drain_next;
    room_reg <= room_next;
    room_commit_reg <= room_commit_next;
    job_bytes_reg <= job_bytes_next;
    wait_end_reg[0] <= wait_end_next[0];
    wait_end_reg[1] <= wait_end_next[1];
    wait_bytes_reg[0] <= wait_bytes_next[0];
    wait_bytes_reg[1] <= wait_bytes_next[1];
    wait_error_reg[0] <= wait_error_next[0];
    wait_error_reg[1] <= wait_error_next[1];
    if (wait0_done) begin
      done_bytes_reg <= wait_bytes_reg[0];
      done_error_reg <= wait_error_reg[0];
    end
  end

  assign rs_ready = fifo_ready;
  assign rs_stall = rs_valid && !fifo_ready;
  assign done_valid = done_valid_reg;
  assign done_bytes = done_bytes_reg;
  assign done_error = done_error_reg;
  assign bq_valid = burst_ready;
  assign bq_addr = {drain_reg[A-1:4], 4'd0};
  assign bq_len = {4'd0, burst_beats_m1};
  assign bq_lo_skip = drain_reg[3];
  assign bq_hi_skip = !full_block && commit_reg[3];
  assign bq_words = burst_words;
  assign buf_rd_data = {buf_hi_data, buf_lo_data};

endmodule
