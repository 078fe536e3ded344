// FIFO checker
module nel_fifo_chk #(
    parameter WIDTH       = 32,
    parameter DEPTH       = 4,
    parameter AFULL_FREE  = 1,
    parameter LEVEL_WIDTH = $clog2(DEPTH + 1)
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   s_valid,
    input logic                   s_ready,
    input logic [      WIDTH-1:0] s_data,
    input logic                   m_valid,
    input logic                   m_ready,
    input logic [      WIDTH-1:0] m_data,
    input logic [LEVEL_WIDTH-1:0] level,
    input logic                   afull
);

  // Count entries independently
  int count;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count <= 0;
    end else begin
      count <= count + int'(s_valid && s_ready) - int'(m_valid && m_ready);
    end
  end

  // Disable on the sampled rst_n. It is released at a clock edge, and disable iff reads current
  // values, so the last reset edge would otherwise start attempts on values sampled in reset.

  a_level_matches :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) int'(level) == count);

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) s_ready |-> (count < DEPTH));

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) m_valid |-> (count > 0));

  a_full_blocks :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) (count == DEPTH) |-> !s_ready);

  a_afull :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      afull == ((DEPTH - count) < AFULL_FREE));

  a_m_stable :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      m_valid && !m_ready |=> m_valid && $stable(
      m_data
  ));

  // Entries leave once, in order, with their data, and are offered in the third cycle after
  // their push. These mirror the proof harness in dv/formal.
  logic   [WIDTH-1:0] ref_data_q [$];
  longint             ref_stamp_q[$];
  longint             ref_cycle;
  logic               ref_match;
  logic               ref_due;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ref_data_q.delete();
      ref_stamp_q.delete();
      ref_cycle <= 0;
    end else begin
      ref_cycle <= ref_cycle + 1;
      if (m_valid && m_ready && ref_data_q.size() > 0) begin
        void'(ref_data_q.pop_front());
        void'(ref_stamp_q.pop_front());
      end
      if (s_valid && s_ready) begin
        ref_data_q.push_back(s_data);
        ref_stamp_q.push_back(ref_cycle);
      end
    end
  end

  always_comb begin
    ref_match = (ref_data_q.size() > 0) && (m_data == ref_data_q[0]);
    ref_due   = (ref_stamp_q.size() > 0) && (ref_cycle - ref_stamp_q[0] >= 3);
  end

  a_ref_order :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) m_valid |-> ref_match);

  a_ref_offered :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) ref_due |-> m_valid);

endmodule

bind nel_fifo nel_fifo_chk #(
    .WIDTH     (WIDTH),
    .DEPTH     (DEPTH),
    .AFULL_FREE(AFULL_FREE)
) u_nel_fifo_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data (s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data),
    .level  (level),
    .afull  (afull)
);
