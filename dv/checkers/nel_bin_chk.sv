// Bin pipeline core checker
`include "nel_defs.vh"

module nel_bin_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        abort,
    input logic [ 3:0] s2_op,
    input logic [ 7:0] s2_ctx,
    input logic [ 2:0] s2_n,
    input logic [ 6:0] s2_state,
    input logic        s2_align,
    input logic        s2_fire,
    input logic [ 3:0] s2_byp_bits,
    input logic [ 2:0] s2_byp_n,
    input logic [ 2:0] byp_used,
    input logic        wr_en,
    input logic [ 7:0] wr_idx,
    input logic [ 6:0] wr_state,
    input logic        ini_wr_en,
    input logic [ 4:0] ini_wr_grp,
    input logic [55:0] ini_wr_states,
    input logic        copy_en,
    input logic [ 3:0] copy_op,
    input logic        armed,
    input logic [ 8:0] ade_range,
    input logic [ 8:0] ade_offset,
    input logic        mult_ok,
    input logic [12:0] mult         [1:15],
    input logic [ 5:0] fd_bits,
    input logic [ 3:0] fd_head,
    input logic [ 7:0] avail,
    input logic [ 4:0] take,
    input logic        cross_now,
    input logic        by_valid,
    input logic        by_ready,
    input logic [ 7:0] by_data,
    input logic        by_sub_last,
    input logic        by_seg_last,
    input logic        core_err,
    input logic [ 7:0] core_err_code
);

  localparam int NUM_CTX = `NEL_CTX_COUNT;
  localparam int NUM_MULT = 16;
  localparam int MULT_W = 13;

  // Flatten the multiples register for the comparisons
  logic [MULT_W*(NUM_MULT-1)-1:0] mult_flat;

  always_comb begin
    for (int m = 1; m < NUM_MULT; m++) mult_flat[MULT_W*(m-1)+:MULT_W] = mult[m];
  end

  // Compare the multiples register with those of one range
  function automatic logic mult_match(logic [MULT_W*(NUM_MULT-1)-1:0] values,
                                      logic [8:0] range_value);
    mult_match = 1'b1;
    for (int m = 1; m < NUM_MULT; m++) begin
      if (values[MULT_W*(m-1)+:MULT_W] !== MULT_W'(range_value * m)) mult_match = 1'b0;
    end
  endfunction

  // Shift the offset at range 256 by the bins used
  function automatic logic [8:0] align_rest(logic [8:0] offset, logic [3:0] head, logic [2:0] used);
    logic [11:0] value;
    value = {offset[7:0], head} >> (3'd4 - used);
    align_rest = {1'b0, value[7:0]};
  endfunction

  // Shadow the three context sets from the write, init and copy events
  logic [6:0] shadow_work[NUM_CTX];
  logic [6:0] shadow_wpp [NUM_CTX];
  logic [6:0] shadow_dep [NUM_CTX];

  // Clear the saved sets with the block's reset, as the context store does, so that a load that
  // no save preceded gives states of 0
  always_ff @(posedge clk) begin
    for (int i = 0; i < NUM_CTX; i++) begin
      if (!rst_n) begin
        shadow_wpp[i] <= 7'd0;
        shadow_dep[i] <= 7'd0;
      end else begin
        if (copy_en && copy_op == `NEL_OP_WPP_SAVE) shadow_wpp[i] <= shadow_work[i];
        if (copy_en && copy_op == `NEL_OP_DEP_SAVE) shadow_dep[i] <= shadow_work[i];
      end
      if (copy_en && copy_op == `NEL_OP_WPP_LOAD) shadow_work[i] <= shadow_wpp[i];
      if (copy_en && copy_op == `NEL_OP_DEP_LOAD) shadow_work[i] <= shadow_dep[i];
      if (ini_wr_en && int'(ini_wr_grp) == i / 8) shadow_work[i] <= ini_wr_states[7*(i%8)+:7];
      if (wr_en && int'(wr_idx) == i) shadow_work[i] <= wr_state;
    end
  end

  // Disable on the sampled rst_n. It is released at a clock edge, and disable iff reads current
  // values, so the last reset edge would otherwise start attempts on values sampled in reset.

  // Check the state carried into S2, forwarded or read
  a_forward :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      s2_op == `NEL_OP_REG |-> s2_state == shadow_work[s2_ctx]);

  // Keep the range in 256 to 510 after every renormalization
  a_range :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      armed |-> ade_range >= 9'd256 && ade_range <= 9'd510);

  // Fire only with a valid operation
  a_fire_op :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      s2_fire |-> s2_op <= `NEL_OP_DEP_LOAD);

  a_reg_ctx :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      s2_op == `NEL_OP_REG |-> s2_ctx < NUM_CTX);

  a_trm_kind :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      s2_op == `NEL_OP_TRM |-> s2_ctx <= `NEL_TRM_PCM);

  a_byp_n :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      s2_op == `NEL_OP_BYP |-> s2_n >= 3'd1 && s2_n <= 3'd4);

  a_byp_used :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      s2_fire && s2_op == `NEL_OP_BYP |-> byp_used >= 3'd1 && byp_used <= s2_byp_n);

  a_byp_avail :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      s2_op == `NEL_OP_BYP |-> s2_byp_n <= s2_n);

  // Hold the multiples of the range whenever they are marked valid
  a_mult_ok :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) mult_ok |-> mult_match(
      mult_flat, ade_range
  ));

  // Take an aligned operation as a bypass operation with the multiples of 256
  a_align_byp :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) s2_align |-> s2_op == `NEL_OP_BYP);

  a_align_mult :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      s2_align |-> mult_match(mult_flat, 9'd256));

  // Resolve the least of n, 4 and the bits buffered, from bits 7 to 4 of the offset
  a_align_n :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      s2_align |-> s2_byp_n == ((fd_bits < {3'b000, s2_n}) ? fd_bits[2:0] : s2_n));

  a_align_bins :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      s2_align && ade_offset < 9'd256 |-> s2_byp_bits == ade_offset[7:4]);

  // Never fire an aligned operation with the offset at 256 or above, and raise ALIGN_OFFSET
  a_align_fire :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      s2_fire && s2_align |-> ade_offset < 9'd256);

  a_align_error :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      s2_align && ade_offset >= 9'd256 && !core_err && !abort |=>
      core_err && core_err_code == `NEL_ERR_ALIGN_OFFSET);

  // Leave the range at 256 and the offset shifted by the bins used
  a_align_range :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      s2_fire && s2_align |=> ade_range == 9'd256);

  a_align_offset :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      s2_fire && s2_align |=> ade_offset == align_rest(
      $past(ade_offset), $past(fd_head), $past(byp_used)
  ));

  // Read nothing past the substream and cross_now only at its end
  a_take :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) {3'b000, take} <= avail);

  a_cross :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      cross_now |-> avail == {3'b000, take});

  // Hold an error until abort and never fire under it
  a_err_hold :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      core_err && !abort |=> core_err && $stable(
      core_err_code
  ));

  a_err_no_fire :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) core_err |-> !s2_fire);

  a_abort_idle :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      abort |=> !core_err && s2_op == `NEL_OP_NONE);

  // Byte stream handshake
  a_by_stable :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      by_valid && !by_ready && !abort |=> abort || (by_valid && $stable(
      by_data
  ) && $stable(
      by_sub_last
  ) && $stable(
      by_seg_last
  )));

  a_reset_ready :
  assert property (@(posedge clk) !rst_n |-> !by_ready);

endmodule

bind nel_bin nel_bin_chk u_nel_bin_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .abort        (abort),
    .s2_op        (s2_op_reg),
    .s2_ctx       (s2_ctx_reg),
    .s2_n         (s2_n_reg),
    .s2_state     (s2_state_reg),
    .s2_align     (s2_align_reg),
    .s2_fire      (s2_fire),
    .s2_byp_bits  (s2_byp_bits),
    .s2_byp_n     (s2_byp_n),
    .byp_used     (byp_used),
    .wr_en        (ade_fire && s2_is_reg),
    .wr_idx       (s2_ctx_reg),
    .wr_state     (ade_st_new),
    .ini_wr_en    (u_ctx.ini_wr_en),
    .ini_wr_grp   (u_ctx.ini_wr_grp),
    .ini_wr_states(u_ctx.ini_wr_states),
    .copy_en      (copy_en),
    .copy_op      (s2_op_reg),
    .armed        (u_ade.armed_reg),
    .ade_range    (u_ade.range_reg),
    .ade_offset   (u_ade.offset_reg),
    .mult_ok      (u_ade.mult_ok_reg),
    .mult         (u_ade.mult_reg),
    .fd_bits      (fd_bits),
    .fd_head      (fd_win[31:28]),
    .avail        (u_feed.avail_reg),
    .take         (fd_take),
    .cross_now    (fd_cross),
    .by_valid     (by_valid),
    .by_ready     (by_ready),
    .by_data      (by_data),
    .by_sub_last  (by_sub_last),
    .by_seg_last  (by_seg_last),
    .core_err     (core_err),
    .core_err_code(core_err_code)
);

// Context store checker of the StatCoeff counters
module nel_ctx_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        init_start,
    input logic        copy_en,
    input logic [ 3:0] copy_op,
    input logic        stat_wr_en,
    input logic [ 1:0] stat_wr_idx,
    input logic [ 5:0] stat_wr_value,
    input logic [23:0] stat_coeff,
    input logic [23:0] stat_wpp,
    input logic [23:0] stat_dep
);

  localparam int STAT_W = `NEL_STAT_W;
  localparam int STAT_MAX = 56;

  // Working counters after the write of this cycle
  logic [23:0] stat_written;

  always_comb begin
    stat_written = stat_coeff;
    stat_written[STAT_W*stat_wr_idx+:STAT_W] = stat_wr_value;
  end

  wire load_wpp = copy_en && copy_op == `NEL_OP_WPP_LOAD;
  wire load_dep = copy_en && copy_op == `NEL_OP_DEP_LOAD;
  wire save_wpp = copy_en && copy_op == `NEL_OP_WPP_SAVE;
  wire save_dep = copy_en && copy_op == `NEL_OP_DEP_SAVE;

  // Keep every counter write apart from INIT and the copies
  a_stat_wr_alone :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      stat_wr_en |-> !init_start && !copy_en);

  a_stat_wr_max :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      stat_wr_en |-> stat_wr_value <= STAT_MAX);

  // Clear the working counters at INIT and write one counter
  a_stat_init :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      init_start |=> stat_coeff == 24'd0);

  a_stat_write :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      stat_wr_en |=> stat_coeff === $past(
      stat_written
  ));

  // Copy the sets exactly, unknown bits included
  a_stat_wpp_load :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      load_wpp |=> stat_coeff === $past(stat_wpp));

  a_stat_dep_load :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      load_dep |=> stat_coeff === $past(stat_dep));

  a_stat_wpp_save :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      save_wpp |=> stat_wpp === $past(stat_coeff));

  a_stat_dep_save :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      save_dep |=> stat_dep === $past(stat_coeff));

  // Hold every set between its events
  a_stat_hold :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      !stat_wr_en && !init_start && !load_wpp && !load_dep |=> stat_coeff === $past(
      stat_coeff
  ));

  a_stat_wpp_hold :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      !save_wpp |=> stat_wpp === $past(stat_wpp));

  a_stat_dep_hold :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      !save_dep |=> stat_dep === $past(stat_dep));

endmodule

bind nel_ctx nel_ctx_chk u_nel_ctx_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .init_start   (init_start),
    .copy_en      (copy_en),
    .copy_op      (copy_op),
    .stat_wr_en   (stat_wr_en),
    .stat_wr_idx  (stat_wr_idx),
    .stat_wr_value(stat_wr_value),
    .stat_coeff   (stat_coeff),
    .stat_wpp     ({stat_wpp_reg[3], stat_wpp_reg[2], stat_wpp_reg[1], stat_wpp_reg[0]}),
    .stat_dep     ({stat_dep_reg[3], stat_dep_reg[2], stat_dep_reg[1], stat_dep_reg[0]})
);
