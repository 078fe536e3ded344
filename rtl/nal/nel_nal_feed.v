// Engine byte feed with emulation-prevention removal
module nel_nal_feed #(
    parameter AXI_ADDR_WIDTH = 40
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      flush,
    input  wire                      drop,
    input  wire                      rd_valid,
    output wire                      rd_ready,
    input  wire [             127:0] rd_data,
    input  wire [              15:0] rd_keep,
    input  wire                      rd_last,
    input  wire                      rd_err,
    input  wire                      sub_valid,
    output wire                      sub_ready,
    input  wire [AXI_ADDR_WIDTH-1:0] sub_start,
    input  wire [AXI_ADDR_WIDTH-1:0] sub_end,
    input  wire                      sub_final,
    output wire                      by_valid,
    input  wire                      by_ready,
    output wire [               7:0] by_data,
    output wire                      by_sub_last,
    output wire                      by_seg_last,
    output wire                      by_err
);

  localparam AW = AXI_ADDR_WIDTH;

  // Substream queue, entry 0 is current
  reg  [     1:0] sub_valid_reg;
  reg  [     1:0] sub_valid_next;
  reg  [2*AW-1:0] sub_start_reg;
  reg  [2*AW-1:0] sub_start_next;
  reg  [2*AW-1:0] sub_end_reg;
  reg  [2*AW-1:0] sub_end_next;
  reg  [     1:0] sub_final_reg;
  reg  [     1:0] sub_final_next;

  // Beat pair, beat 0 holds the byte at the raw position
  reg  [     1:0] beat_valid_reg;
  reg  [     1:0] beat_valid_next;
  reg  [   127:0] beat0_data_reg;
  reg  [   127:0] beat0_data_next;
  reg  [   127:0] beat1_data_reg;
  reg  [   127:0] beat1_data_next;
  reg  [     1:0] beat_last_reg;
  reg  [     1:0] beat_last_next;
  reg  [     1:0] beat_err_reg;
  reg  [     1:0] beat_err_next;

  // Raw position and detector history
  reg             seg_open_reg;
  reg             seg_open_next;
  reg             drain_reg;
  reg             drain_next;
  reg             discard_reg;
  reg             discard_next;
  reg             seen_last_reg;
  reg             seen_last_next;
  reg  [  AW-1:0] raw_reg;
  reg  [  AW-1:0] raw_next;
  reg  [     1:0] hist_reg;
  reg  [     1:0] hist_next;

  // Held byte and output register
  reg             hold_valid_reg;
  reg             hold_valid_next;
  reg  [     7:0] hold_data_reg;
  reg  [     7:0] hold_data_next;
  reg             out_valid_reg;
  reg             out_valid_next;
  reg  [     7:0] out_data_reg;
  reg  [     7:0] out_data_next;
  reg             out_sub_last_reg;
  reg             out_sub_last_next;
  reg             out_seg_last_reg;
  reg             out_seg_last_next;

  // Read error, raised once the consumer reaches the failed bytes
  reg             err_seen_reg;
  reg             err_seen_next;
  reg             err_reg;
  reg             err_next;
  reg             cross_wait_reg;
  reg             cross_wait_next;

  wire [  AW-1:0] cur_end = sub_end_reg[AW-1:0];
  wire            cur_final = sub_final_reg[0];
  wire [     3:0] index0 = raw_reg[3:0];
  wire [     3:0] index1 = raw_reg[3:0] + 1'b1;
  wire [     7:0] byte0 = beat0_data_reg[8*index0+:8];
  wire [     7:0] byte1 = (index0 == 4'd15) ? beat1_data_reg[7:0] : beat0_data_reg[8*index1+:8];
  wire            byte0_ok = beat_valid_reg[0] && !beat_err_reg[0];
  wire            byte1_ok = (index0 == 4'd15) ? (beat_valid_reg[1] && !beat_err_reg[1]) : byte0_ok;
  wire            byte0_ep = (byte0 == 8'h03) && hist_reg[0] && hist_reg[1];
  wire            at_end = (raw_reg == cur_end);
  wire            next_is_end = (raw_reg + 1'b1 == cur_end);
  wire            can_emit = !out_valid_reg || by_ready;
  wire            beat0_err = beat_valid_reg[0] && beat_err_reg[0];
  wire            beat1_err = beat_valid_reg[1] && beat_err_reg[1];
  wire            out_ahead = out_valid_reg && (out_sub_last_reg || out_seg_last_reg);
  wire            err_ahead = cross_wait_reg || out_ahead;
  wire            ep_split = (index0 == 4'd15) && byte0_ok && byte0_ep && !next_is_end;
  wire            err_raw = beat0_err || (!discard_reg && ep_split && beat1_err);
  wire            err_open = seg_open_reg && sub_valid_reg[0] && !drain_reg && !at_end;
  wire            err_block = err_open && err_raw;
  wire            err_now = (err_block || err_seen_reg) && !err_ahead;

  reg             beat_pop;
  reg             beat_load;
  reg             sub_pop;
  reg             produce;
  reg  [     7:0] produce_data;
  reg             step;
  reg  [     1:0] beat_valid_mid;

  always @* begin
    sub_valid_next = sub_valid_reg;
    sub_start_next = sub_start_reg;
    sub_end_next = sub_end_reg;
    sub_final_next = sub_final_reg;
    beat_valid_next = beat_valid_reg;
    beat0_data_next = beat0_data_reg;
    beat1_data_next = beat1_data_reg;
    beat_last_next = beat_last_reg;
    beat_err_next = beat_err_reg;
    seg_open_next = seg_open_reg;
    drain_next = drain_reg;
    seen_last_next = seen_last_reg;
    discard_next = discard_reg;
    raw_next = raw_reg;
    hist_next = hist_reg;
    hold_valid_next = hold_valid_reg;
    hold_data_next = hold_data_reg;
    out_valid_next = out_valid_reg;
    out_data_next = out_data_reg;
    out_sub_last_next = out_sub_last_reg;
    out_seg_last_next = out_seg_last_reg;
    err_seen_next = err_seen_reg;
    err_next = err_reg || err_now;
    cross_wait_next = cross_wait_reg;
    beat_pop = 1'b0;
    sub_pop = 1'b0;
    produce = 1'b0;
    produce_data = byte0;
    step = 1'b0;

    // Drain the output register
    if (out_valid_reg && by_ready) begin
      out_valid_next = 1'b0;
    end

    if (drain_reg) begin
      // Discard the rest of a range that outlasted its segment
      if (beat_valid_reg[0]) begin
        beat_pop = 1'b1;
        if (beat_err_reg[0]) begin
          err_seen_next = 1'b1;
        end
        if (beat_last_reg[0] || beat_err_reg[0]) begin
          drain_next = 1'b0;
        end
      end
    end else if (sub_valid_reg[0] && !seg_open_reg) begin
      // Open a segment at its first substream
      seg_open_next = 1'b1;
      seen_last_next = 1'b0;
      raw_next = sub_start_reg[AW-1:0];
      hist_next = 2'b00;
    end else if (sub_valid_reg[0] && at_end) begin
      // Close the substream on its last RBSP byte
      if (!hold_valid_reg || can_emit) begin
        sub_pop = 1'b1;
        if (hold_valid_reg) begin
          out_valid_next = 1'b1;
          out_data_next = hold_data_reg;
          out_sub_last_next = 1'b1;
          out_seg_last_next = cur_final;
          hold_valid_next = 1'b0;
        end
        if (cur_final) begin
          seg_open_next = 1'b0;
          discard_next  = 1'b0;
          if (!seen_last_reg) begin
            if (beat_valid_reg[0] && (beat_last_reg[0] || beat_err_reg[0])) begin
              beat_pop = 1'b1;
              err_seen_next = err_seen_reg || beat_err_reg[0];
            end else begin
              drain_next = 1'b1;
            end
          end
        end
      end
    end else if (sub_valid_reg[0] && discard_reg && byte0_ok) begin
      // Skip the rest of a finished segment up to its end or the beat end
      if (cur_end[AW-1:4] == raw_reg[AW-1:4]) begin
        raw_next = cur_end;
      end else begin
        raw_next = {raw_reg[AW-1:4] + 1'b1, 4'd0};
        beat_pop = 1'b1;
        if (beat_last_reg[0]) begin
          seen_last_next = 1'b1;
        end
      end
    end else if (sub_valid_reg[0] && byte0_ok) begin
      // Consume one raw byte, or an emulation-prevention byte and the byte after it
      if (!byte0_ep) begin
        produce = 1'b1;
        produce_data = byte0;
        if (!hold_valid_reg || can_emit) begin
          step = 1'b1;
          raw_next = raw_reg + 1'b1;
          hist_next = {hist_reg[0], byte0 == 8'h00};
        end
      end else if (!next_is_end && byte1_ok) begin
        produce = 1'b1;
        produce_data = byte1;
        if (!hold_valid_reg || can_emit) begin
          step = 1'b1;
          raw_next = raw_reg + {{(AW - 2) {1'b0}}, 2'd2};
          hist_next = {1'b0, byte1 == 8'h00};
        end
      end else if (next_is_end) begin
        step = 1'b1;
        raw_next = raw_reg + 1'b1;
        hist_next = {hist_reg[0], 1'b0};
      end
      if (step && produce) begin
        if (hold_valid_reg) begin
          out_valid_next = 1'b1;
          out_data_next = hold_data_reg;
          out_sub_last_next = 1'b0;
          out_seg_last_next = 1'b0;
        end
        hold_valid_next = 1'b1;
        hold_data_next  = produce_data;
      end
      if (step && (raw_next[AW-1:4] != raw_reg[AW-1:4])) begin
        beat_pop = 1'b1;
        if (beat_last_reg[0]) begin
          seen_last_next = 1'b1;
        end
      end
    end

    // Track the consumer across a substream end, since the feed reads ahead into the next one
    if (out_valid_reg && by_ready && (out_sub_last_reg || out_seg_last_reg)) begin
      cross_wait_next = 1'b1;
    end else if (by_ready) begin
      cross_wait_next = 1'b0;
    end

    // Advance the substream queue
    if (sub_pop) begin
      sub_valid_next = {1'b0, sub_valid_reg[1]};
      sub_start_next = {sub_start_reg[2*AW-1:AW], sub_start_reg[2*AW-1:AW]};
      sub_end_next   = {sub_end_reg[2*AW-1:AW], sub_end_reg[2*AW-1:AW]};
      sub_final_next = {sub_final_reg[1], sub_final_reg[1]};
    end
    if (sub_valid && !sub_valid_reg[1]) begin
      if (!sub_valid_next[0]) begin
        sub_valid_next[0] = 1'b1;
        sub_start_next[AW-1:0] = sub_start;
        sub_end_next[AW-1:0] = sub_end;
        sub_final_next[0] = sub_final;
      end else begin
        sub_valid_next[1] = 1'b1;
        sub_start_next[2*AW-1:AW] = sub_start;
        sub_end_next[2*AW-1:AW] = sub_end;
        sub_final_next[1] = sub_final;
      end
    end

    // Shift and refill the beat pair
    beat_valid_mid = beat_valid_reg;
    if (beat_pop) begin
      beat_valid_mid = {1'b0, beat_valid_reg[1]};
      beat0_data_next = beat1_data_reg;
      beat_last_next[0] = beat_last_reg[1];
      beat_err_next[0] = beat_err_reg[1];
    end
    beat_load = rd_valid && !beat_valid_reg[1] && !flush;
    beat_valid_next = beat_valid_mid;
    if (beat_load) begin
      if (!beat_valid_mid[0]) begin
        beat_valid_next[0] = 1'b1;
        beat0_data_next = rd_data;
        beat_last_next[0] = rd_last;
        beat_err_next[0] = rd_err;
      end else begin
        beat_valid_next[1] = 1'b1;
        beat1_data_next = rd_data;
        beat_last_next[1] = rd_last;
        beat_err_next[1] = rd_err;
      end
    end

    // Discard what is left of the segment that just ended
    if (drop) begin
      discard_next = sub_valid_reg[0];
      hold_valid_next = 1'b0;
      out_valid_next = 1'b0;
      cross_wait_next = 1'b0;
    end

    // Drop everything for an abort
    if (flush) begin
      sub_valid_next = 2'b00;
      beat_valid_next = 2'b00;
      seg_open_next = 1'b0;
      drain_next = 1'b0;
      discard_next = 1'b0;
      hold_valid_next = 1'b0;
      out_valid_next = 1'b0;
      err_seen_next = 1'b0;
      err_next = 1'b0;
      cross_wait_next = 1'b0;
    end
  end

  assign rd_ready  = !beat_valid_reg[1] && !flush;
  assign sub_ready = !sub_valid_reg[1] && !flush;

  always @(posedge clk) begin
    if (!rst_n) begin
      sub_valid_reg <= 2'b00;
      beat_valid_reg <= 2'b00;
      beat_last_reg <= 2'b00;
      beat_err_reg <= 2'b00;
      seg_open_reg <= 1'b0;
      drain_reg <= 1'b0;
      seen_last_reg <= 1'b0;
      discard_reg <= 1'b0;
      hist_reg <= 2'b00;
      hold_valid_reg <= 1'b0;
      out_valid_reg <= 1'b0;
      err_seen_reg <= 1'b0;
      err_reg <= 1'b0;
      cross_wait_reg <= 1'b0;
    end else begin
      sub_valid_reg <= sub_valid_next;
      beat_valid_reg <= beat_valid_next;
      beat_last_reg <= beat_last_next;
      beat_err_reg <= beat_err_next;
      seg_open_reg <= seg_open_next;
      drain_reg <= drain_next;
      seen_last_reg <= seen_last_next;
      discard_reg <= discard_next;
      hist_reg <= hist_next;
      hold_valid_reg <= hold_valid_next;
      out_valid_reg <= out_valid_next;
      err_seen_reg <= err_seen_next;
      err_reg <= err_next;
      cross_wait_reg <= cross_wait_next;
    end
  end

  always @(posedge clk) begin
    sub_start_reg <= sub_start_next;
    sub_end_reg <= sub_end_next;
    sub_final_reg <= sub_final_next;
    beat0_data_reg <= beat0_data_next;
    beat1_data_reg <= beat1_data_next;
    raw_reg <= raw_next;
    hold_data_reg <= hold_data_next;
    out_data_reg <= out_data_next;
    out_sub_last_reg <= out_sub_last_next;
    out_seg_last_reg <= out_seg_last_next;
  end

  assign by_valid = out_valid_reg;
  assign by_data = out_data_reg;
  assign by_sub_last = out_sub_last_reg;
  assign by_seg_last = out_seg_last_reg;
  assign by_err = err_reg || err_now;

endmodule
