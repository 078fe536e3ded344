// Fetch read master checker
module nel_fetch_chk #(
    parameter NUM_ENGINES    = 4,
    parameter AXI_ADDR_WIDTH = 40,
    parameter AXI_ID_WIDTH   = 4,
    parameter NUM_STREAMS    = 1 + 2 * NUM_ENGINES
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic [               NUM_STREAMS-1:0] rq_valid,
    input logic [               NUM_STREAMS-1:0] rq_ready,
    input logic [NUM_STREAMS*AXI_ADDR_WIDTH-1:0] rq_addr,
    input logic [            NUM_STREAMS*32-1:0] rq_len,
    input logic [               NUM_STREAMS-1:0] rd_valid,
    input logic [               NUM_STREAMS-1:0] rd_ready,
    input logic [           NUM_STREAMS*128-1:0] rd_data,
    input logic [            NUM_STREAMS*16-1:0] rd_keep,
    input logic [               NUM_STREAMS-1:0] rd_last,
    input logic [               NUM_STREAMS-1:0] rd_err,
    input logic [               NUM_STREAMS-1:0] fl_req,
    input logic [               NUM_STREAMS-1:0] fl_busy,
    input logic                                  m_axi_arvalid,
    input logic                                  m_axi_arready,
    input logic [              AXI_ID_WIDTH-1:0] m_axi_arid,
    input logic [            AXI_ADDR_WIDTH-1:0] m_axi_araddr,
    input logic [                           7:0] m_axi_arlen,
    input logic [                           2:0] m_axi_arsize,
    input logic [                           1:0] m_axi_arburst,
    input logic                                  m_axi_rvalid,
    input logic                                  m_axi_rready,
    input logic [              AXI_ID_WIDTH-1:0] m_axi_rid,
    input logic [                         127:0] m_axi_rdata,
    input logic                                  m_axi_rlast
);

  localparam FIRST_DESC = 1 + NUM_ENGINES;

  // Disable on the sampled rst_n. It is released at a clock edge, and disable iff reads current
  // values, so the last reset edge would otherwise start attempts on values sampled in reset.
  // A check that reads the edge before also requires $past(rst_n), because the value sampled at
  // a reset edge is the one from before reset.

  // Address channel handshake
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      m_axi_araddr
  ) && $stable(
      m_axi_arlen
  ) && $stable(
      m_axi_arid
  ));

  // Burst shape
  a_ar_size :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      m_axi_arvalid |-> m_axi_arsize == 3'd4 && m_axi_arburst == 2'b01);

  a_ar_len :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      m_axi_arvalid |-> m_axi_arlen <= 8'd15);

  a_ar_aligned :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      m_axi_arvalid |-> m_axi_araddr[3:0] == 4'd0);

  a_ar_no_4k_cross :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      m_axi_arvalid |-> ({1'b0, m_axi_araddr[11:4]} + {1'b0, m_axi_arlen}) < 9'd256);

  a_ar_in_block :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      m_axi_arvalid |-> ((int'(m_axi_arid) >= FIRST_DESC) ?
      (int'(m_axi_araddr[5:4]) + int'(m_axi_arlen) <= 3) :
      (int'(m_axi_araddr[7:4]) + int'(m_axi_arlen) <= 15)));

  a_ar_id :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      m_axi_arvalid |-> int'(m_axi_arid) < NUM_STREAMS);

  // Read data is never refused outside reset
  a_rready :
  assert property (@(posedge clk) $past(rst_n) && rst_n |-> m_axi_rready);

  // Outstanding bursts per stream
  int outstanding[NUM_STREAMS];
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < NUM_STREAMS; s++) outstanding[s] <= 0;
    end else begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        outstanding[s] <= outstanding[s]
            + int'(m_axi_arvalid && m_axi_arready && int'(m_axi_arid) == s)
            - int'(m_axi_rvalid && m_axi_rready && m_axi_rlast && int'(m_axi_rid) == s);
      end
    end
  end

  genvar s;
  generate
    for (s = 0; s < NUM_STREAMS; s++) begin : g_stream
      localparam int LIMIT = 4;

      a_outstanding :
      assert property (@(posedge clk) disable iff (!$sampled(rst_n))
          outstanding[s] >= 0 && outstanding[s] <= LIMIT);

      // Beats hold until taken, unless the requester flushes
      a_rd_stable :
      assert property (@(posedge clk) disable iff (!$sampled(rst_n))
          rd_valid[s] && !rd_ready[s] && !fl_req[s] |=> rd_valid[s]
          && $stable(
          rd_data[s*128+:128]
      ) && $stable(
          rd_keep[s*16+:16]
      ) && $stable(
          rd_last[s]
      ) && $stable(
          rd_err[s]
      ));

      a_rd_keep :
      assert property (@(posedge clk) disable iff (!$sampled(rst_n))
          rd_valid[s] && !rd_err[s] |-> rd_keep[s*16+:16] != 16'd0);

      a_err_ends_range :
      assert property (@(posedge clk) disable iff (!$sampled(rst_n))
          rd_valid[s] && rd_err[s] |-> rd_last[s] && fl_busy[s]);

      a_no_request_in_flush :
      assert property (@(posedge clk) disable iff (!$sampled(rst_n)) fl_busy[s] |-> !rq_ready[s]);

      a_flush_waits_bursts :
      assert property (@(posedge clk) disable iff (!$sampled(rst_n))
          $past(rst_n) && !fl_busy[s] && $past(
          fl_busy[s]
      ) |-> outstanding[s] == 0);
    end
  endgenerate

  // Proof properties, mirrored by the proof harness in dv/formal. Every delivered beat belongs
  // to a live range, carries its bytes in order and once, with the bytes that memory returned
  // for those addresses, and nothing of a flushed or failed range follows.
  longint ar_addr_q[NUM_STREAMS][$];
  int ar_len_q[NUM_STREAMS][$];
  int r_beat[NUM_STREAMS];
  logic [7:0] r_mem[longint];
  longint range_addr_q[NUM_STREAMS][$];
  longint range_len_q[NUM_STREAMS][$];
  longint range_pos[NUM_STREAMS];
  longint range_rem[NUM_STREAMS];
  logic [NUM_STREAMS-1:0] ref_owned;
  logic [NUM_STREAMS-1:0] ref_keep_ok;
  logic [NUM_STREAMS-1:0] ref_last_ok;
  logic [NUM_STREAMS-1:0] ref_data_ok;

  function automatic longint mem_key(int stream, longint addr);
    return (longint'(stream) << AXI_ADDR_WIDTH) | addr;
  endfunction

  always_comb begin
    for (int t = 0; t < NUM_STREAMS; t++) begin
      longint pos;
      longint rem;
      int lane_start;
      int lane_end;
      logic [15:0] keep;
      ref_owned[t] = range_addr_q[t].size() > 0;
      pos = ref_owned[t] ? range_pos[t] : 0;
      rem = ref_owned[t] ? range_rem[t] : 0;
      lane_start = int'(pos % 16);
      lane_end = (longint'(lane_start) + rem >= 16) ? 16 : lane_start + int'(rem);
      for (int i = 0; i < 16; i++) keep[i] = (i >= lane_start) && (i < lane_end);
      ref_keep_ok[t] = rd_keep[t*16+:16] == keep;
      ref_last_ok[t] = rd_last[t] == (longint'(lane_start) + rem <= 16);
      ref_data_ok[t] = 1'b1;
      for (int i = 0; i < 16; i++) begin
        longint key;
        key = mem_key(t, pos - lane_start + i);
        if (keep[i] && r_mem.exists(key) && rd_data[t*128+8*i+:8] != r_mem[key])
          ref_data_ok[t] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < NUM_STREAMS; t++) begin
        ar_addr_q[t].delete();
        ar_len_q[t].delete();
        range_addr_q[t].delete();
        range_len_q[t].delete();
        r_beat[t] <= 0;
      end
      r_mem.delete();
    end else begin
      if (m_axi_arvalid && m_axi_arready && int'(m_axi_arid) < NUM_STREAMS) begin
        ar_addr_q[m_axi_arid].push_back(longint'(m_axi_araddr));
        ar_len_q[m_axi_arid].push_back(int'(m_axi_arlen));
      end
      if (m_axi_rvalid && m_axi_rready && int'(m_axi_rid) < NUM_STREAMS
          && ar_addr_q[m_axi_rid].size() > 0) begin
        for (int i = 0; i < 16; i++) begin
          r_mem[mem_key(int'(m_axi_rid), ar_addr_q[m_axi_rid][0]+16*r_beat[m_axi_rid]+i)] =
              m_axi_rdata[8*i+:8];
        end
        if (m_axi_rlast) begin
          r_beat[m_axi_rid] <= 0;
          void'(ar_addr_q[m_axi_rid].pop_front());
          void'(ar_len_q[m_axi_rid].pop_front());
        end else begin
          r_beat[m_axi_rid] <= r_beat[m_axi_rid] + 1;
        end
      end
      for (int t = 0; t < NUM_STREAMS; t++) begin
        longint rem;
        longint used;
        if (rd_valid[t] && rd_ready[t] && !rd_err[t] && range_addr_q[t].size() > 0) begin
          rem  = range_rem[t];
          used = 16 - (range_pos[t] % 16);
          if (rem <= used) begin
            void'(range_addr_q[t].pop_front());
            void'(range_len_q[t].pop_front());
            if (range_addr_q[t].size() > 0) begin
              range_pos[t] = range_addr_q[t][0];
              range_rem[t] = range_len_q[t][0];
            end
          end else begin
            range_pos[t] = range_pos[t] + used;
            range_rem[t] = rem - used;
          end
        end
        if (rq_valid[t] && rq_ready[t] && rq_len[t*32+:32] != 0) begin
          if (range_addr_q[t].size() == 0) begin
            range_pos[t] = longint'(rq_addr[t*AXI_ADDR_WIDTH+:AXI_ADDR_WIDTH]);
            range_rem[t] = longint'(rq_len[t*32+:32]);
          end
          range_addr_q[t].push_back(longint'(rq_addr[t*AXI_ADDR_WIDTH+:AXI_ADDR_WIDTH]));
          range_len_q[t].push_back(longint'(rq_len[t*32+:32]));
        end
        if (fl_req[t] || (rd_valid[t] && rd_ready[t] && rd_err[t])) begin
          range_addr_q[t].delete();
          range_len_q[t].delete();
        end
      end
    end
  end

  generate
    for (s = 0; s < NUM_STREAMS; s++) begin : g_reference
      a_beat_owned :
      assert property (@(posedge clk) disable iff (!$sampled(rst_n))
          rd_valid[s] && rd_ready[s] |-> ref_owned[s]);
      a_beat_keep :
      assert property (@(posedge clk) disable iff (!$sampled(rst_n))
          rd_valid[s] && rd_ready[s] && !rd_err[s] |-> ref_keep_ok[s] && ref_last_ok[s]);
      a_beat_data :
      assert property (@(posedge clk) disable iff (!$sampled(rst_n))
          rd_valid[s] && rd_ready[s] && !rd_err[s] |-> ref_data_ok[s]);
    end
  endgenerate

endmodule

bind nel_fetch nel_fetch_chk #(
    .NUM_ENGINES   (NUM_ENGINES),
    .AXI_ADDR_WIDTH(AXI_ADDR_WIDTH),
    .AXI_ID_WIDTH  (AXI_ID_WIDTH)
) u_nel_fetch_chk (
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
    .m_axi_rvalid (m_axi_rvalid),
    .m_axi_rready (m_axi_rready),
    .m_axi_rid    (m_axi_rid),
    .m_axi_rdata  (m_axi_rdata),
    .m_axi_rlast  (m_axi_rlast)
);
