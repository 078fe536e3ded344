// Record writer checker
module nel_out_chk #(
    parameter NUM_ENGINES    = 4,
    parameter AXI_ADDR_WIDTH = 40,
    parameter AXI_ID_WIDTH   = 4,
    parameter NUM_SOURCES    = 1 + NUM_ENGINES
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic [               NUM_SOURCES-1:0] rs_valid,
    input logic [               NUM_SOURCES-1:0] rs_ready,
    input logic [               NUM_SOURCES-1:0] rs_stall,
    input logic [             NUM_SOURCES*2-1:0] rs_kind,
    input logic [            NUM_SOURCES*64-1:0] rs_data,
    input logic [               NUM_SOURCES-1:0] rs_last,
    input logic [NUM_SOURCES*AXI_ADDR_WIDTH-1:0] rs_base,
    input logic [            NUM_SOURCES*32-1:0] rs_size,
    input logic [            NUM_SOURCES*32-1:0] rs_offset,
    input logic [               NUM_SOURCES-1:0] done_valid,
    input logic                                  m_axi_awvalid,
    input logic                                  m_axi_awready,
    input logic [              AXI_ID_WIDTH-1:0] m_axi_awid,
    input logic [            AXI_ADDR_WIDTH-1:0] m_axi_awaddr,
    input logic [                           7:0] m_axi_awlen,
    input logic [                           2:0] m_axi_awsize,
    input logic [                           1:0] m_axi_awburst,
    input logic                                  m_axi_wvalid,
    input logic                                  m_axi_wready,
    input logic [                         127:0] m_axi_wdata,
    input logic [                          15:0] m_axi_wstrb,
    input logic                                  m_axi_wlast,
    input logic                                  m_axi_bvalid,
    input logic                                  m_axi_bready
);

  localparam MAX_OUTSTANDING = 16;

  // Disable on the sampled rst_n. It is released at a clock edge, and disable iff reads current
  // values, so the last reset edge would otherwise start attempts on values sampled in reset.

  // Address and data channel handshakes
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awlen
  ) && $stable(
      m_axi_awid
  ));

  a_w_stable :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wstrb
  ) && $stable(
      m_axi_wlast
  ));

  // Burst shape
  a_aw_shape :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      m_axi_awvalid |-> m_axi_awsize == 3'd4 && m_axi_awburst == 2'b01
      && m_axi_awlen <= 8'd15 && m_axi_awaddr[3:0] == 4'd0);

  a_aw_in_block :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      m_axi_awvalid |-> int'(m_axi_awaddr[7:4]) + int'(m_axi_awlen) <= 15);

  a_aw_no_4k_cross :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      m_axi_awvalid |-> int'(m_axi_awaddr[11:4]) + int'(m_axi_awlen) < 256);

  a_aw_id :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      m_axi_awvalid |-> int'(m_axi_awid) < NUM_SOURCES);

  a_w_strobe :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      m_axi_wvalid |-> m_axi_wstrb != 16'd0);

  a_bready :
  assert property (@(posedge clk) $past(rst_n) && rst_n |-> m_axi_bready);

  // Track accepted addresses against data beats
  int aw_len_q[$];
  int w_beat;
  int outstanding;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_len_q.delete();
      w_beat <= 0;
      outstanding <= 0;
    end else begin
      outstanding <= outstanding + int'(m_axi_awvalid && m_axi_awready)
          - int'(m_axi_bvalid && m_axi_bready);
      if (m_axi_wvalid && m_axi_wready) begin
        if (aw_len_q.size() == 0) begin
          $error("write data beat ahead of its address");
        end else if (m_axi_wlast != (w_beat == aw_len_q[0])) begin
          $error("WLAST on beat %0d of a burst of %0d", w_beat, aw_len_q[0] + 1);
        end
        if (m_axi_wlast) begin
          w_beat <= 0;
          if (aw_len_q.size() > 0) void'(aw_len_q.pop_front());
        end else begin
          w_beat <= w_beat + 1;
        end
      end
      if (m_axi_awvalid && m_axi_awready) aw_len_q.push_back(int'(m_axi_awlen));
    end
  end

  a_outstanding :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      outstanding >= 0 && outstanding <= MAX_OUTSTANDING);

  a_no_w_before_aw :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      m_axi_wvalid |-> aw_len_q.size() > 0);

  genvar s;
  generate
    for (s = 0; s < NUM_SOURCES; s++) begin : g_source
      a_stall :
      assert property (@(posedge clk) disable iff (!$sampled(rst_n))
          rs_stall[s] == (rs_valid[s] && !rs_ready[s]));
    end
  endgenerate

  // Proof properties, mirrored by the proof harness in dv/formal. A word reaches W only after
  // its record is committed, once, at its offset, inside the buffer of a job still open. A
  // record is checked against the buffer end at its first word, so a record that fits may have
  // its words committed early when it fills the packing buffer.
  localparam int A = AXI_ADDR_WIDTH;
  localparam int SPILL_WORDS = 32;
  localparam int SPILL_LIMIT = SPILL_WORDS;

  longint win_lo_q[NUM_SOURCES][$];
  longint win_hi_q[NUM_SOURCES][$];
  longint cursor[NUM_SOURCES];
  longint commit[NUM_SOURCES];
  longint buf_end[NUM_SOURCES];
  logic [NUM_SOURCES-1:0] job_open;
  logic [NUM_SOURCES-1:0] job_overflow;
  int rec_left[NUM_SOURCES];
  int rec_length[NUM_SOURCES];
  logic [NUM_SOURCES-1:0] length_bad;
  logic [NUM_SOURCES-1:0] long_cut;
  longint pend_addr_q[NUM_SOURCES][$];
  logic [63:0] pend_data_q[NUM_SOURCES][$];
  logic [64:0] expect_q[longint][$];
  longint wr_addr_q[$];
  int wr_id_q[$];
  int wr_beat;
  logic beat_expected;
  logic beat_in_window;

  function automatic longint word_key(int source, longint addr);
    return (longint'(source) << A) | addr;
  endfunction

  // Check the beat against the committed words and the open windows
  always_comb begin
    beat_expected  = 1'b1;
    beat_in_window = 1'b1;
    if (wr_addr_q.size() > 0) begin
      for (int h = 0; h < 2; h++) begin
        longint addr;
        longint key;
        logic   in_window;
        addr = wr_addr_q[0] + 16 * wr_beat + 8 * h;
        key  = word_key(wr_id_q[0], addr);
        if (m_axi_wstrb[8*h+:8] != 8'h00) begin
          if (m_axi_wstrb[8*h+:8] != 8'hFF || !expect_q.exists(key)) beat_expected = 1'b0;
          else if (expect_q[key].size() == 0 || expect_q[key][0][63:0] != m_axi_wdata[64*h+:64])
            beat_expected = 1'b0;
          in_window = 1'b0;
          for (int j = 0; j < win_lo_q[wr_id_q[0]].size(); j++) begin
            if (addr >= win_lo_q[wr_id_q[0]][j] && addr + 8 <= win_hi_q[wr_id_q[0]][j])
              in_window = 1'b1;
          end
          if (!in_window) beat_in_window = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    logic [64:0] entry;
    if (!rst_n) begin
      for (int t = 0; t < NUM_SOURCES; t++) begin
        win_lo_q[t].delete();
        win_hi_q[t].delete();
        pend_addr_q[t].delete();
        pend_data_q[t].delete();
      end
      expect_q.delete();
      wr_addr_q.delete();
      wr_id_q.delete();
      wr_beat <= 0;
      job_open <= '0;
      job_overflow <= '0;
      length_bad <= '0;
      long_cut <= '0;
      for (int t = 0; t < NUM_SOURCES; t++) begin
        rec_left[t] = -1;
        rec_length[t] = 0;
      end
    end else begin
      length_bad <= '0;
      long_cut <= '0;
      // Retire the written words
      if (m_axi_wvalid && m_axi_wready && wr_addr_q.size() > 0) begin
        for (int h = 0; h < 2; h++) begin
          longint key;
          key = word_key(wr_id_q[0], wr_addr_q[0] + 16 * wr_beat + 8 * h);
          if (m_axi_wstrb[8*h+:8] == 8'hFF && expect_q.exists(key) && expect_q[key].size() > 0)
            void'(expect_q[key].pop_front());
        end
        if (m_axi_wlast) begin
          wr_beat <= 0;
          void'(wr_addr_q.pop_front());
          void'(wr_id_q.pop_front());
        end else begin
          wr_beat <= wr_beat + 1;
        end
      end
      if (m_axi_awvalid && m_axi_awready) begin
        wr_addr_q.push_back(longint'(m_axi_awaddr));
        wr_id_q.push_back(int'(m_axi_awid));
      end

      // Follow each source's records
      for (int t = 0; t < NUM_SOURCES; t++) begin
        if (done_valid[t] && win_lo_q[t].size() > 0) begin
          void'(win_lo_q[t].pop_front());
          void'(win_hi_q[t].pop_front());
        end
        if (rs_valid[t] && rs_ready[t]) begin
          case (rs_kind[2*t+:2])
            2'd1: begin
              cursor[t]  = longint'(rs_base[A*t+:A]) + longint'(rs_offset[32*t+:32]);
              commit[t]  = cursor[t];
              buf_end[t] = longint'(rs_base[A*t+:A]) + longint'(rs_size[32*t+:32]);
              job_open[t] <= 1'b1;
              job_overflow[t] <= 1'b0;
              rec_left[t] = -1;
              pend_addr_q[t].delete();
              pend_data_q[t].delete();
              win_lo_q[t].push_back(longint'(rs_base[A*t+:A]));
              win_hi_q[t].push_back(buf_end[t]);
            end
            2'd0: begin
              // The first word gives the words that follow, and the record ends exactly there
              logic first;
              first = (rec_left[t] < 0);
              if (first) begin
                rec_length[t] = int'(rs_data[64*t+8+:12]);
                rec_left[t] = rec_length[t];
              end
              if (rs_last[t] != (rec_left[t] == 0)) length_bad[t] <= 1'b1;
              rec_left[t] = rs_last[t] ? -1 : rec_left[t] - 1;
              if (job_open[t] && !job_overflow[t]) begin
                if (first && cursor[t] + 8 * (longint'(rec_length[t]) + 1) > buf_end[t]) begin
                  job_overflow[t] <= 1'b1;
                  pend_addr_q[t].delete();
                  pend_data_q[t].delete();
                  cursor[t] = commit[t];
                end else begin
                  pend_addr_q[t].push_back(cursor[t]);
                  pend_data_q[t].push_back(rs_data[64*t+:64]);
                  cursor[t] = cursor[t] + 8;
                  // A record that fills the packing buffer is committed early, so its words are
                  // allowed until a later word takes the same address
                  if (rs_last[t]) begin
                    foreach (pend_addr_q[t][i]) begin
                      longint key;
                      key = word_key(t, pend_addr_q[t][i]);
                      while (expect_q.exists(
                          key
                      ) && expect_q[key].size() > 0 && expect_q[key][$][64]) begin
                        void'(expect_q[key].pop_back());
                      end
                      entry = {1'b0, pend_data_q[t][i]};
                      expect_q[key].push_back(entry);
                    end
                    pend_addr_q[t].delete();
                    pend_data_q[t].delete();
                  end else if (pend_addr_q[t].size() >= SPILL_WORDS) begin
                    entry = {1'b1, rs_data[64*t+:64]};
                    expect_q[word_key(t, cursor[t]-8)].push_back(entry);
                  end
                  if (pend_addr_q[t].size() == SPILL_WORDS && !rs_last[t]) begin
                    foreach (pend_addr_q[t][i]) begin
                      if (i < SPILL_WORDS - 1) begin
                        entry = {1'b1, pend_data_q[t][i]};
                        expect_q[word_key(t, pend_addr_q[t][i])].push_back(entry);
                      end
                    end
                  end
                  if (rs_last[t]) commit[t] = cursor[t];
                end
              end
            end
            default: begin
              if (rec_left[t] >= 0 && rec_length[t] >= SPILL_LIMIT) long_cut[t] <= 1'b1;
              rec_left[t] = -1;
              if (job_open[t] && !job_overflow[t]) cursor[t] = commit[t];
              pend_addr_q[t].delete();
              pend_data_q[t].delete();
              if (rs_kind[2*t+:2] == 2'd2) job_open[t] <= 1'b0;
            end
          endcase
        end
      end
    end
  end

  // Every record ends on the word its first word announces, and a record that can outgrow the
  // packing buffer is never dropped or left unfinished at CLOSE
  a_record_length :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) length_bad == '0);
  a_long_record_whole :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) long_cut == '0);

  a_w_committed :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) m_axi_wvalid |-> beat_expected);
  a_w_in_window :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) m_axi_wvalid |-> beat_in_window);

endmodule

bind nel_out nel_out_chk #(
    .NUM_ENGINES   (NUM_ENGINES),
    .AXI_ADDR_WIDTH(AXI_ADDR_WIDTH),
    .AXI_ID_WIDTH  (AXI_ID_WIDTH)
) u_nel_out_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .rs_valid     (rs_valid),
    .rs_ready     (rs_ready),
    .rs_stall     (rs_stall),
    .rs_kind      (rs_kind),
    .rs_data      (rs_data),
    .rs_last      (rs_last),
    .rs_base      (rs_base),
    .rs_size      (rs_size),
    .rs_offset    (rs_offset),
    .done_valid   (done_valid),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_awid   (m_axi_awid),
    .m_axi_awaddr (m_axi_awaddr),
    .m_axi_awlen  (m_axi_awlen),
    .m_axi_awsize (m_axi_awsize),
    .m_axi_awburst(m_axi_awburst),
    .m_axi_wvalid (m_axi_wvalid),
    .m_axi_wready (m_axi_wready),
    .m_axi_wdata  (m_axi_wdata),
    .m_axi_wstrb  (m_axi_wstrb),
    .m_axi_wlast  (m_axi_wlast),
    .m_axi_bvalid (m_axi_bvalid),
    .m_axi_bready (m_axi_bready)
);
