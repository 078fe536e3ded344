// Record writer proof harness
`include "nel_defs.vh"

module nel_out_formal (
    input logic         clk,
    input logic         rst_n,
    input logic [  1:0] rs_valid,
    input logic [  3:0] rs_kind,
    input logic [127:0] rs_data,
    input logic [  1:0] rs_last,
    input logic [ 65:0] rs_base,
    input logic [ 63:0] rs_size,
    input logic [ 63:0] rs_offset,
    input logic         m_axi_awready,
    input logic         m_axi_wready,
    input logic         b_try,
    input logic         b_pick,
    input logic         b_fail,
    input logic         track_now
);

  localparam NUM_SOURCES = 2;
  localparam A = 33;
  localparam ID_WIDTH = 4;
  localparam AWQ_DEPTH = 8;
  localparam MAX_RECORD = 8;

  logic [NUM_SOURCES-1:0] rs_ready;
  logic [NUM_SOURCES-1:0] rs_stall;
  logic [NUM_SOURCES-1:0] done_valid;
  logic [NUM_SOURCES*32-1:0] done_bytes;
  logic [NUM_SOURCES*8-1:0] done_error;
  logic m_axi_awvalid;
  logic [ID_WIDTH-1:0] m_axi_awid;
  logic [A-1:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic m_axi_wvalid;
  logic [127:0] m_axi_wdata;
  logic [15:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_bvalid;
  logic m_axi_bready;
  logic [ID_WIDTH-1:0] m_axi_bid;
  logic [1:0] m_axi_bresp;

  nel_out #(
      .NUM_ENGINES   (1),
      .AXI_ADDR_WIDTH(A),
      .AXI_ID_WIDTH  (ID_WIDTH)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .rs_valid     (rs_valid),
      .rs_ready     (rs_ready),
      .rs_kind      (rs_kind),
      .rs_data      (rs_data),
      .rs_last      (rs_last),
      .rs_base      (rs_base),
      .rs_size      (rs_size),
      .rs_offset    (rs_offset),
      .rs_stall     (rs_stall),
      .done_valid   (done_valid),
      .done_bytes   (done_bytes),
      .done_error   (done_error),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp)
  );

  // Tracked word value, chosen once and carried by no other word
  logic [63:0] magic_word;
  logic tracked;

  always_ff @(posedge clk) magic_word <= magic_word;

  // Start in reset
  logic init = 1'b1;

  always_ff @(posedge clk) init <= 1'b0;

  always_comb begin
    if (init) assume (!rst_n);
`ifdef QUIET_HEADER
    assume (!rs_valid[0]);
`endif
  end

  // Sources send one job at a time, records of at most eight words with their length in the
  // first word, and aligned buffers
  localparam JOB_IDLE = 2'd0;
  localparam JOB_OPEN = 2'd1;
  localparam JOB_CLOSED = 2'd2;

  logic [NUM_SOURCES-1:0][1:0] job_state;
  logic [NUM_SOURCES-1:0][3:0] rec_words;
  logic [NUM_SOURCES-1:0][3:0] rec_length;
  logic [NUM_SOURCES-1:0][A-1:0] job_base;
  logic [NUM_SOURCES-1:0][A:0] job_end;
  logic [NUM_SOURCES-1:0] rs_wait;
  logic [NUM_SOURCES*(2+64+1+A+64)-1:0] rs_wait_item;

  wire [NUM_SOURCES-1:0] rs_fire = rs_valid & rs_ready;

  always_ff @(posedge clk) begin
    rs_wait <= {NUM_SOURCES{rst_n}} & rs_valid & ~rs_ready;
    for (int s = 0; s < NUM_SOURCES; s++) begin
      rs_wait_item[s*(131+A)+:(131+A)] <= {
        rs_kind[2*s+:2],
        rs_data[64*s+:64],
        rs_last[s],
        rs_base[A*s+:A],
        rs_size[32*s+:32],
        rs_offset[32*s+:32]
      };
    end
  end

  genvar g;
  generate
    for (g = 0; g < NUM_SOURCES; g++) begin : g_src
      wire [  1:0] kind = rs_kind[2*g+:2];
      wire [A-1:0] base = rs_base[A*g+:A];
      wire [ 31:0] size = rs_size[32*g+:32];
      wire [ 31:0] offset = rs_offset[32*g+:32];

      always_comb begin
        if (rst_n && rs_wait[g]) begin
          assume (rs_valid[g] && rs_wait_item[g*(131+A)+:(131+A)] == {
            rs_kind[2*g+:2], rs_data[64*g+:64], rs_last[g], rs_base[A*g+:A], rs_size[32*g+:32],
            rs_offset[32*g+:32]});
        end
        if (rs_valid[g] && kind == `NEL_RK_OPEN) begin
          assume (job_state[g] == JOB_IDLE);
          assume (base[5:0] == 6'd0 && size[2:0] == 3'd0 && offset[2:0] == 3'd0);
          assume (size[31:10] == 22'd0 && offset <= size && base[A-1:12] == '0);
        end
        if (rs_valid[g] && kind == `NEL_RK_CLOSE) assume (job_state[g] == JOB_OPEN);
        if (rs_valid[g] && kind == `NEL_RK_WORD) begin
          assume (job_state[g] == JOB_OPEN);
          // The first word gives the words that follow, and the record ends there
          if (rec_words[g] == 4'd0) begin
            assume (rs_data[64*g+8+:12] < MAX_RECORD);
            assume (rs_last[g] == (rs_data[64*g+8+:12] == 12'd0));
          end else begin
            assume (rs_last[g] == (rec_words[g] == rec_length[g]));
          end
          assume (rs_data[64*g+:64] != magic_word || (track_now && !tracked && g == 1));
        end
        if (rs_valid[g] && kind == `NEL_RK_DROP) assume (job_state[g] == JOB_OPEN);
      end

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          job_state[g] <= JOB_IDLE;
          rec_words[g] <= 4'd0;
        end else begin
          if (rs_fire[g]) begin
            case (kind)
              `NEL_RK_OPEN: begin
                job_state[g] <= JOB_OPEN;
                job_base[g]  <= base;
                job_end[g]   <= {1'b0, base} + {2'd0, size};
                rec_words[g] <= 4'd0;
              end
              `NEL_RK_WORD: begin
                rec_words[g] <= rs_last[g] ? 4'd0 : rec_words[g] + 1'b1;
                if (rec_words[g] == 4'd0) rec_length[g] <= rs_data[64*g+8+:4];
              end
              `NEL_RK_DROP: rec_words[g] <= 4'd0;
              default: job_state[g] <= JOB_CLOSED;
            endcase
          end
          if (done_valid[g]) job_state[g] <= JOB_IDLE;
        end
      end
    end
  endgenerate

  // Writer model of source 1, for the tracked word
  logic [A:0] cursor;
  logic [A:0] commit;
  logic overflow;
  logic trk_pending;
  logic trk_committed;
  logic trk_dropped;
  logic [A-1:0] trk_addr;
  logic [1:0] trk_writes;

  // A record is checked against the buffer end at its first word
  wire src_word = rs_fire[1] && rs_kind[3:2] == `NEL_RK_WORD;
  wire src_first = rec_words[1] == 4'd0;
  wire [A:0] record_end = cursor + {(A - 15)'(0), rs_data[64+8+:12], 3'd0} + (A + 1)'(8);
  wire word_fits = !src_first || record_end <= job_end[1];
  wire word_kept = src_word && !overflow && word_fits;
  wire trk_start = word_kept && track_now && !tracked && rs_data[127:64] == magic_word;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      overflow <= 1'b0;
      tracked <= 1'b0;
      trk_pending <= 1'b0;
      trk_committed <= 1'b0;
      trk_dropped <= 1'b0;
    end else if (rs_fire[1]) begin
      case (rs_kind[3:2])
        `NEL_RK_OPEN: begin
          cursor   <= {1'b0, rs_base[2*A-1:A]} + {2'd0, rs_offset[32+:32]};
          commit   <= {1'b0, rs_base[2*A-1:A]} + {2'd0, rs_offset[32+:32]};
          overflow <= 1'b0;
          if (trk_pending) trk_dropped <= 1'b1;
          trk_pending <= 1'b0;
        end
        `NEL_RK_WORD: begin
          if (!overflow && !word_fits) begin
            overflow <= 1'b1;
            cursor   <= commit;
            if (trk_pending) trk_dropped <= 1'b1;
            trk_pending <= 1'b0;
          end else if (word_kept) begin
            cursor <= cursor + (A + 1)'(8);
            if (rs_last[1]) begin
              commit <= cursor + (A + 1)'(8);
              if (trk_pending || trk_start) trk_committed <= 1'b1;
              trk_pending <= 1'b0;
            end else if (trk_start) begin
              trk_pending <= 1'b1;
            end
            if (trk_start) begin
              tracked  <= 1'b1;
              trk_addr <= cursor[A-1:0];
            end
          end
        end
        default: begin
          cursor <= commit;
          if (trk_pending) trk_dropped <= 1'b1;
          trk_pending <= 1'b0;
        end
      endcase
    end
  end

  // Memory slave: addresses in order, write data in the same order, responses per ID
  logic [A-1:0] awq_addr[AWQ_DEPTH];
  logic [7:0] awq_len[AWQ_DEPTH];
  logic [ID_WIDTH-1:0] awq_id[AWQ_DEPTH];
  logic [2:0] awq_wr;
  logic [2:0] awq_rd;
  logic [3:0] awq_count;
  logic [7:0] w_beat;
  logic [NUM_SOURCES-1:0][4:0] b_owed;

  wire aw_fire = m_axi_awvalid && m_axi_awready;
  wire w_fire = m_axi_wvalid && m_axi_wready;
  wire [A-1:0] w_addr = awq_addr[awq_rd] + {(A - 12)'(0), w_beat, 4'd0};
  wire [7:0] w_len = awq_len[awq_rd];
  wire [ID_WIDTH-1:0] w_id = awq_id[awq_rd];
  wire w_end = w_fire && awq_count != 0 && w_beat == w_len;
  wire b_ok = rst_n && b_try && b_owed[b_pick] != 0;

  assign m_axi_bvalid = b_ok;
  assign m_axi_bid = {3'd0, b_pick};
  assign m_axi_bresp = b_fail ? 2'b10 : 2'b00;

  wire b_fire = m_axi_bvalid && m_axi_bready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      awq_wr <= 3'd0;
      awq_rd <= 3'd0;
      awq_count <= 4'd0;
      w_beat <= 8'd0;
      b_owed <= '0;
    end else begin
      if (aw_fire) begin
        awq_addr[awq_wr] <= m_axi_awaddr;
        awq_len[awq_wr] <= m_axi_awlen;
        awq_id[awq_wr] <= m_axi_awid;
        awq_wr <= awq_wr + 1'b1;
      end
      if (w_fire) w_beat <= w_end ? 8'd0 : w_beat + 1'b1;
      if (w_end) awq_rd <= awq_rd + 1'b1;
      awq_count <= awq_count + 4'(aw_fire) - 4'(w_end);
      for (int s = 0; s < NUM_SOURCES; s++) begin
        b_owed[s] <= b_owed[s] + 5'(w_end && w_id == s) - 5'(b_fire && b_pick == s);
      end
    end
  end

  // Bytes written by this beat, checked against the owner's buffer
  logic in_bounds;
  logic [1:0] magic_hits;
  logic magic_at_addr;

  always_comb begin
    in_bounds = 1'b1;
    for (int i = 0; i < 16; i++) begin
      if (m_axi_wstrb[i] && ({1'b0, w_addr[A-1:4], 4'(i)} < {1'b0, job_base[w_id[0]]}
          || {1'b0, w_addr[A-1:4], 4'(i)} >= job_end[w_id[0]]))
        in_bounds = 1'b0;
    end
    magic_hits = 2'd0;
    magic_at_addr = 1'b1;
    for (int h = 0; h < 2; h++) begin
      if (m_axi_wstrb[8*h+:8] == 8'hFF && m_axi_wdata[64*h+:64] == magic_word) begin
        magic_hits = magic_hits + 1'b1;
        if ({w_addr[A-1:4], 1'(h), 3'd0} != trk_addr) magic_at_addr = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) trk_writes <= 2'd0;
    else if (w_fire && tracked && trk_writes != 2'd3) trk_writes <= trk_writes + magic_hits;
  end

  // Write data never leads its address, and WLAST marks the burst's last beat
  ap_w_after_aw :
  assert property (@(posedge clk) !rst_n || !m_axi_wvalid || awq_count != 0);
  ap_wlast :
  assert property (@(posedge clk) !rst_n || !m_axi_wvalid || m_axi_wlast == (w_beat == w_len));
  ap_awq_room :
  assert property (@(posedge clk) !rst_n || awq_count < AWQ_DEPTH);

  // Every written byte lies in the buffer of the job that owns the burst
  ap_in_bounds :
  assert property (@(posedge clk)
      !rst_n || !m_axi_wvalid || (job_state[w_id[0]] != JOB_IDLE && in_bounds));

  // Strobes are whole words
  ap_word_strobes :
  assert property (@(posedge clk)
      !rst_n || !m_axi_wvalid || ((m_axi_wstrb[7:0] == 8'h00 || m_axi_wstrb[7:0] == 8'hFF)
      && (m_axi_wstrb[15:8] == 8'h00 || m_axi_wstrb[15:8] == 8'hFF)));

  // The tracked word is written once at its own address if committed, never if dropped
  ap_magic_place :
  assert property (@(posedge clk)
      !rst_n || !w_fire || magic_hits == 0 || (tracked && magic_at_addr));
  ap_magic_once :
  assert property (@(posedge clk) !rst_n || !trk_committed || trk_writes <= 2'd1);
  ap_magic_dropped :
  assert property (@(posedge clk) !rst_n || !trk_dropped || trk_writes == 2'd0);
  ap_magic_done :
  assert property (@(posedge clk) !rst_n || !done_valid[1] || !trk_committed || trk_writes == 2'd1);

  // Reachable events, for the cover run
  cp_write :
  cover property (@(posedge clk) rst_n && w_fire && w_id == 1);
  cp_magic_written :
  cover property (@(posedge clk) rst_n && trk_committed && trk_writes == 2'd1);
  cp_magic_done :
  cover property (@(posedge clk) rst_n && done_valid[1] && trk_committed);
  cp_dropped :
  cover property (@(posedge clk) rst_n && trk_dropped && done_valid[1]);

  // Burst shape
  ap_aw_shape :
  assert property (@(posedge clk)
      !rst_n || !m_axi_awvalid || (m_axi_awsize == 3'd4 && m_axi_awburst == 2'b01
      && m_axi_awaddr[3:0] == 4'd0 && {1'b0, m_axi_awaddr[7:4]} + {1'b0, m_axi_awlen[3:0]} <= 5'd15
      && m_axi_awlen[7:4] == 4'd0 && m_axi_awid < NUM_SOURCES));

endmodule
