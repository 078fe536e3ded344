// Read master proof harness
module nel_fetch_formal (
    input logic        clk,
    input logic        rst_n,
    input logic [ 2:0] rq_valid,
    input logic [47:0] rq_addr,
    input logic [95:0] rq_len,
    input logic [ 2:0] rd_ready,
    input logic [ 2:0] fl_req,
    input logic        m_axi_arready,
    input logic        r_try,
    input logic [ 1:0] r_pick,
    input logic        r_fail
);

  localparam NUM_STREAMS = 3;
  localparam A = 16;
  localparam ID_WIDTH = 4;
  localparam SLAVE_DEPTH = 4;

  logic [NUM_STREAMS-1:0] rq_ready;
  logic [NUM_STREAMS-1:0] rd_valid;
  logic [NUM_STREAMS*128-1:0] rd_data;
  logic [NUM_STREAMS*16-1:0] rd_keep;
  logic [NUM_STREAMS-1:0] rd_last;
  logic [NUM_STREAMS-1:0] rd_err;
  logic [NUM_STREAMS-1:0] fl_busy;
  logic m_axi_arvalid;
  logic [ID_WIDTH-1:0] m_axi_arid;
  logic [A-1:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic m_axi_rvalid;
  logic m_axi_rready;
  logic [ID_WIDTH-1:0] m_axi_rid;
  logic [127:0] m_axi_rdata;
  logic [1:0] m_axi_rresp;
  logic m_axi_rlast;

  nel_fetch #(
      .NUM_ENGINES   (1),
      .AXI_ADDR_WIDTH(A),
      .AXI_ID_WIDTH  (ID_WIDTH)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .rq_valid     (rq_valid),
      .rq_ready     (rq_ready),
      .rq_addr      (rq_addr),
      .rq_len       (rq_len),
      .rd_valid     (rd_valid),
      .rd_ready     (rd_ready),
      .rd_data      (rd_data),
      .rd_keep      (rd_keep),
      .rd_last      (rd_last),
      .rd_err       (rd_err),
      .fl_req       (fl_req),
      .fl_busy      (fl_busy),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast)
  );

  // Tracked stream, and memory known at one tracked byte. Registers without reset hold the
  // solver's initial choice
  logic [  1:0] trk;
  logic [A-1:0] magic_addr;
  logic [  7:0] magic_byte;

  always_ff @(posedge clk) begin
    trk <= trk;
    magic_addr <= magic_addr;
    magic_byte <= magic_byte;
  end

  // Start in reset
  logic init = 1'b1;
  logic reset_seen;

  always_ff @(posedge clk) begin
    init <= 1'b0;
    reset_seen <= !rst_n;
  end

  always_comb begin
    if (init) assume (!rst_n);
    assume (trk < NUM_STREAMS);
`ifdef QUIET_OTHERS
    for (int q = 0; q < NUM_STREAMS; q++) begin
      if (q != trk) assume (!rq_valid[q] && !fl_req[q]);
    end
`endif
`ifdef TRK
    assume (trk == `TRK);
`endif
`ifdef SHORT_RANGES
    assume (rq_len[trk*32+:32] <= 32'd32 && rq_addr[trk*A+8+:A-8] == '0);
    assume (m_axi_arready && r_try && rd_ready[trk]);
`endif
  end

  // Requesters keep a range within memory and hold it until accepted
  logic [NUM_STREAMS-1:0] rq_wait;
  logic [NUM_STREAMS*A-1:0] rq_wait_addr;
  logic [NUM_STREAMS*32-1:0] rq_wait_len;

  always_ff @(posedge clk) begin
    rq_wait <= {NUM_STREAMS{rst_n}} & rq_valid & ~rq_ready;
    rq_wait_addr <= rq_addr;
    rq_wait_len <= rq_len;
  end

  genvar s;
  generate
    for (s = 0; s < NUM_STREAMS; s++) begin : g_rq
      always_comb begin
        assume (rq_len[s*32+12+:20] == 20'd0);
        assume ({1'b0, rq_addr[s*A+:A]} + rq_len[s*32+:17] <= 17'h10000);
        if (rst_n && rq_wait[s]) begin
          assume (rq_valid[s] && rq_addr[s*A+:A] == rq_wait_addr[s*A+:A]
                  && rq_len[s*32+:32] == rq_wait_len[s*32+:32]);
        end
      end
    end
  endgenerate

  // Memory slave: bursts of one ID return in order, IDs interleave freely. Memory is a fixed
  // function of the address, except at the tracked byte.
  function automatic logic [7:0] memory_byte(logic [A-1:0] addr);
    return addr[7:0] ^ {addr[11:8], addr[15:12]};
  endfunction

  logic [A-1:0] sl_addr[NUM_STREAMS][SLAVE_DEPTH];
  logic [7:0] sl_len[NUM_STREAMS][SLAVE_DEPTH];
  logic [NUM_STREAMS-1:0][1:0] sl_wr;
  logic [NUM_STREAMS-1:0][1:0] sl_rd;
  logic [NUM_STREAMS-1:0][2:0] sl_count;
  logic [NUM_STREAMS-1:0][7:0] sl_beat;

  wire ar_fire = m_axi_arvalid && m_axi_arready;
  wire [1:0] ar_stream = m_axi_arid[1:0];
  wire r_ok = rst_n && r_try && (r_pick < NUM_STREAMS) && (sl_count[r_pick] != 0);
  wire [A-1:0] r_beat_addr = sl_addr[r_pick][sl_rd[r_pick]] + {4'd0, sl_beat[r_pick], 4'd0};

  always_comb begin
    m_axi_rvalid = r_ok;
    m_axi_rid = {2'b00, r_pick};
    m_axi_rlast = sl_beat[r_pick] == sl_len[r_pick][sl_rd[r_pick]];
    m_axi_rresp = r_fail ? 2'b10 : 2'b00;
    for (int i = 0; i < 16; i++) begin
      m_axi_rdata[8*i+:8] = ({r_beat_addr[A-1:4], 4'(i)} == magic_addr) ? magic_byte :
          memory_byte({r_beat_addr[A-1:4], 4'(i)});
    end
  end

  wire r_fire = m_axi_rvalid && m_axi_rready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < NUM_STREAMS; t++) begin
        sl_wr[t] <= 2'd0;
        sl_rd[t] <= 2'd0;
        sl_count[t] <= 3'd0;
        sl_beat[t] <= 8'd0;
      end
    end else begin
      for (int t = 0; t < NUM_STREAMS; t++) begin
        if (ar_fire && ar_stream == t && sl_count[t] != SLAVE_DEPTH) begin
          sl_addr[t][sl_wr[t]] <= m_axi_araddr;
          sl_len[t][sl_wr[t]] <= m_axi_arlen;
          sl_wr[t] <= sl_wr[t] + 1'b1;
        end
        if (r_fire && r_pick == t) begin
          if (m_axi_rlast) begin
            sl_beat[t] <= 8'd0;
            sl_rd[t]   <= sl_rd[t] + 1'b1;
          end else begin
            sl_beat[t] <= sl_beat[t] + 1'b1;
          end
        end
        sl_count[t] <= sl_count[t] + 3'(ar_fire && ar_stream == t && sl_count[t] != SLAVE_DEPTH)
            - 3'(r_fire && r_pick == t && m_axi_rlast);
      end
    end
  end

  // Requester model of the tracked stream: ranges in order, then the position in the first
  logic [1:0] m_count;
  logic [A-1:0] m_addr[2];
  logic [12:0] m_len[2];
  logic [A-1:0] m_pos;
  logic [12:0] m_rem;
  logic m_started;

  wire t_rq_fire = rq_valid[trk] && rq_ready[trk];
  wire [A-1:0] t_rq_addr = rq_addr[trk*A+:A];
  wire [31:0] t_rq_len = rq_len[trk*32+:32];
  wire t_rd_fire = rd_valid[trk] && rd_ready[trk];
  wire [127:0] t_rd_data = rd_data[trk*128+:128];
  wire [15:0] t_rd_keep = rd_keep[trk*16+:16];
  wire t_rd_last = rd_last[trk];
  wire t_rd_err = rd_err[trk];

  // Expected beat from the model
  wire [A-1:0] cur_pos = m_started ? m_pos : m_addr[0];
  wire [12:0] cur_rem = m_started ? m_rem : m_len[0];
  wire [4:0] lane_start = {1'b0, cur_pos[3:0]};
  wire [12:0] lane_room = 13'd16 - {9'd0, cur_pos[3:0]};
  wire exp_last = cur_rem <= lane_room;
  wire [4:0] lane_end = exp_last ? lane_start + cur_rem[4:0] : 5'd16;
  logic [15:0] exp_keep;
  logic magic_ok;

  always_comb begin
    magic_ok = 1'b1;
    for (int i = 0; i < 16; i++) begin
      exp_keep[i] = (5'(i) >= lane_start) && (5'(i) < lane_end);
      if (exp_keep[i] && {cur_pos[A-1:4], 4'(i)} == magic_addr && t_rd_data[8*i+:8] != magic_byte)
        magic_ok = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m_count   <= 2'd0;
      m_started <= 1'b0;
    end else begin
      logic [1:0] count_next;
      logic started_next;
      count_next   = m_count;
      started_next = m_started;

      // Consume a delivered beat
      if (t_rd_fire && !t_rd_err && m_count != 0) begin
        if (exp_last) begin
          m_addr[0] <= m_addr[1];
          m_len[0]  <= m_len[1];
          count_next   = count_next - 1'b1;
          started_next = 1'b0;
        end else begin
          m_pos <= {cur_pos[A-1:4], 4'd0} + 16'd16;
          m_rem <= cur_rem - lane_room;
          started_next = 1'b1;
        end
      end

      // Append an accepted range
      if (t_rq_fire && t_rq_len != 0) begin
        if (count_next == 0 || (count_next == 1 && t_rd_fire && !t_rd_err && exp_last
                                && m_count == 1)) begin
          m_addr[0] <= t_rq_addr;
          m_len[0]  <= t_rq_len[12:0];
        end else begin
          m_addr[1] <= t_rq_addr;
          m_len[1]  <= t_rq_len[12:0];
        end
        count_next = count_next + 1'b1;
      end

      // Flush or error drops every range
      if (fl_req[trk] || (t_rd_fire && t_rd_err)) begin
        count_next   = 2'd0;
        started_next = 1'b0;
      end
      m_count   <= count_next;
      m_started <= started_next;
    end
  end

  // Reachable events, for the cover run
  logic magic_seen;

  always_comb begin
    magic_seen = 1'b0;
    for (int i = 0; i < 16; i++) begin
      if (exp_keep[i] && {cur_pos[A-1:4], 4'(i)} == magic_addr) magic_seen = 1'b1;
    end
  end

  cp_magic_beat :
  cover property (@(posedge clk) rst_n && t_rd_fire && !t_rd_err && magic_seen);
  cp_error_beat :
  cover property (@(posedge clk) rst_n && t_rd_fire && t_rd_err);

  // Ranges are taken only with room for them
  ap_range_room :
  assert property (@(posedge clk) !rst_n || !rq_ready[trk] || m_count < 2'd2);

  // Every beat belongs to a live range, in order, once, with memory's bytes
  ap_beat_owned :
  assert property (@(posedge clk) !rst_n || !t_rd_fire || m_count != 0);
  ap_beat_keep :
  assert property (@(posedge clk) !rst_n || !t_rd_fire || t_rd_err || t_rd_keep == exp_keep);
  ap_beat_last :
  assert property (@(posedge clk) !rst_n || !t_rd_fire || t_rd_err || t_rd_last == exp_last);
  ap_beat_data :
  assert property (@(posedge clk) !rst_n || !t_rd_fire || t_rd_err || magic_ok);
  ap_err_beat :
  assert property (@(posedge clk)
      !rst_n || !rd_valid[trk] || !t_rd_err || (t_rd_last && t_rd_keep == 16'd0 && fl_busy[trk]));

  // Beats hold until taken unless flushed
  logic t_hold;
  logic [145:0] t_hold_beat;

  always_ff @(posedge clk) begin
    t_hold <= rst_n && rd_valid[trk] && !rd_ready[trk] && !fl_req[trk];
    t_hold_beat <= {t_rd_err, t_rd_last, t_rd_keep, t_rd_data};
  end

  ap_beat_hold :
  assert property (@(posedge clk)
      !rst_n || !t_hold || (rd_valid[trk] && {t_rd_err, t_rd_last, t_rd_keep, t_rd_data} == t_hold_beat));

  // A flush ends only once the stream has nothing in flight, and blocks new ranges
  logic t_busy_was;

  always_ff @(posedge clk) t_busy_was <= rst_n && fl_busy[trk];

  ap_flush_drained :
  assert property (@(posedge clk) !rst_n || !t_busy_was || fl_busy[trk] || sl_count[trk] == 0);
  ap_flush_blocks :
  assert property (@(posedge clk) !rst_n || !fl_busy[trk] || !rq_ready[trk]);

  // Read data is never refused outside reset
  ap_rready :
  assert property (@(posedge clk) !rst_n || reset_seen || m_axi_rready);

  // Burst shape: INCR, 16-byte beats, within its block, never across 4 KB
  ap_ar_shape :
  assert property (@(posedge clk)
      !rst_n || !m_axi_arvalid || (m_axi_arsize == 3'd4 && m_axi_arburst == 2'b01
      && m_axi_araddr[3:0] == 4'd0 && m_axi_arlen <= 8'd15 && m_axi_arid < NUM_STREAMS));
  ap_ar_block :
  assert property (@(posedge clk)
      !rst_n || !m_axi_arvalid || (m_axi_arid == 2 ? {2'b00, m_axi_araddr[5:4]} + m_axi_arlen[3:0] <= 4'd3
      : {1'b0, m_axi_araddr[7:4]} + {1'b0, m_axi_arlen[3:0]} <= 5'd15));
  ap_ar_4k :
  assert property (@(posedge clk)
      !rst_n || !m_axi_arvalid || {1'b0, m_axi_araddr[11:4]} + {1'b0, m_axi_arlen} < 9'd256);

  // Address held until accepted
  logic ar_hold;
  logic [A+ID_WIDTH+7:0] ar_hold_req;

  always_ff @(posedge clk) begin
    ar_hold <= rst_n && m_axi_arvalid && !m_axi_arready;
    ar_hold_req <= {m_axi_arid, m_axi_araddr, m_axi_arlen};
  end

  ap_ar_hold :
  assert property (@(posedge clk)
      !rst_n || !ar_hold || (m_axi_arvalid && {m_axi_arid, m_axi_araddr, m_axi_arlen} == ar_hold_req));

  // Outstanding bursts within the stream limits
  ap_outstanding :
  assert property (@(posedge clk)
      !rst_n || (sl_count[0] <= 3'd4 && sl_count[1] <= 3'd4 && sl_count[2] <= 3'd4));
  ap_slave_room :
  assert property (@(posedge clk) !rst_n || !ar_fire || sl_count[ar_stream] != SLAVE_DEPTH);

endmodule
