// Intra prediction mode derivation
`include "nel_defs.vh"

module nel_ctu_ipm (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        abort,
    input  wire [ 1:0] chroma_format,
    input  wire        cu_start,
    input  wire        dc_fill,
    input  wire [ 3:0] cu_x4,
    input  wire [ 3:0] cu_y4,
    input  wire [ 2:0] cu_log2,
    input  wire        cu_nxn,
    input  wire        left_avail,
    input  wire [ 2:0] pu_ready,
    input  wire [ 3:0] prev_flags,
    input  wire [ 7:0] mpm_idx,
    input  wire [19:0] rem_mode,
    input  wire [ 2:0] chroma_ready,
    input  wire [11:0] chroma_mode,
    output wire [23:0] mode_y,
    output wire [23:0] mode_c,
    output wire        done
);

  localparam ST_IDLE = 2'd0;
  localparam ST_MODE = 2'd1;
  localparam ST_CHROMA = 2'd2;
  localparam ST_DONE = 2'd3;

  localparam [1:0] FORMAT_422 = 2'd2;
  localparam [1:0] FORMAT_444 = 2'd3;

  localparam [5:0] MODE_PLANAR = 6'd0;
  localparam [5:0] MODE_DC = 6'd1;
  localparam [5:0] MODE_HOR = 6'd10;
  localparam [5:0] MODE_VER = 6'd26;
  localparam [5:0] MODE_ANG2 = 6'd2;
  localparam [5:0] MODE_DIAG = 6'd34;

  reg [1:0] state_reg;
  reg [1:0] state_next;
  reg [1:0] pu_reg;
  reg [1:0] pu_next;
  reg [5:0] left_reg[0:15];
  reg [5:0] above_reg[0:15];
  reg [5:0] mode_y_reg[0:3];
  reg [5:0] mode_c_reg[0:3];

  // Partition geometry
  wire [2:0] pu_log2 = cu_nxn ? cu_log2 - 3'd1 : cu_log2;
  wire [4:0] pu_size4 = 5'd1 << (pu_log2 - 3'd2);
  wire [3:0] pu_x4 = cu_x4 + (pu_reg[0] ? pu_size4[3:0] : 4'd0);
  wire [3:0] pu_y4 = cu_y4 + (pu_reg[1] ? pu_size4[3:0] : 4'd0);
  wire [4:0] pu_x4_end = {1'b0, pu_x4} + pu_size4;
  wire [4:0] pu_y4_end = {1'b0, pu_y4} + pu_size4;
  wire [2:0] pu_count = cu_nxn ? 3'd4 : 3'd1;

  // One chroma mode per partition in a 4:4:4 NxN CU
  wire chroma_split = cu_nxn && (chroma_format == FORMAT_444);
  wire [2:0] chroma_count = chroma_split ? 3'd4 : 3'd1;

  // Neighbor modes
  wire [5:0] cand_a = (pu_x4 == 4'd0 && !left_avail) ? MODE_DC : left_reg[pu_y4];
  wire [5:0] cand_b = (pu_y4 == 4'd0) ? MODE_DC : above_reg[pu_x4];

  // Build the candidate list
  reg [5:0] list0;
  reg [5:0] list1;
  reg [5:0] list2;
  reg [5:0] swap;
  reg [5:0] sort0;
  reg [5:0] sort1;
  reg [5:0] sort2;
  always @(*) begin
    if (cand_a == cand_b) begin
      if (cand_a < MODE_ANG2) begin
        list0 = MODE_PLANAR;
        list1 = MODE_DC;
        list2 = MODE_VER;
      end else begin
        list0 = cand_a;
        list1 = MODE_ANG2 + {1'b0, cand_a[4:0] + 5'd29};
        list2 = MODE_ANG2 + {1'b0, cand_a[4:0] - 5'd1};
      end
    end else begin
      list0 = cand_a;
      list1 = cand_b;
      if (cand_a != MODE_PLANAR && cand_b != MODE_PLANAR) begin
        list2 = MODE_PLANAR;
      end else if (cand_a != MODE_DC && cand_b != MODE_DC) begin
        list2 = MODE_DC;
      end else begin
        list2 = MODE_VER;
      end
    end
    swap  = 6'd0;
    sort0 = list0;
    sort1 = list1;
    sort2 = list2;
    if (sort0 > sort1) begin
      swap  = sort0;
      sort0 = sort1;
      sort1 = swap;
    end
    if (sort0 > sort2) begin
      swap  = sort0;
      sort0 = sort2;
      sort2 = swap;
    end
    if (sort1 > sort2) begin
      swap  = sort1;
      sort1 = sort2;
      sort2 = swap;
    end
  end

  // Resolve the partition mode in the cycle its syntax is complete
  wire       pu_prev = prev_flags[pu_reg];
  wire [1:0] pu_mpm = mpm_idx[pu_reg*2+:2];
  wire [4:0] pu_rem = rem_mode[pu_reg*5+:5];
  reg  [5:0] mode_sel;
  always @(*) begin
    if (pu_prev) begin
      mode_sel = (pu_mpm == 2'd0) ? list0 : (pu_mpm == 2'd1) ? list1 : list2;
    end else begin
      mode_sel = {1'b0, pu_rem};
      if (mode_sel >= sort0) begin
        mode_sel = mode_sel + 6'd1;
      end
      if (mode_sel >= sort1) begin
        mode_sel = mode_sel + 6'd1;
      end
      if (mode_sel >= sort2) begin
        mode_sel = mode_sel + 6'd1;
      end
    end
  end

  // Map a chroma mode of a 4:2:2 CU, H.265 Table 8-3. Modes 11 and 14 map to 12 and 17 as in the
  // HM reference software and libx265. Some copies of the table give 11 and 16.
  function [5:0] map_422;
    input [5:0] mode;
    begin
      case (mode)
        6'd0: map_422 = 6'd0;
        6'd1: map_422 = 6'd1;
        6'd2, 6'd3, 6'd4, 6'd5: map_422 = 6'd2;
        6'd6: map_422 = 6'd3;
        6'd7: map_422 = 6'd5;
        6'd8: map_422 = 6'd7;
        6'd9: map_422 = 6'd8;
        6'd10: map_422 = 6'd10;
        6'd11: map_422 = 6'd12;
        6'd12: map_422 = 6'd13;
        6'd13: map_422 = 6'd15;
        6'd14: map_422 = 6'd17;
        6'd15: map_422 = 6'd18;
        6'd16: map_422 = 6'd19;
        6'd17: map_422 = 6'd20;
        6'd18: map_422 = 6'd21;
        6'd19: map_422 = 6'd22;
        6'd20, 6'd21: map_422 = 6'd23;
        6'd22, 6'd23: map_422 = 6'd24;
        6'd24, 6'd25: map_422 = 6'd25;
        6'd26: map_422 = 6'd26;
        6'd27, 6'd28: map_422 = 6'd27;
        6'd29, 6'd30: map_422 = 6'd28;
        6'd31, 6'd32: map_422 = 6'd29;
        6'd33: map_422 = 6'd30;
        default: map_422 = 6'd31;
      endcase
    end
  endfunction

  // Chroma mode of the partition in turn from Table 8-2
  wire [2:0] pu_chroma = chroma_mode[pu_reg*3+:3];
  wire [5:0] pu_luma = chroma_split ? mode_y_reg[pu_reg] : mode_y_reg[0];
  reg  [5:0] chroma_base;
  reg  [5:0] chroma_idc;
  reg  [5:0] chroma_sel;
  always @(*) begin
    case (pu_chroma)
      3'd0: chroma_base = MODE_PLANAR;
      3'd1: chroma_base = MODE_VER;
      3'd2: chroma_base = MODE_HOR;
      default: chroma_base = MODE_DC;
    endcase
    if (pu_chroma == 3'd4) begin
      chroma_idc = pu_luma;
    end else if (chroma_base == pu_luma) begin
      chroma_idc = MODE_DIAG;
    end else begin
      chroma_idc = chroma_base;
    end
    chroma_sel = (chroma_format == FORMAT_422) ? map_422(chroma_idc) : chroma_idc;
  end

  wire mode_fire = (state_reg == ST_MODE) && (pu_ready > {1'b0, pu_reg});
  wire chroma_fire = (state_reg == ST_CHROMA) && (chroma_ready > {1'b0, pu_reg});
  wire chroma_last = {1'b0, pu_reg} + 3'd1 == chroma_count;

  always @(*) begin
    state_next = state_reg;
    pu_next    = pu_reg;
    case (state_reg)
      ST_MODE: begin
        if (mode_fire) begin
          if ({1'b0, pu_reg} + 3'd1 == pu_count) begin
            state_next = ST_CHROMA;
            pu_next    = 2'd0;
          end else begin
            pu_next = pu_reg + 2'd1;
          end
        end
      end
      ST_CHROMA: begin
        if (chroma_fire) begin
          if (chroma_last) begin
            state_next = ST_DONE;
          end else begin
            pu_next = pu_reg + 2'd1;
          end
        end
      end
      default: ;
    endcase
    if (cu_start) begin
      state_next = ST_MODE;
      pu_next    = 2'd0;
    end
    if (abort) begin
      state_next = ST_IDLE;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
      pu_reg    <= 2'd0;
    end else begin
      state_reg <= state_next;
      pu_reg    <= pu_next;
    end
  end

  // Mode fill of an inter or PCM coding unit, one cycle after its flag
  reg fill_reg;

  // Candidate and result registers
  integer i;
  always @(posedge clk) begin
    if (mode_fire) begin
      mode_y_reg[pu_reg] <= mode_sel;
      if (!cu_nxn) begin
        for (i = 1; i < 4; i = i + 1) begin
          mode_y_reg[i] <= mode_sel;
        end
      end
    end
    if (chroma_fire) begin
      mode_c_reg[pu_reg] <= chroma_sel;
      if (!chroma_split) begin
        for (i = 1; i < 4; i = i + 1) begin
          mode_c_reg[i] <= chroma_sel;
        end
      end
    end
    if (fill_reg) begin
      for (i = 0; i < 4; i = i + 1) begin
        mode_y_reg[i] <= 6'd0;
        mode_c_reg[i] <= 6'd0;
      end
    end
  end

  // Take the position of the filled unit at its flag, because the next unit can be decided at
  // the same edge
  reg [3:0] fill_x4_reg;
  reg [3:0] fill_y4_reg;
  reg [2:0] fill_log2_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      fill_reg <= 1'b0;
    end else begin
      fill_reg <= dc_fill;
    end
  end
  always @(posedge clk) begin
    fill_x4_reg   <= cu_x4;
    fill_y4_reg   <= cu_y4;
    fill_log2_reg <= cu_log2;
  end
  wire [4:0] fill_size4 = 5'd1 << (fill_log2_reg - 3'd2);
  wire [4:0] fill_x4_end = {1'b0, fill_x4_reg} + fill_size4;
  wire [4:0] fill_y4_end = {1'b0, fill_y4_reg} + fill_size4;

  // Mode storage at the right and bottom edges
  always @(posedge clk) begin
    for (i = 0; i < 16; i = i + 1) begin
      if (!rst_n) begin
        left_reg[i]  <= MODE_DC;
        above_reg[i] <= MODE_DC;
      end else begin
        if (mode_fire && (i[3:0] >= pu_y4) && (i[4:0] < pu_y4_end)) begin
          left_reg[i] <= mode_sel;
        end else if (fill_reg && (i[3:0] >= fill_y4_reg) && (i[4:0] < fill_y4_end)) begin
          left_reg[i] <= MODE_DC;
        end
        if (mode_fire && (i[3:0] >= pu_x4) && (i[4:0] < pu_x4_end)) begin
          above_reg[i] <= mode_sel;
        end else if (fill_reg && (i[3:0] >= fill_x4_reg) && (i[4:0] < fill_x4_end)) begin
          above_reg[i] <= MODE_DC;
        end
      end
    end
  end

  assign mode_y = {mode_y_reg[3], mode_y_reg[2], mode_y_reg[1], mode_y_reg[0]};

  // Give the chroma mode of the partition in turn in the cycle its syntax is complete
  genvar p;
  generate
    for (p = 0; p < 4; p = p + 1) begin : g_mode_c
      localparam [1:0] PART = p;
      wire bypass = (state_reg == ST_CHROMA) && (!chroma_split || (pu_reg == PART));
      assign mode_c[p*6+:6] = bypass ? chroma_sel : mode_c_reg[p];
    end
  endgenerate
  assign done = (state_reg == ST_DONE) || (chroma_fire && chroma_last);

endmodule
