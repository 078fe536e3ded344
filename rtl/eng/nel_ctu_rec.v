// CTU record word queue
`include "nel_defs.vh"

module nel_ctu_rec #(
    parameter DEPTH = 8
) (
    input  wire            clk,
    input  wire            rst_n,
    input  wire            abort,
    input  wire [     2:0] push_n,
    input  wire [4*65-1:0] push_data,
    input  wire [4*65-1:0] push_late,
    output wire [     3:0] count,
    output wire            busy,
    input  wire            rec_afull,
    input  wire            hand_send,
    output wire            rec_valid,
    output wire [     1:0] rec_kind,
    output wire [    63:0] rec_data,
    output wire            rec_last
);

  localparam PTR_W = 3;
  localparam WORD_W = 65;

  reg [WORD_W-1:0] mem_reg[0:DEPTH-1];
  reg [PTR_W-1:0] wr_ptr_reg;
  reg [PTR_W-1:0] wr_ptr_next;
  reg [PTR_W-1:0] rd_ptr_reg;
  reg [PTR_W-1:0] rd_ptr_next;
  reg [3:0] count_reg;
  reg [3:0] count_next;
  reg in_record_reg;
  reg in_record_next;
  reg [3:0] open_reg;
  reg [3:0] open_next;

  // Words pushed at the previous edge, written one cycle late, so that the bin in S2 reaches only
  // the pointers and the count
  reg [2:0] stage_n_reg;
  reg [PTR_W-1:0] stage_ptr_reg;
  reg [4*WORD_W-1:0] stage_data_reg;

  // Take the head from the staged words until they are written. The fields that the bin decodes
  // arrive one cycle after the push, on push_late.
  wire [4*WORD_W-1:0] stage_words = stage_data_reg | push_late;
  wire [PTR_W-1:0] stage_offset = rd_ptr_reg - stage_ptr_reg;
  wire stage_hit = stage_offset < stage_n_reg;
  wire [WORD_W-1:0] head = stage_hit ? stage_words[stage_offset[1:0]*WORD_W+:WORD_W] :
      mem_reg[rd_ptr_reg];

  // Start a record only with room downstream. The TU record of a handoff leaves in the first
  // handoff cycle even under rec_afull, because the handoff was selected with rec_afull low and
  // only the word sent in that cycle can have raised it, so the FIFO still has room.
  wire emit = (count_reg != 4'd0) && (in_record_reg || !rec_afull || hand_send);
  assign rec_valid = emit;
  assign rec_kind  = `NEL_RK_WORD;
  assign rec_data  = head[63:0];
  assign rec_last  = head[64];
  assign count     = count_reg;

  // Words of complete records, which come before the words of an unfinished one
  wire [3:0] kept = (count_reg > open_reg) ? count_reg - open_reg : 4'd0;
  assign busy = (kept != 4'd0);

  // Find the words pushed after the last record end of this cycle, so that the late push
  // only selects a constant or the sum with the register
  reg tail_found;
  reg [3:0] tail_words;
  integer w;
  always @(*) begin
    tail_found = 1'b0;
    tail_words = 4'd0;
    for (w = 0; w < 4; w = w + 1) begin
      if ((w < push_n) && push_data[w*WORD_W+64]) begin
        tail_found = 1'b1;
        tail_words = {1'b0, push_n} - 4'd1 - w[3:0];
      end
    end
  end

  // Pointers and count
  always @(*) begin
    wr_ptr_next    = wr_ptr_reg + push_n[PTR_W-1:0];
    rd_ptr_next    = rd_ptr_reg + {{(PTR_W - 1) {1'b0}}, emit};
    count_next     = count_reg + {1'b0, push_n} - {3'b000, emit};
    in_record_next = in_record_reg;
    if (emit) begin
      in_record_next = !head[64];
    end
    if (tail_found) open_next = tail_words;
    else open_next = open_reg + {1'b0, push_n};

    // Keep the complete records at an abort, since their syntax was decoded before the
    // error, and drop the words of an unfinished record and of the abort cycle
    if (abort) begin
      open_next = 4'd0;
      if (kept != 4'd0) begin
        wr_ptr_next = wr_ptr_reg - open_reg[PTR_W-1:0];
        count_next  = kept - {3'b000, emit};
      end else begin
        wr_ptr_next    = {PTR_W{1'b0}};
        rd_ptr_next    = {PTR_W{1'b0}};
        count_next     = 4'd0;
        in_record_next = 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg    <= {PTR_W{1'b0}};
      rd_ptr_reg    <= {PTR_W{1'b0}};
      count_reg     <= 4'd0;
      in_record_reg <= 1'b0;
      open_reg      <= 4'd0;
    end else begin
      wr_ptr_reg    <= wr_ptr_next;
      rd_ptr_reg    <= rd_ptr_next;
      count_reg     <= count_next;
      in_record_reg <= in_record_next;
      open_reg      <= open_next;
    end
  end

  // Word storage, without the words of the abort cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      stage_n_reg <= 3'd0;
    end else begin
      stage_n_reg <= abort ? 3'd0 : push_n;
    end
  end
  always @(posedge clk) begin
    stage_ptr_reg  <= wr_ptr_reg;
    stage_data_reg <= push_data;
  end

  integer i;
  always @(posedge clk) begin
    for (i = 0; i < 4; i = i + 1) begin
      if (i < stage_n_reg) begin
        mem_reg[stage_ptr_reg+i[PTR_W-1:0]] <= stage_words[i*WORD_W+:WORD_W];
      end
    end
  end

endmodule
