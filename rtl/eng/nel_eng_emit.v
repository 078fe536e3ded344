// Engine record emission and completion
`include "nel_defs.vh"

module nel_eng_emit #(
    parameter AXI_ADDR_WIDTH = 40
) (
    input  wire                      clk,
    input  wire                      rst_n,
    // Records of the syntax units
    input  wire                      own_rec_valid,
    input  wire [               1:0] own_rec_kind,
    input  wire [              63:0] own_rec_data,
    input  wire                      own_rec_last,
    output wire                      rec_afull,
    // Records of the sequencer
    input  wire                      item_valid,
    output wire                      item_ready,
    input  wire [               1:0] item_kind,
    input  wire [              63:0] item_data,
    input  wire                      item_last,
    // Record boundaries seen at the FIFO input
    input  wire                      seg_begin,
    output wire                      in_record,
    output wire [              17:0] last_ctu,
    output wire                      last_end_valid,
    output wire [              17:0] last_end,
    output wire [              17:0] ends_in,
    // Picture opened and its completion
    input  wire [               4:0] cur_slot,
    input  wire [AXI_ADDR_WIDTH-1:0] cur_base,
    input  wire [              31:0] cur_size,
    input  wire [              31:0] cur_hdr_len,
    input  wire [               7:0] pic_err,
    input  wire [              31:0] pic_err_ctu,
    input  wire [              31:0] pic_bins,
    input  wire [              31:0] pic_cycles,
    output wire                      open_busy,
    output wire                      eng_done_valid,
    output wire [               4:0] eng_done_slot,
    output wire [               7:0] eng_done_error,
    output wire [              31:0] eng_done_err_ctu,
    output wire [              31:0] eng_done_bins,
    output wire [              31:0] eng_done_cycles,
    // Record source toward the writer
    output wire                      rs_valid,
    input  wire                      rs_ready,
    output wire [               1:0] rs_kind,
    output wire [              63:0] rs_data,
    output wire                      rs_last,
    output wire [AXI_ADDR_WIDTH-1:0] rs_base,
    output wire [              31:0] rs_size,
    output wire [              31:0] rs_offset
);

  localparam AW = AXI_ADDR_WIDTH;
  localparam [17:0] NO_CTU = 18'h3FFFF;
  localparam FIFO_WIDTH = 67;

  // Record boundaries
  reg in_record_reg;
  reg in_record_next;
  reg [7:0] rec_type_reg;
  reg [7:0] rec_type_next;
  reg [17:0] rec_addr_reg;
  reg [17:0] rec_addr_next;
  reg [17:0] last_ctu_reg;
  reg [17:0] last_ctu_next;
  reg last_end_valid_reg;
  reg last_end_valid_next;
  reg [17:0] last_end_reg;
  reg [17:0] last_end_next;
  reg [17:0] ends_in_reg;
  reg [17:0] ends_in_next;

  // Record FIFO, written by the syntax units first
  wire fifo_s_ready;
  wire fifo_m_valid;
  wire [FIFO_WIDTH-1:0] fifo_m_data;
  wire fifo_afull;
  wire item_room = !own_rec_valid && fifo_s_ready;
  wire item_taken = item_valid && item_room;
  wire fifo_push = own_rec_valid || item_valid;
  wire [FIFO_WIDTH-1:0] fifo_s_data = own_rec_valid ? {own_rec_kind, own_rec_last, own_rec_data} :
      {item_kind, item_last, item_data};
  wire in_word = own_rec_valid || item_taken;
  wire [1:0] in_kind = fifo_s_data[66:65];
  wire in_last = fifo_s_data[64];
  wire [7:0] in_type = in_record_reg ? rec_type_reg : fifo_s_data[7:0];
  wire [17:0] in_addr = in_record_reg ? rec_addr_reg : fifo_s_data[37:20];
  wire close_out = fifo_m_valid && rs_ready && (fifo_m_data[66:65] == `NEL_RK_CLOSE);

  nel_fifo #(
      .WIDTH     (FIFO_WIDTH),
      .DEPTH     (64),
      .AFULL_FREE(8)
  ) u_rec_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(fifo_push),
      .s_ready(fifo_s_ready),
      .s_data (fifo_s_data),
      .m_valid(fifo_m_valid),
      .m_ready(rs_ready),
      .m_data (fifo_m_data),
      .level  (),
      .afull  (fifo_afull)
  );

  // Picture open toward the writer, and its completion
  reg open_busy_reg;
  reg open_busy_next;
  reg [AW-1:0] open_base_reg;
  reg [AW-1:0] open_base_next;
  reg [31:0] open_size_reg;
  reg [31:0] open_size_next;
  reg [31:0] open_offset_reg;
  reg [31:0] open_offset_next;
  reg [4:0] done_slot_reg;
  reg [4:0] done_slot_next;
  reg [7:0] done_error_reg;
  reg [7:0] done_error_next;
  reg [31:0] done_ctu_reg;
  reg [31:0] done_ctu_next;
  reg [31:0] done_bins_reg;
  reg [31:0] done_bins_next;
  reg [31:0] done_cycles_reg;
  reg [31:0] done_cycles_next;
  reg done_pulse_reg;
  reg done_pulse_next;

  always @* begin
    in_record_next = in_record_reg;
    rec_type_next = rec_type_reg;
    rec_addr_next = rec_addr_reg;
    last_ctu_next = last_ctu_reg;
    last_end_valid_next = last_end_valid_reg;
    last_end_next = last_end_reg;
    ends_in_next = ends_in_reg;
    open_busy_next = open_busy_reg;
    open_base_next = open_base_reg;
    open_size_next = open_size_reg;
    open_offset_next = open_offset_reg;
    done_slot_next = done_slot_reg;
    done_error_next = done_error_reg;
    done_ctu_next = done_ctu_reg;
    done_bins_next = done_bins_reg;
    done_cycles_next = done_cycles_reg;
    done_pulse_next = 1'b0;

    // Clear the segment's tracking at its start
    if (seg_begin) begin
      ends_in_next = 18'd0;
      last_ctu_next = NO_CTU;
      last_end_valid_next = 1'b0;
    end

    // Track record boundaries at the FIFO input
    if (in_word) begin
      if (in_kind == `NEL_RK_WORD) begin
        if (!in_record_reg) begin
          rec_type_next = fifo_s_data[7:0];
          rec_addr_next = fifo_s_data[37:20];
        end
        in_record_next = !in_last;
        if (in_last) begin
          if (in_type == `NEL_REC_CTU) begin
            last_ctu_next = in_addr;
          end
          if (in_type == `NEL_REC_CTU_END) begin
            if (own_rec_valid) ends_in_next = ends_in_next + 1'b1;
            last_end_valid_next = 1'b1;
            last_end_next = in_addr;
          end
        end
      end else if (in_kind == `NEL_RK_DROP) begin
        in_record_next = 1'b0;
      end
    end

    // Open the picture, and close it with its completion fields
    if (item_taken && (item_kind == `NEL_RK_OPEN)) begin
      open_busy_next   = 1'b1;
      open_base_next   = cur_base;
      open_size_next   = cur_size;
      open_offset_next = cur_hdr_len;
    end
    if (item_taken && (item_kind == `NEL_RK_CLOSE)) begin
      done_slot_next = cur_slot;
      done_error_next = pic_err;
      done_ctu_next = pic_err_ctu;
      done_bins_next = pic_bins;
      // Count the CLOSE cycle too, since the busy counter counts it and the count does not yet
      done_cycles_next = pic_cycles + 32'd1;
    end

    // Report the picture when its CLOSE leaves for the writer
    if (close_out) begin
      done_pulse_next = 1'b1;
      open_busy_next  = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      in_record_reg <= 1'b0;
      last_end_valid_reg <= 1'b0;
      ends_in_reg <= 18'd0;
      open_busy_reg <= 1'b0;
      done_pulse_reg <= 1'b0;
    end else begin
      in_record_reg <= in_record_next;
      last_end_valid_reg <= last_end_valid_next;
      ends_in_reg <= ends_in_next;
      open_busy_reg <= open_busy_next;
      done_pulse_reg <= done_pulse_next;
    end
  end

  always @(posedge clk) begin
    rec_type_reg <= rec_type_next;
    rec_addr_reg <= rec_addr_next;
    last_ctu_reg <= last_ctu_next;
    last_end_reg <= last_end_next;
    open_base_reg <= open_base_next;
    open_size_reg <= open_size_next;
    open_offset_reg <= open_offset_next;
    done_slot_reg <= done_slot_next;
    done_error_reg <= done_error_next;
    done_ctu_reg <= done_ctu_next;
    done_bins_reg <= done_bins_next;
    done_cycles_reg <= done_cycles_next;
  end

  // Ports
  assign rec_afull = fifo_afull;
  assign item_ready = item_room;
  assign in_record = in_record_reg;
  assign last_ctu = last_ctu_reg;
  assign last_end_valid = last_end_valid_reg;
  assign last_end = last_end_reg;
  assign ends_in = ends_in_reg;
  assign open_busy = open_busy_reg;
  assign eng_done_valid = done_pulse_reg;
  assign eng_done_slot = done_slot_reg;
  assign eng_done_error = done_error_reg;
  assign eng_done_err_ctu = done_ctu_reg;
  assign eng_done_bins = done_bins_reg;
  assign eng_done_cycles = done_cycles_reg;
  assign rs_valid = fifo_m_valid;
  assign rs_kind = fifo_m_data[66:65];
  assign rs_last = fifo_m_data[64];
  assign rs_data = fifo_m_data[63:0];
  assign rs_base = open_base_reg;
  assign rs_size = open_size_reg;
  assign rs_offset = open_offset_reg;

endmodule
