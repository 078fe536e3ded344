// Picture set-up, tile boundaries, tile-scan address and POC
`include "nel_defs.vh"

module nel_hdr_pic #(
    parameter NUM_SPS = 16,
    parameter NUM_PPS = 64,
    parameter SPS_AW  = 12,
    parameter PPS_AW  = 13
) (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire                 start,
    input  wire [          5:0] pps_id,
    input  wire [3*NUM_PPS-1:0] pps_status,
    input  wire [3*NUM_SPS-1:0] sps_status,
    output reg                  done,
    output reg  [          7:0] err,
    output reg                  sps_ram_en,
    output wire [   SPS_AW-1:0] sps_ram_addr,
    input  wire [        127:0] sps_ram_rdata,
    output reg                  pps_ram_en,
    output wire [   PPS_AW-1:0] pps_ram_addr,
    input  wire [        127:0] pps_ram_rdata,
    output wire [        127:0] sps_fields,
    output wire [        127:0] pps_fields,
    output wire [   SPS_AW-1:0] sps_base,
    output wire [   PPS_AW-1:0] pps_base,
    output wire [`NEL_TILE_COL_BD*`NEL_CTB_COL_W-1:0] col_bd,
    output wire [`NEL_TILE_ROW_BD*`NEL_CTB_ROW_W-1:0] row_bd,
    output wire [               `NEL_CTB_COL_W-1:0] pic_w_ctb,
    output wire [               `NEL_CTB_ROW_W-1:0] pic_h_ctb,
    output wire [              `NEL_CTB_ADDR_W-1:0] pic_size,
    output wire [          4:0] addr_bits,
    output wire [         12:0] entry_limit,
    input  wire                 ts_start,
    input  wire [         17:0] ts_addr_rs,
    output reg                  ts_done,
    output wire [         17:0] ts_addr,
    input  wire                 poc_start,
    input  wire [         15:0] poc_lsb,
    input  wire [          5:0] poc_nal_type,
    input  wire [          2:0] poc_tid,
    output wire [         31:0] poc,
    output wire                 no_rasl,
    input  wire                 poc_commit,
    input  wire                 poc_reset
);

  `include "nel_defs.vh"
  `include "nel_hdr_fields.vh"

  localparam ST_OK = 3'd1;
  localparam ST_PARAM = 3'd2;
  localparam ST_UNSUP = 3'd3;
  localparam ST_SIZE = 3'd4;
  localparam ROW_BASE = 180;
  localparam COL_W = `NEL_CTB_COL_W;
  localparam ROW_W = `NEL_CTB_ROW_W;
  localparam NCOL = `NEL_TILE_COL_BD;
  localparam NROW = `NEL_TILE_ROW_BD;

  localparam S_IDLE = 5'd0;
  localparam S_RD_PPS = 5'd1;
  localparam S_SPS_CHECK = 5'd2;
  localparam S_RD_SPS = 5'd3;
  localparam S_SPS_WAIT = 5'd4;
  localparam S_GEOM = 5'd5;
  localparam S_SIZE = 5'd6;
  localparam S_COL_DIV = 5'd7;
  localparam S_COL_STEP = 5'd8;
  localparam S_ROW_DIV = 5'd9;
  localparam S_ROW_STEP = 5'd10;
  localparam S_LIMIT = 5'd11;
  localparam S_DONE = 5'd12;
  localparam S_FAIL = 5'd13;
  localparam S_TS_DIV = 5'd14;
  localparam S_TS_FIND = 5'd15;
  localparam S_TS_MUL0 = 5'd16;
  localparam S_TS_MUL1 = 5'd17;
  localparam S_TS_MUL2 = 5'd18;
  localparam S_TS_SUM = 5'd19;
  localparam S_TS_OUT = 5'd20;
  localparam S_SIZE_WAIT = 5'd21;

  reg [4:0] state_reg, state_next;
  reg [127:0] sps_reg, sps_next;
  reg [127:0] pps_reg, pps_next;
  reg [383:0] sizes_reg, sizes_next;
  reg [5:0] pps_id_reg, pps_id_next;
  reg [2:0] rd_reg, rd_next;
  reg [7:0] err_reg, err_next;
  reg [COL_W-1:0] w_reg, w_next;
  reg [ROW_W-1:0] h_reg, h_next;
  reg [17:0] size_reg, size_next;
  reg [4:0] bits_reg, bits_next;
  reg [12:0] limit_reg, limit_next;
  reg [NCOL*COL_W-1:0] col_reg, col_next;
  reg [NROW*ROW_W-1:0] row_reg, row_next;
  reg [4:0] idx_reg, idx_next;
  reg [17:0] quot_reg, quot_next;
  reg [9:0] rem_reg, rem_next;
  reg [17:0] dividend_reg, dividend_next;
  reg [4:0] div_cnt_reg, div_cnt_next;
  reg [COL_W-1:0] step_q_reg, step_q_next;
  reg [9:0] step_r_reg, step_r_next;
  reg [COL_W-1:0] acc_q_reg, acc_q_next;
  reg [9:0] acc_r_reg, acc_r_next;
  reg [COL_W-1:0] tb_x_reg, tb_x_next;
  reg [ROW_W-1:0] tb_y_reg, tb_y_next;
  reg [4:0] tile_x_reg, tile_x_next;
  reg [4:0] tile_y_reg, tile_y_next;
  reg [17:0] ts_reg, ts_next;
  reg [17:0] prod_reg;
  reg [COL_W-1:0] mul_a;
  reg [COL_W-1:0] mul_b;
  reg [31:0] poc_reg, poc_next;
  reg no_rasl_reg, no_rasl_next;
  reg [31:0] prev_poc_reg, prev_poc_next;
  reg first_reg, first_next;
  reg tid0_reg, tid0_next;

  assign sps_fields = sps_reg;
  assign pps_fields = pps_reg;
  assign col_bd = col_reg;
  assign row_bd = row_reg;
  assign pic_w_ctb = w_reg;
  assign pic_h_ctb = h_reg;
  assign pic_size = size_reg;
  assign addr_bits = bits_reg;
  assign entry_limit = limit_reg;
  assign ts_addr = ts_reg;
  assign poc = poc_reg;
  assign no_rasl = no_rasl_reg;

  // Slot addresses
  wire [3:0] sps_id = pps_reg[`PPSF_SPS_ID];
  assign sps_base = ({{(SPS_AW - 4) {1'b0}}, sps_id} << 7) + ({{(SPS_AW - 4) {1'b0}}, sps_id} << 6) +
      ({{(SPS_AW - 4) {1'b0}}, sps_id} << 4) + ({{(SPS_AW - 4) {1'b0}}, sps_id} << 3);
  assign pps_base = ({{(PPS_AW - 6) {1'b0}}, pps_id_reg} << 6) + ({{(PPS_AW - 6) {1'b0}}, pps_id_reg} << 2);
  assign sps_ram_addr = sps_base;
  assign pps_ram_addr = pps_base + {{(PPS_AW - 3) {1'b0}}, rd_reg};

  function [7:0] status_error;
    input [2:0] code;
    input is_sps;
    begin
      case (code)
        ST_OK: status_error = `NEL_ERR_NONE;
        ST_PARAM: status_error = `NEL_ERR_HDR_PARAM;
        ST_UNSUP: status_error = `NEL_ERR_HDR_UNSUP;
        ST_SIZE: status_error = `NEL_ERR_HDR_SIZE;
        default: status_error = is_sps ? `NEL_ERR_HDR_NO_SPS : `NEL_ERR_HDR_NO_PPS;
      endcase
    end
  endfunction

  wire [2:0] pps_code = pps_status[3*pps_id+:3];
  wire [2:0] sps_code = sps_status[3*sps_id+:3];
  wire [13:0] pic_w = sps_reg[`SPSF_PIC_W];
  wire [12:0] pic_h = sps_reg[`SPSF_PIC_H];
  wire [2:0] log2_ctb = sps_reg[`SPSF_LOG2_CTB];
  wire [13:0] ctb_round = (14'd1 << log2_ctb) - 14'd1;
  // verilator lint_off UNUSEDSIGNAL
  wire [13:0] w_ctbs = (pic_w + ctb_round) >> log2_ctb;
  wire [13:0] h_ctbs = ({1'b0, pic_h} + ctb_round) >> log2_ctb;
  // verilator lint_on UNUSEDSIGNAL
  wire [4:0] cols_m1 = pps_reg[`PPSF_COLS];
  wire [4:0] rows_m1 = pps_reg[`PPSF_ROWS];
  wire tiles = pps_reg[`PPSF_TILES];
  wire sync = pps_reg[`PPSF_SYNC];

  // Ceil(Log2(PicSizeInCtbsY))
  reg [4:0] size_bits;
  integer i;
  always @(*) begin
    size_bits = 5'd0;
    for (i = 0; i < 18; i = i + 1) begin
      if ((size_reg - 18'd1) >> i != 18'd0) begin
        size_bits = i[4:0] + 5'd1;
      end
    end
  end

  // Restoring division step
  wire [10:0] rem_shift = {rem_reg, dividend_reg[17]};
  wire col_phase = (state_reg == S_COL_DIV) || (state_reg == S_COL_STEP);
  wire [9:0] divisor = (state_reg == S_TS_DIV) ? w_reg : col_phase ? ({5'd0, cols_m1} + 10'd1) : ({5'd0, rows_m1} + 10'd1);
  wire rem_ge = rem_shift >= {1'b0, divisor};
  // verilator lint_off UNUSEDSIGNAL
  wire [10:0] rem_sub = rem_ge ? (rem_shift - {1'b0, divisor}) : rem_shift;
  // verilator lint_on UNUSEDSIGNAL

  // Uniform spacing step
  wire [10:0] acc_r_sum = {1'b0, acc_r_reg} + {1'b0, step_r_reg};
  wire acc_wrap = acc_r_sum >= {1'b0, divisor};
  wire [COL_W-1:0] acc_q_sum = acc_q_reg + step_q_reg + {{(COL_W - 1) {1'b0}}, acc_wrap};
  wire [9:0] acc_r_new = acc_wrap ? (acc_r_sum[9:0] - divisor) : acc_r_sum[9:0];

  // Pad the boundary lists so that every 5-bit index stays inside
  localparam PAD_ENTRIES = 32;
  wire [PAD_ENTRIES*COL_W-1:0] col_pad = {{((PAD_ENTRIES - NCOL) * COL_W) {1'b0}}, col_reg};
  wire [PAD_ENTRIES*ROW_W-1:0] row_pad = {{((PAD_ENTRIES - NROW) * ROW_W) {1'b0}}, row_reg};
  wire [ROW_BASE+PAD_ENTRIES*9-1:0] sizes_pad = {
    {(ROW_BASE + PAD_ENTRIES * 9 - 384) {1'b0}}, sizes_reg
  };

  // Explicit spacing sums
  wire [COL_W:0] col_explicit = {1'b0, col_pad[COL_W*idx_reg+:COL_W]} + {2'b00, sizes_pad[9*idx_reg+:9]} + 11'd1;
  wire [ROW_W:0] row_explicit = {1'b0, row_pad[ROW_W*idx_reg+:ROW_W]} + {1'b0, sizes_pad[ROW_BASE+9*idx_reg+:9]} + 10'd1;

  // Tile of a CTB position
  reg [4:0] find_x;
  reg [4:0] find_y;
  integer j;
  always @(*) begin
    find_x = 5'd0;
    find_y = 5'd0;
    for (j = 1; j < 21; j = j + 1) begin
      if (j <= cols_m1 && col_reg[COL_W*j+:COL_W] <= tb_x_reg) begin
        find_x = j[4:0];
      end
    end
    for (j = 1; j < 23; j = j + 1) begin
      if (j <= rows_m1 && row_reg[ROW_W*j+:ROW_W] <= tb_y_reg) begin
        find_y = j[4:0];
      end
    end
  end
  wire [4:0] tile_x_hi = tile_x_reg + 5'd1;
  wire [4:0] tile_y_hi = tile_y_reg + 5'd1;
  wire [COL_W-1:0] col_lo = col_pad[COL_W*tile_x_reg+:COL_W];
  wire [COL_W-1:0] col_hi = col_pad[COL_W*tile_x_hi+:COL_W];
  wire [ROW_W-1:0] row_lo = row_pad[ROW_W*tile_y_reg+:ROW_W];
  wire [ROW_W-1:0] row_hi = row_pad[ROW_W*tile_y_hi+:ROW_W];

  // POC of ITU-T H.265 8.3.1. The LSB field is narrower than MaxPicOrderCntLsb, so the
  // MSB and LSB parts are joined by OR, and the wrap sums run beside the compares.
  wire [4:0] log2_poc = sps_reg[`SPSF_LOG2_POC];
  wire [31:0] max_lsb = 32'd1 << log2_poc;
  wire [31:0] lsb_mask = ~(32'hFFFF_FFFF << log2_poc);
  wire [31:0] prev_lsb = prev_poc_reg & lsb_mask;
  wire [31:0] prev_msb = prev_poc_reg & ~lsb_mask;
  wire [31:0] msb_up = prev_msb + max_lsb;
  wire [31:0] msb_down = prev_msb - max_lsb;
  wire [31:0] lsb = {16'd0, poc_lsb};
  wire irap = (poc_nal_type >= 6'd16) && (poc_nal_type <= 6'd23);
  wire idr_bla = (poc_nal_type >= 6'd16) && (poc_nal_type <= 6'd20);
  wire new_no_rasl = idr_bla || first_reg;
  reg [31:0] msb;
  always @(*) begin
    if (irap && new_no_rasl) begin
      msb = 32'd0;
    end else if (lsb < prev_lsb && (prev_lsb - lsb) >= (max_lsb >> 1)) begin
      msb = msb_up;
    end else if (lsb > prev_lsb && (lsb - prev_lsb) > (max_lsb >> 1)) begin
      msb = msb_down;
    end else begin
      msb = prev_msb;
    end
  end
  wire sub_layer_nonref = (poc_nal_type <= 6'd14) && !poc_nal_type[0];
  wire radl_rasl = (poc_nal_type >= 6'd6) && (poc_nal_type <= 6'd9);

  always @(*) begin
    state_next    = state_reg;
    sps_next      = sps_reg;
    pps_next      = pps_reg;
    sizes_next    = sizes_reg;
    pps_id_next   = pps_id_reg;
    rd_next       = rd_reg;
    err_next      = err_reg;
    w_next        = w_reg;
    h_next        = h_reg;
    size_next     = size_reg;
    bits_next     = bits_reg;
    limit_next    = limit_reg;
    col_next      = col_reg;
    row_next      = row_reg;
    idx_next      = idx_reg;
    quot_next     = quot_reg;
    rem_next      = rem_reg;
    dividend_next = dividend_reg;
    div_cnt_next  = div_cnt_reg;
    step_q_next   = step_q_reg;
    step_r_next   = step_r_reg;
    acc_q_next    = acc_q_reg;
    acc_r_next    = acc_r_reg;
    tb_x_next     = tb_x_reg;
    tb_y_next     = tb_y_reg;
    tile_x_next   = tile_x_reg;
    tile_y_next   = tile_y_reg;
    ts_next       = ts_reg;
    poc_next      = poc_reg;
    no_rasl_next  = no_rasl_reg;
    prev_poc_next = prev_poc_reg;
    first_next    = first_reg;
    tid0_next     = tid0_reg;
    done          = 1'b0;
    err           = err_reg;
    ts_done       = 1'b0;
    sps_ram_en    = 1'b0;
    pps_ram_en    = 1'b0;
    mul_a         = {COL_W{1'b0}};
    mul_b         = {COL_W{1'b0}};

    case (state_reg)
      S_IDLE: begin
        if (start) begin
          pps_id_next = pps_id;
          err_next = status_error(pps_code, 1'b0);
          rd_next = 3'd0;
          state_next = (status_error(pps_code, 1'b0) != `NEL_ERR_NONE) ? S_FAIL : S_RD_PPS;
        end else if (ts_start) begin
          dividend_next = ts_addr_rs;
          quot_next     = 18'd0;
          rem_next      = 10'd0;
          div_cnt_next  = 5'd0;
          state_next    = S_TS_DIV;
        end
      end

      // Read the PPS words, then the SPS field word
      S_RD_PPS: begin
        pps_ram_en = (rd_reg < 3'd4);
        rd_next    = rd_reg + 3'd1;
        case (rd_reg)
          3'd1: pps_next = pps_ram_rdata;
          3'd2: sizes_next[127:0] = pps_ram_rdata;
          3'd3: sizes_next[255:128] = pps_ram_rdata;
          3'd4: sizes_next[383:256] = pps_ram_rdata;
          default: ;
        endcase
        if (rd_reg == 3'd4) begin
          state_next = S_SPS_CHECK;
        end
      end
      S_SPS_CHECK: begin
        err_next   = status_error(sps_code, 1'b1);
        state_next = (status_error(sps_code, 1'b1) != `NEL_ERR_NONE) ? S_FAIL : S_RD_SPS;
      end
      S_RD_SPS: begin
        sps_ram_en = 1'b1;
        state_next = S_SPS_WAIT;
      end
      S_SPS_WAIT: begin
        sps_next   = sps_ram_rdata;
        state_next = S_GEOM;
      end

      // Picture size in CTBs
      S_GEOM: begin
        w_next     = w_ctbs[COL_W-1:0];
        h_next     = h_ctbs[ROW_W-1:0];
        state_next = S_SIZE;
      end
      S_SIZE: begin
        mul_a      = w_reg;
        mul_b      = {1'b0, h_reg};
        state_next = S_SIZE_WAIT;
      end
      S_SIZE_WAIT: begin
        size_next  = prod_reg;
        state_next = S_COL_DIV;
        col_next   = {(NCOL * COL_W) {1'b0}};
        row_next   = {(NROW * ROW_W) {1'b0}};
        idx_next   = 5'd0;
        if (!tiles) begin
          col_next[COL_W+:COL_W] = w_reg;
          row_next[ROW_W+:ROW_W] = h_reg;
          state_next     = S_LIMIT;
        end else if ({5'd0, cols_m1} >= w_reg || {4'd0, rows_m1} >= h_reg) begin
          err_next   = `NEL_ERR_HDR_PARAM;
          state_next = S_FAIL;
        end else if (pps_reg[`PPSF_UNIFORM]) begin
          dividend_next = {8'd0, w_reg};
          quot_next     = 18'd0;
          rem_next      = 10'd0;
          div_cnt_next  = 5'd0;
        end else begin
          state_next = S_COL_STEP;
        end
      end

      // Divide the picture width or height by the tile count
      S_COL_DIV, S_ROW_DIV, S_TS_DIV: begin
        rem_next      = rem_sub[9:0];
        quot_next     = {quot_reg[16:0], rem_ge};
        dividend_next = {dividend_reg[16:0], 1'b0};
        div_cnt_next  = div_cnt_reg + 5'd1;
        if (div_cnt_reg == 5'd17) begin
          step_q_next = {quot_reg[COL_W-2:0], rem_ge};
          step_r_next = rem_sub[9:0];
          acc_q_next  = {COL_W{1'b0}};
          acc_r_next  = 10'd0;
          idx_next    = 5'd0;
          if (state_reg == S_TS_DIV) begin
            tb_y_next  = {quot_reg[7:0], rem_ge};
            tb_x_next  = rem_sub[COL_W-1:0];
            state_next = S_TS_FIND;
          end else begin
            state_next = (state_reg == S_COL_DIV) ? S_COL_STEP : S_ROW_STEP;
          end
        end
      end

      // Fill colBd and rowBd one entry per cycle
      S_COL_STEP: begin
        idx_next = idx_reg + 5'd1;
        if (pps_reg[`PPSF_UNIFORM]) begin
          acc_q_next = acc_q_sum;
          acc_r_next = acc_r_new;
          col_next[COL_W*(idx_reg+5'd1)+:COL_W] = acc_q_sum;
        end else begin
          col_next[COL_W*(idx_reg+5'd1)+:COL_W] = col_explicit[COL_W-1:0];
          // Check coded widths only, since the last column takes the rest
          if ((idx_reg != cols_m1) && (col_explicit >= {1'b0, w_reg})) begin
            err_next   = `NEL_ERR_HDR_PARAM;
            state_next = S_FAIL;
          end
        end
        if (idx_reg == cols_m1) begin
          col_next[COL_W*(idx_reg+5'd1)+:COL_W] = w_reg;
          idx_next = 5'd0;
          if (pps_reg[`PPSF_UNIFORM]) begin
            dividend_next = {9'd0, h_reg};
            quot_next     = 18'd0;
            rem_next      = 10'd0;
            div_cnt_next  = 5'd0;
            state_next    = S_ROW_DIV;
          end else begin
            state_next = S_ROW_STEP;
          end
        end
      end
      S_ROW_STEP: begin
        idx_next = idx_reg + 5'd1;
        if (pps_reg[`PPSF_UNIFORM]) begin
          acc_q_next = acc_q_sum;
          acc_r_next = acc_r_new;
          row_next[ROW_W*(idx_reg+5'd1)+:ROW_W] = acc_q_sum[ROW_W-1:0];
        end else begin
          row_next[ROW_W*(idx_reg+5'd1)+:ROW_W] = row_explicit[ROW_W-1:0];
          if ((idx_reg != rows_m1) && (row_explicit >= {1'b0, h_reg})) begin
            err_next   = `NEL_ERR_HDR_PARAM;
            state_next = S_FAIL;
          end
        end
        if (idx_reg == rows_m1) begin
          row_next[ROW_W*(idx_reg+5'd1)+:ROW_W] = h_reg;
          state_next = S_LIMIT;
        end
      end

      // Largest entry point count of a slice segment
      S_LIMIT: begin
        mul_a = sync ? {1'b0, h_reg} : {5'd0, rows_m1} + 10'd1;
        mul_b = {5'd0, cols_m1} + 10'd1;
        state_next = S_DONE;
      end
      S_DONE: begin
        limit_next = (tiles || sync) ? (prod_reg[12:0] - 13'd1) : 13'd0;
        bits_next  = size_bits;
        done       = 1'b1;
        state_next = S_IDLE;
      end
      S_FAIL: begin
        done       = 1'b1;
        state_next = S_IDLE;
      end

      // Tile-scan address of a raster CTB address
      S_TS_FIND: begin
        tile_x_next = find_x;
        tile_y_next = find_y;
        state_next  = S_TS_MUL0;
      end
      S_TS_MUL0: begin
        mul_a      = {1'b0, row_lo};
        mul_b      = w_reg;
        state_next = S_TS_MUL1;
      end
      S_TS_MUL1: begin
        mul_a      = col_lo;
        mul_b      = {1'b0, row_hi - row_lo};
        ts_next    = prod_reg + {8'd0, tb_x_reg} - {8'd0, col_lo};
        state_next = S_TS_MUL2;
      end
      S_TS_MUL2: begin
        mul_a      = {1'b0, tb_y_reg - row_lo};
        mul_b      = col_hi - col_lo;
        ts_next    = ts_reg + prod_reg;
        state_next = S_TS_SUM;
      end
      S_TS_SUM: begin
        ts_next    = ts_reg + prod_reg;
        state_next = S_TS_OUT;
      end
      S_TS_OUT: begin
        ts_done    = 1'b1;
        state_next = S_IDLE;
      end
      default: state_next = S_IDLE;
    endcase

    // POC derivation and state; a picture starts with none
    if (start) begin
      poc_next     = 32'd0;
      no_rasl_next = 1'b0;
    end
    if (poc_start) begin
      poc_next     = msb | lsb;
      no_rasl_next = irap && new_no_rasl;
      tid0_next    = (poc_tid == 3'd0) && !radl_rasl && !sub_layer_nonref;
    end
    if (poc_commit) begin
      first_next = 1'b0;
      if (tid0_reg) begin
        prev_poc_next = poc_reg;
      end
    end
    if (poc_reset) begin
      first_next = 1'b1;
    end
  end

  // Keep the low bits; every product here is below PicSizeInCtbsY
  // verilator lint_off UNUSEDSIGNAL
  wire [2*COL_W-1:0] product = mul_a * mul_b;
  // verilator lint_on UNUSEDSIGNAL
  always @(posedge clk) begin
    prod_reg <= product[17:0];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg    <= S_IDLE;
      sps_reg      <= 128'd0;
      pps_reg      <= 128'd0;
      sizes_reg    <= 384'd0;
      pps_id_reg   <= 6'd0;
      rd_reg       <= 3'd0;
      err_reg      <= 8'd0;
      w_reg        <= {COL_W{1'b0}};
      h_reg        <= {ROW_W{1'b0}};
      size_reg     <= 18'd0;
      bits_reg     <= 5'd0;
      limit_reg    <= 13'd0;
      col_reg      <= {(NCOL * COL_W) {1'b0}};
      row_reg      <= {(NROW * ROW_W) {1'b0}};
      idx_reg      <= 5'd0;
      quot_reg     <= 18'd0;
      rem_reg      <= 10'd0;
      dividend_reg <= 18'd0;
      div_cnt_reg  <= 5'd0;
      step_q_reg   <= {COL_W{1'b0}};
      step_r_reg   <= 10'd0;
      acc_q_reg    <= {COL_W{1'b0}};
      acc_r_reg    <= 10'd0;
      tb_x_reg     <= {COL_W{1'b0}};
      tb_y_reg     <= {ROW_W{1'b0}};
      tile_x_reg   <= 5'd0;
      tile_y_reg   <= 5'd0;
      ts_reg       <= 18'd0;
      poc_reg      <= 32'd0;
      no_rasl_reg  <= 1'b0;
      prev_poc_reg <= 32'd0;
      first_reg    <= 1'b1;
      tid0_reg     <= 1'b0;
    end else begin
      state_reg    <= state_next;
      sps_reg      <= sps_next;
      pps_reg      <= pps_next;
      sizes_reg    <= sizes_next;
      pps_id_reg   <= pps_id_next;
      rd_reg       <= rd_next;
      err_reg      <= err_next;
      w_reg        <= w_next;
      h_reg        <= h_next;
      size_reg     <= size_next;
      bits_reg     <= bits_next;
      limit_reg    <= limit_next;
      col_reg      <= col_next;
      row_reg      <= row_next;
      idx_reg      <= idx_next;
      quot_reg     <= quot_next;
      rem_reg      <= rem_next;
      dividend_reg <= dividend_next;
      div_cnt_reg  <= div_cnt_next;
      step_q_reg   <= step_q_next;
      step_r_reg   <= step_r_next;
      acc_q_reg    <= acc_q_next;
      acc_r_reg    <= acc_r_next;
      tb_x_reg     <= tb_x_next;
      tb_y_reg     <= tb_y_next;
      tile_x_reg   <= tile_x_next;
      tile_y_reg   <= tile_y_next;
      ts_reg       <= ts_next;
      poc_reg      <= poc_next;
      no_rasl_reg  <= no_rasl_next;
      prev_poc_reg <= prev_poc_next;
      first_reg    <= first_next;
      tid0_reg     <= tid0_next;
    end
  end

endmodule
