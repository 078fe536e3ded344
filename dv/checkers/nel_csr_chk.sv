// Register slave checker
`include "nel_defs.vh"

module nel_csr_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        s_axil_awvalid,
    input logic        s_axil_awready,
    input logic [11:0] s_axil_awaddr,
    input logic        s_axil_wvalid,
    input logic        s_axil_wready,
    input logic [31:0] s_axil_wdata,
    input logic [ 3:0] s_axil_wstrb,
    input logic        s_axil_bvalid,
    input logic        s_axil_bready,
    input logic [ 1:0] s_axil_bresp,
    input logic        s_axil_arvalid,
    input logic        s_axil_arready,
    input logic [11:0] s_axil_araddr,
    input logic        s_axil_rvalid,
    input logic        s_axil_rready,
    input logic [31:0] s_axil_rdata,
    input logic [ 1:0] s_axil_rresp,
    input logic        irq,
    input logic        cmd_valid,
    input logic        cmd_ready,
    input logic [ 4:0] cmd_slot,
    input logic [15:0] cmd_tag,
    input logic        cpl_valid,
    input logic [ 4:0] cpl_slot,
    input logic [31:0] cpl_bytes,
    input logic        head_valid,
    input logic [ 5:0] cq_count_reg,
    input logic [ 5:0] ring_count_reg,
    input logic [ 4:0] ring_head_ptr_reg,
    input logic [ 4:0] ring_alloc_ptr_reg,
    input logic [31:0] ring_valid_reg,
    input logic [ 1:0] resp_count_reg,
    input logic        wr_en,
    input logic        ar_fire,
    input logic        b_fire,
    input logic        take,
    input logic        push_req,
    input logic        pop_ok,
    input logic        cq_full,
    input logic [ 4:0] cq_wr_ptr_reg,
    input logic [ 1:0] sticky_reg,
    input logic [15:0] stage_tag_reg
);

  // Skip the first edge, whose past is unknown
  logic past_valid = 1'b0;

  always @(posedge clk) past_valid <= 1'b1;

  // Slot distance from the ring head
  logic [ 4:0] cpl_offset;
  logic [31:0] allocated;

  assign cpl_offset = cpl_slot - ring_head_ptr_reg;

  always_comb begin
    for (int s = 0; s < 32; s++) begin
      allocated[s] = 6'(5'(s - ring_head_ptr_reg)) < ring_count_reg;
    end
  end

  // Outputs idle after a reset edge
  a_reset_idle :
  assert property (@(posedge clk) past_valid && !$past(
      rst_n
  ) |-> !s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid && !s_axil_rvalid &&
      !irq && !cmd_valid);

  // Disable on the sampled rst_n. It is released at a clock edge, and disable iff reads current
  // values, so the last reset edge would otherwise start attempts on values sampled in reset.

  // Master side holds its requests
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
      s_axil_awaddr
  ));
  a_w_stable :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(
      s_axil_wdata
  ) && $stable(
      s_axil_wstrb
  ));
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
      s_axil_araddr
  ));

  // Slave side holds its responses
  a_b_stable :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));
  a_r_stable :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));
  a_okay :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      (s_axil_bvalid |-> s_axil_bresp == 2'b00) and (s_axil_rvalid |-> s_axil_rresp == 2'b00));
  a_resp_count :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) resp_count_reg <= 2'd2);

  // Command queue and ring bounds
  a_queue_bound :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) cq_count_reg <= 6'd32);
  a_ring_bound :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) ring_count_reg <= 6'd32);
  a_cmd_valid :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      cmd_valid == (cq_count_reg != 6'd0 && ring_count_reg != 6'd32));
  a_cmd_stable :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      cmd_valid && !cmd_ready |=> cmd_valid && $stable(
      cmd_slot
  ) && $stable(
      cmd_tag
  ));
  a_alloc_order :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      5'(ring_alloc_ptr_reg - ring_head_ptr_reg) == ring_count_reg[4:0]);

  // One completion per allocated slot
  a_cpl_allocated :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      cpl_valid |-> {1'b0, cpl_offset} < ring_count_reg && !ring_valid_reg[cpl_slot]);
  a_valid_allocated :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      (ring_valid_reg & ~allocated) == 32'd0);

  // Proof properties, mirrored by the proof harness in dv/formal

  // Count the responses owed
  int wr_owed;
  int rd_owed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_owed <= 0;
      rd_owed <= 0;
    end else begin
      wr_owed <= wr_owed + int'(wr_en) - int'(b_fire);
      rd_owed <= rd_owed + int'(ar_fire) - int'(s_axil_rvalid && s_axil_rready);
    end
  end

  a_write_response :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      s_axil_bvalid == (wr_owed != 0) && wr_owed <= 2);
  a_read_response :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      s_axil_rvalid == (rd_owed != 0) && rd_owed <= 1);

  // A push into a full queue changes nothing but the sticky bit
  a_push_full_unchanged :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      push_req && cq_full |=> cq_wr_ptr_reg == $past(
      cq_wr_ptr_reg
  ) && cq_count_reg == $past(
      cq_count_reg
  ) - 6'($past(
      take
  )));
  a_push_full_sticky :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      push_req && cq_full |=> sticky_reg[0]);

  // Jobs leave in push order, each into a free slot, and completions pop in slot order
  logic [15:0] ref_tag_q     [$];
  logic [ 4:0] ref_slot_q    [$];
  logic        ref_tag_match;
  logic        ref_pop_match;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ref_tag_q.delete();
      ref_slot_q.delete();
    end else begin
      if (take && ref_tag_q.size() > 0) void'(ref_tag_q.pop_front());
      if (push_req && !cq_full) ref_tag_q.push_back(stage_tag_reg);
      if (pop_ok && ref_slot_q.size() > 0) void'(ref_slot_q.pop_front());
      if (take) ref_slot_q.push_back(cmd_slot);
    end
  end

  always_comb begin
    ref_tag_match = (ref_tag_q.size() > 0) && (cmd_tag == ref_tag_q[0]);
    ref_pop_match = (ref_slot_q.size() > 0) && (ring_head_ptr_reg == ref_slot_q[0]);
  end

  a_take_order :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) take |-> ref_tag_match);
  a_take_free :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) take |-> !allocated[cmd_slot]);
  a_pop_order :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) pop_ok |-> ref_pop_match);

  // A completion is read at the head with the bytes it landed with
  logic [31:0] ref_bytes       [32];
  logic        rd_bytes_check;
  logic [31:0] rd_bytes_expect;

  always_ff @(posedge clk) begin
    if (cpl_valid) ref_bytes[cpl_slot] <= cpl_bytes;
    if (!rst_n) begin
      rd_bytes_check <= 1'b0;
    end else if (ar_fire) begin
      rd_bytes_check  <= {s_axil_araddr[11:2], 2'b00} == `NEL_REG_CPL_BYTES;
      rd_bytes_expect <= head_valid ? ref_bytes[ring_head_ptr_reg] : 32'd0;
    end
  end

  a_read_bytes :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      s_axil_rvalid && rd_bytes_check |-> s_axil_rdata == rd_bytes_expect);

endmodule

bind nel_csr nel_csr_chk u_nel_csr_chk (.*);
