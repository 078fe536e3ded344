// Engine sequencer checkers
`include "nel_defs.vh"

module nel_eng_seq_chk #(
    parameter int AXI_ADDR_WIDTH = 40
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      bs_rq_valid,
    input logic                      bs_rq_ready,
    input logic [AXI_ADDR_WIDTH-1:0] bs_rq_addr,
    input logic [              31:0] bs_rq_len,
    input logic                      sub_valid,
    input logic [AXI_ADDR_WIDTH-1:0] sub_start,
    input logic [AXI_ADDR_WIDTH-1:0] sub_end,
    input logic                      rs_valid,
    input logic                      rs_ready,
    input logic [               1:0] rs_kind,
    input logic [              63:0] rs_data,
    input logic                      abort,
    input logic                      seg_start,
    input logic [              17:0] pic_size_ctb,
    input logic                      tiles_on,
    input logic                      own_rec_valid,
    input logic [               1:0] own_rec_kind,
    input logic [              63:0] own_rec_data,
    input logic                      own_rec_last,
    input logic                      own_rec_busy
);

  logic past_valid = 1'b0;
  logic [17:0] prev_ctu;
  logic prev_ctu_valid;
  logic own_in_record;

  always @(posedge clk) past_valid <= 1'b1;

  // Disable on the sampled rst_n. It is released at a clock edge, and disable iff reads current
  // values, so the last reset edge would otherwise start attempts on values sampled in reset.
  // A check that reads the edge before also requires $past(rst_n), because the value sampled at
  // a reset edge is the one from before reset.

  // Requests held until taken
  a_bs_hold :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      bs_rq_valid && !bs_rq_ready |=> bs_rq_valid && $stable(
      bs_rq_addr
  ));

  // The stream returns no beat for an empty range, so none is requested
  a_bs_not_empty :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      bs_rq_valid |-> bs_rq_len != 32'd0);

  a_rs_hold :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      rs_valid && !rs_ready |=> rs_valid && $stable(
      rs_kind
  ) && $stable(
      rs_data
  ));

  a_sub_order :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      sub_valid |-> sub_end >= sub_start);

  a_reset_quiet :
  assert property (@(posedge clk) past_valid && !$past(
      rst_n
  ) |-> !rs_valid && !bs_rq_valid && !sub_valid);

  // CTU records of the syntax units in tile-scan order within a segment, inside the picture
  wire own_word = own_rec_valid && (own_rec_kind == 2'd0);
  wire ctu_first = own_word && !own_in_record && (own_rec_data[7:0] == 8'h10);
  wire [17:0] ctu_addr = own_rec_data[37:20];

  // An owner record that is being written at an abort is finished after it when it was
  // complete before the abort
  always @(posedge clk) begin
    if (!rst_n || (abort && !own_rec_busy)) begin
      own_in_record <= 1'b0;
    end else if (own_word) begin
      own_in_record <= !own_rec_last;
    end
    if (!rst_n || seg_start) begin
      prev_ctu_valid <= 1'b0;
    end else if (ctu_first) begin
      prev_ctu_valid <= 1'b1;
      prev_ctu <= ctu_addr;
    end
  end

  a_ctu_inside :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      ctu_first |-> ctu_addr < pic_size_ctb);

  a_ctu_order :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      ctu_first && prev_ctu_valid && !tiles_on |->
      ctu_addr == prev_ctu + 18'd1);

  a_ctu_once :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      ctu_first && prev_ctu_valid |-> ctu_addr != prev_ctu);

endmodule

bind nel_eng_seq nel_eng_seq_chk #(
    .AXI_ADDR_WIDTH(AXI_ADDR_WIDTH)
) u_nel_eng_seq_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .bs_rq_valid  (bs_rq_valid),
    .bs_rq_ready  (bs_rq_ready),
    .bs_rq_addr   (bs_rq_addr),
    .bs_rq_len    (bs_rq_len),
    .sub_valid    (sub_valid),
    .sub_start    (sub_start),
    .sub_end      (sub_end),
    .rs_valid     (rs_valid),
    .rs_ready     (rs_ready),
    .rs_kind      (rs_kind),
    .rs_data      (rs_data),
    .abort        (abort),
    .seg_start    (seg_start),
    .pic_size_ctb (pic_size_ctb),
    .tiles_on     (num_tile_cols_m1 != 5'd0 || num_tile_rows_m1 != 5'd0),
    .own_rec_valid(own_rec_valid),
    .own_rec_kind (own_rec_kind),
    .own_rec_data (own_rec_data),
    .own_rec_last (own_rec_last),
    .own_rec_busy (own_rec_busy)
);

// Descriptor reader checkers

module nel_eng_desc_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        ds_rq_valid,
    input logic [31:0] ds_rq_len
);

  // The stream returns no beat for an empty range, so none is requested
  a_ds_not_empty :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      ds_rq_valid |-> ds_rq_len != 32'd0);

endmodule

bind nel_eng_desc nel_eng_desc_chk u_nel_eng_desc_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .ds_rq_valid(ds_rq_valid),
    .ds_rq_len  (ds_rq_len)
);

// Record emission checkers

module nel_eng_emit_chk (
    input logic clk,
    input logic rst_n,
    input logic fifo_push,
    input logic fifo_s_ready
);

  // The record FIFO never refuses a word
  a_fifo_room :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) fifo_push |-> fifo_s_ready);

endmodule

bind nel_eng_emit nel_eng_emit_chk u_nel_eng_emit_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .fifo_push   (fifo_push),
    .fifo_s_ready(fifo_s_ready)
);

// Engine checkers

module nel_eng_chk (
    input logic clk,
    input logic rst_n,
    input logic ctu_rec_valid,
    input logic res_rec_valid,
    input logic owner_res,
    input logic tb_valid,
    input logic stop,
    input logic abort,
    input logic rec_afull,
    input logic s2_fire,
    input logic [3:0] s2_op
);

  int unsigned stop_room;

  // Count the read stop cycles with record room
  always @(posedge clk) begin
    if (!rst_n || !stop) stop_room <= 0;
    else if (!rec_afull) stop_room <= stop_room + 1;
  end

  // The owners share the record FIFO input, which takes one word per cycle
  a_one_writer :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) !(ctu_rec_valid && res_rec_valid))
  else $error("nel_eng_chk: nel_ctu and nel_res write a record in the same cycle");

  a_handoff_owner :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) tb_valid |-> owner_res)
  else $error("nel_eng_chk: transform block handed over without nel_res owning S1");

  // A read stop fires no bin and aborts within 31 cycles with record room
  a_stop_no_bin :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      stop && s2_fire |-> s2_op == `NEL_OP_NONE)
  else $error("nel_eng_chk: operation %0d fired during a read stop", s2_op);

  a_stop_bound :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) stop |-> stop_room <= 31)
  else $error("nel_eng_chk: read stop past its bound");

  a_stop_abort :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      $past(rst_n) && $fell(stop) |-> abort)
  else $error("nel_eng_chk: read stop ended without an abort");

endmodule

bind nel_eng nel_eng_chk u_nel_eng_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .ctu_rec_valid(ctu_rec_valid),
    .res_rec_valid(res_rec_valid),
    .owner_res    (owner_res),
    .tb_valid     (tb_valid),
    .stop         (stop),
    .abort        (abort),
    .rec_afull    (rec_afull),
    .s2_fire      (s2_fire),
    .s2_op        (s2_op)
);
