// Job scheduler
`include "nel_defs.vh"

module nel_sched #(
    parameter NUM_ENGINES    = 4,
    parameter AXI_ADDR_WIDTH = 40
) (
    input wire clk,
    input wire rst_n,

    // Command queue head
    input  wire                      cmd_valid,
    output wire                      cmd_ready,
    input  wire [AXI_ADDR_WIDTH-1:0] cmd_bs_addr,
    input  wire [              31:0] cmd_bs_len,
    input  wire [AXI_ADDR_WIDTH-1:0] cmd_rec_addr,
    input  wire [              31:0] cmd_rec_size,
    input  wire [              15:0] cmd_tag,
    input  wire [               4:0] cmd_slot,

    // Completion write
    output wire        cpl_valid,
    output wire [ 4:0] cpl_slot,
    output wire [ 7:0] cpl_error,
    output wire [31:0] cpl_err_ctu,
    output wire [ 3:0] cpl_engine,
    output wire [31:0] cpl_bytes,
    output wire [31:0] cpl_bins,
    output wire [31:0] cpl_cycles,
    output wire [31:0] cpl_rec_bytes,

    // Header path job
    output wire                      job_valid,
    input  wire                      job_ready,
    output wire [AXI_ADDR_WIDTH-1:0] job_bs_addr,
    output wire [              31:0] job_bs_len,
    output wire [AXI_ADDR_WIDTH-1:0] job_rec_addr,
    output wire [              31:0] job_rec_size,
    output wire [               4:0] job_slot,

    // Header path report
    input wire        hdr_done_valid,
    input wire [ 4:0] hdr_done_slot,
    input wire [ 7:0] hdr_done_error,
    input wire [31:0] hdr_done_bytes,
    input wire [31:0] hdr_done_hdr_len,
    input wire [ 9:0] hdr_done_seg_count,

    // Dispatch
    output wire [   NUM_ENGINES-1:0] disp_valid,
    input  wire [   NUM_ENGINES-1:0] disp_ready,
    output wire [               4:0] disp_slot,
    output wire [AXI_ADDR_WIDTH-1:0] disp_rec_addr,
    output wire [              31:0] disp_rec_size,
    output wire [              31:0] disp_hdr_len,
    output wire [               9:0] disp_seg_count,

    // Engine reports
    input wire [   NUM_ENGINES-1:0] eng_done_valid,
    input wire [ 5*NUM_ENGINES-1:0] eng_done_slot,
    input wire [ 8*NUM_ENGINES-1:0] eng_done_error,
    input wire [32*NUM_ENGINES-1:0] eng_done_err_ctu,
    input wire [32*NUM_ENGINES-1:0] eng_done_bins,
    input wire [32*NUM_ENGINES-1:0] eng_done_cycles,

    // Writer reports, source 0 the header path
    input wire [   NUM_ENGINES:0] out_done_valid,
    input wire [32*NUM_ENGINES+31:0] out_done_bytes,
    input wire [ 8*NUM_ENGINES+7:0] out_done_error
);

  localparam READY_DEPTH = 4;
  localparam READY_PTR_WIDTH = 2;
  localparam ENG_DEPTH = 4;
  localparam ENG_PTR_WIDTH = 2;
  localparam NO_ENGINE = 4'd15;
  localparam [31:0] NO_CTU = 32'hFFFF_FFFF;

  // Job register toward the header path
  reg job_valid_reg;
  reg job_valid_next;
  reg [AXI_ADDR_WIDTH-1:0] job_bs_addr_reg;
  reg [31:0] job_bs_len_reg;
  reg [AXI_ADDR_WIDTH-1:0] job_rec_addr_reg;
  reg [31:0] job_rec_size_reg;
  reg [4:0] job_slot_reg;

  // Ready-picture queue pointers, one extra wrap bit
  reg [READY_PTR_WIDTH:0] ready_alloc_reg;
  reg [READY_PTR_WIDTH:0] ready_alloc_next;
  reg [READY_PTR_WIDTH:0] ready_hdr_reg;
  reg [READY_PTR_WIDTH:0] ready_hdr_next;
  reg [READY_PTR_WIDTH:0] ready_out_reg;
  reg [READY_PTR_WIDTH:0] ready_out_next;
  reg [READY_PTR_WIDTH:0] ready_head_reg;
  reg [READY_PTR_WIDTH:0] ready_head_next;

  // Ready-picture queue entries
  reg [4:0] ready_slot_mem[0:READY_DEPTH-1];
  reg [AXI_ADDR_WIDTH-1:0] ready_rec_addr_mem[0:READY_DEPTH-1];
  reg [31:0] ready_rec_size_mem[0:READY_DEPTH-1];
  reg [31:0] ready_hdr_len_mem[0:READY_DEPTH-1];
  reg [9:0] ready_seg_count_mem[0:READY_DEPTH-1];
  reg [7:0] ready_hdr_error_mem[0:READY_DEPTH-1];
  reg [31:0] ready_bytes_mem[0:READY_DEPTH-1];
  reg [31:0] ready_rec_bytes_mem[0:READY_DEPTH-1];
  reg [7:0] ready_out_error_mem[0:READY_DEPTH-1];

  // Dispatch register
  reg [NUM_ENGINES-1:0] disp_valid_reg;
  reg [NUM_ENGINES-1:0] disp_valid_next;
  reg [4:0] disp_slot_reg;
  reg [AXI_ADDR_WIDTH-1:0] disp_rec_addr_reg;
  reg [31:0] disp_rec_size_reg;
  reg [31:0] disp_hdr_len_reg;
  reg [9:0] disp_seg_count_reg;
  reg [31:0] disp_bytes_reg;
  reg [31:0] disp_rec_bytes_reg;

  // Completion register
  reg cpl_valid_reg;
  reg cpl_valid_next;
  reg [4:0] cpl_slot_reg;
  reg [4:0] cpl_slot_next;
  reg [7:0] cpl_error_reg;
  reg [7:0] cpl_error_next;
  reg [31:0] cpl_err_ctu_reg;
  reg [31:0] cpl_err_ctu_next;
  reg [3:0] cpl_engine_reg;
  reg [3:0] cpl_engine_next;
  reg [31:0] cpl_bytes_reg;
  reg [31:0] cpl_bytes_next;
  reg [31:0] cpl_bins_reg;
  reg [31:0] cpl_bins_next;
  reg [31:0] cpl_cycles_reg;
  reg [31:0] cpl_cycles_next;
  reg [31:0] cpl_rec_bytes_reg;
  reg [31:0] cpl_rec_bytes_next;

  // Per-engine in-flight queue views
  wire [NUM_ENGINES-1:0] eng_room;
  wire [NUM_ENGINES-1:0] eng_cpl_ready;
  wire [5*NUM_ENGINES-1:0] eng_cpl_slot;
  wire [8*NUM_ENGINES-1:0] eng_cpl_error;
  wire [32*NUM_ENGINES-1:0] eng_cpl_err_ctu;
  wire [32*NUM_ENGINES-1:0] eng_cpl_bytes;
  wire [32*NUM_ENGINES-1:0] eng_cpl_bins;
  wire [32*NUM_ENGINES-1:0] eng_cpl_cycles;
  wire [32*NUM_ENGINES-1:0] eng_cpl_rec_bytes;
  reg [NUM_ENGINES-1:0] eng_pop;

  // Take a job when the header register and a queue entry are free
  wire [READY_PTR_WIDTH:0] ready_count = ready_alloc_reg - ready_head_reg;
  wire ready_full = ready_count[READY_PTR_WIDTH];
  wire take = cmd_valid & cmd_ready;
  wire job_fire = job_valid_reg & job_ready;

  assign cmd_ready = ~job_valid_reg & ~ready_full;

  // Examine the queue head
  wire [READY_PTR_WIDTH-1:0] head_index = ready_head_reg[READY_PTR_WIDTH-1:0];
  wire head_present = (ready_head_reg != ready_hdr_reg) & (ready_head_reg != ready_out_reg);
  wire head_failed = (ready_hdr_error_mem[head_index] != 8'd0)
      | (ready_out_error_mem[head_index] != 8'd0);
  wire head_dispatchable = head_present & ~head_failed;
  wire head_undispatched = head_present & head_failed;

  // Pick the lowest idle engine with room, else the lowest free one
  wire [NUM_ENGINES-1:0] eng_idle;
  wire [NUM_ENGINES-1:0] eng_free = disp_ready & eng_room;
  wire [NUM_ENGINES-1:0] eng_idle_free = eng_free & eng_idle;
  wire any_idle_free = (eng_idle_free != {NUM_ENGINES{1'b0}});
  wire [NUM_ENGINES-1:0] eng_cand = any_idle_free ? eng_idle_free : eng_free;
  wire [NUM_ENGINES-1:0] eng_pick = eng_cand & ~(eng_cand -{{(NUM_ENGINES - 1) {1'b0}}, 1'b1});
  wire disp_empty = (disp_valid_reg == {NUM_ENGINES{1'b0}});
  wire disp_load = head_dispatchable & disp_empty & (eng_free != {NUM_ENGINES{1'b0}});
  wire [NUM_ENGINES-1:0] disp_fire = disp_valid_reg & disp_ready;

  // Choose one completion per cycle, engines first
  reg undispatched_pop;
  integer i;

  always @* begin
    cpl_valid_next = 1'b0;
    cpl_slot_next = 5'd0;
    cpl_error_next = 8'd0;
    cpl_err_ctu_next = NO_CTU;
    cpl_engine_next = NO_ENGINE;
    cpl_bytes_next = 32'd0;
    cpl_bins_next = 32'd0;
    cpl_cycles_next = 32'd0;
    cpl_rec_bytes_next = 32'd0;
    eng_pop = {NUM_ENGINES{1'b0}};
    undispatched_pop = 1'b0;

    for (i = NUM_ENGINES - 1; i >= 0; i = i - 1) begin
      if (eng_cpl_ready[i]) begin
        eng_pop = {NUM_ENGINES{1'b0}};
        eng_pop[i] = 1'b1;
        cpl_valid_next = 1'b1;
        cpl_slot_next = eng_cpl_slot[5*i+:5];
        cpl_error_next = eng_cpl_error[8*i+:8];
        cpl_err_ctu_next = eng_cpl_err_ctu[32*i+:32];
        cpl_engine_next = i[3:0];
        cpl_bytes_next = eng_cpl_bytes[32*i+:32];
        cpl_bins_next = eng_cpl_bins[32*i+:32];
        cpl_cycles_next = eng_cpl_cycles[32*i+:32];
        cpl_rec_bytes_next = eng_cpl_rec_bytes[32*i+:32];
      end
    end

    if (!cpl_valid_next && head_undispatched) begin
      undispatched_pop = 1'b1;
      cpl_valid_next = 1'b1;
      cpl_slot_next = ready_slot_mem[head_index];
      if (ready_hdr_error_mem[head_index] != 8'd0) begin
        cpl_error_next = ready_hdr_error_mem[head_index];
      end else begin
        cpl_error_next = ready_out_error_mem[head_index];
      end
      cpl_bytes_next = ready_bytes_mem[head_index];
      cpl_rec_bytes_next = ready_rec_bytes_mem[head_index];
    end
  end

  // Ready-picture queue pointers
  always @* begin
    ready_alloc_next = ready_alloc_reg + {{READY_PTR_WIDTH{1'b0}}, take};
    ready_hdr_next   = ready_hdr_reg + {{READY_PTR_WIDTH{1'b0}}, hdr_done_valid};
    ready_out_next   = ready_out_reg + {{READY_PTR_WIDTH{1'b0}}, out_done_valid[0]};
    ready_head_next  = ready_head_reg + {{READY_PTR_WIDTH{1'b0}}, disp_load | undispatched_pop};
    job_valid_next   = take | (job_valid_reg & ~job_fire);
    disp_valid_next  = (disp_valid_reg & ~disp_fire) | (disp_load ? eng_pick : {NUM_ENGINES{1'b0}});
  end

  // Control registers
  always @(posedge clk) begin
    if (!rst_n) begin
      job_valid_reg   <= 1'b0;
      ready_alloc_reg <= {(READY_PTR_WIDTH + 1) {1'b0}};
      ready_hdr_reg   <= {(READY_PTR_WIDTH + 1) {1'b0}};
      ready_out_reg   <= {(READY_PTR_WIDTH + 1) {1'b0}};
      ready_head_reg  <= {(READY_PTR_WIDTH + 1) {1'b0}};
      disp_valid_reg  <= {NUM_ENGINES{1'b0}};
      cpl_valid_reg   <= 1'b0;
    end else begin
      job_valid_reg   <= job_valid_next;
      ready_alloc_reg <= ready_alloc_next;
      ready_hdr_reg   <= ready_hdr_next;
      ready_out_reg   <= ready_out_next;
      ready_head_reg  <= ready_head_next;
      disp_valid_reg  <= disp_valid_next;
      cpl_valid_reg   <= cpl_valid_next;
    end
  end

  // Job, entry, dispatch and completion payloads
  always @(posedge clk) begin
    if (take) begin
      job_bs_addr_reg <= cmd_bs_addr;
      job_bs_len_reg <= cmd_bs_len;
      job_rec_addr_reg <= cmd_rec_addr;
      job_rec_size_reg <= cmd_rec_size;
      job_slot_reg <= cmd_slot;
      ready_slot_mem[ready_alloc_reg[READY_PTR_WIDTH-1:0]] <= cmd_slot;
      ready_rec_addr_mem[ready_alloc_reg[READY_PTR_WIDTH-1:0]] <= cmd_rec_addr;
      ready_rec_size_mem[ready_alloc_reg[READY_PTR_WIDTH-1:0]] <= cmd_rec_size;
    end

    if (hdr_done_valid) begin
      ready_hdr_len_mem[ready_hdr_reg[READY_PTR_WIDTH-1:0]] <= hdr_done_hdr_len;
      ready_seg_count_mem[ready_hdr_reg[READY_PTR_WIDTH-1:0]] <= hdr_done_seg_count;
      ready_hdr_error_mem[ready_hdr_reg[READY_PTR_WIDTH-1:0]] <= hdr_done_error;
      ready_bytes_mem[ready_hdr_reg[READY_PTR_WIDTH-1:0]] <= hdr_done_bytes;
    end

    if (out_done_valid[0]) begin
      ready_rec_bytes_mem[ready_out_reg[READY_PTR_WIDTH-1:0]] <= out_done_bytes[31:0];
      ready_out_error_mem[ready_out_reg[READY_PTR_WIDTH-1:0]] <= out_done_error[7:0];
    end

    if (disp_load) begin
      disp_slot_reg <= ready_slot_mem[head_index];
      disp_rec_addr_reg <= ready_rec_addr_mem[head_index];
      disp_rec_size_reg <= ready_rec_size_mem[head_index];
      disp_hdr_len_reg <= ready_hdr_len_mem[head_index];
      disp_seg_count_reg <= ready_seg_count_mem[head_index];
      disp_bytes_reg <= ready_bytes_mem[head_index];
      disp_rec_bytes_reg <= ready_rec_bytes_mem[head_index];
    end

    cpl_slot_reg <= cpl_slot_next;
    cpl_error_reg <= cpl_error_next;
    cpl_err_ctu_reg <= cpl_err_ctu_next;
    cpl_engine_reg <= cpl_engine_next;
    cpl_bytes_reg <= cpl_bytes_next;
    cpl_bins_reg <= cpl_bins_next;
    cpl_cycles_reg <= cpl_cycles_next;
    cpl_rec_bytes_reg <= cpl_rec_bytes_next;
  end

  // In-flight jobs of each engine
  genvar e;
  generate
    for (e = 0; e < NUM_ENGINES; e = e + 1) begin : g_engine
      reg [ENG_PTR_WIDTH:0] alloc_reg;
      reg [ENG_PTR_WIDTH:0] alloc_next;
      reg [ENG_PTR_WIDTH:0] eng_ptr_reg;
      reg [ENG_PTR_WIDTH:0] eng_ptr_next;
      reg [ENG_PTR_WIDTH:0] out_ptr_reg;
      reg [ENG_PTR_WIDTH:0] out_ptr_next;
      reg [ENG_PTR_WIDTH:0] head_reg;
      reg [ENG_PTR_WIDTH:0] head_next;
      reg idle_reg;

      reg [4:0] slot_mem[0:ENG_DEPTH-1];
      reg [31:0] bytes_mem[0:ENG_DEPTH-1];
      reg [31:0] hdr_rec_bytes_mem[0:ENG_DEPTH-1];
      reg [7:0] eng_error_mem[0:ENG_DEPTH-1];
      reg [31:0] eng_err_ctu_mem[0:ENG_DEPTH-1];
      reg [31:0] eng_bins_mem[0:ENG_DEPTH-1];
      reg [31:0] eng_cycles_mem[0:ENG_DEPTH-1];
      reg [7:0] out_error_mem[0:ENG_DEPTH-1];
      reg [31:0] rec_bytes_mem[0:ENG_DEPTH-1];

      wire [ENG_PTR_WIDTH:0] count = alloc_reg - head_reg;
      wire [ENG_PTR_WIDTH-1:0] first_index = head_reg[ENG_PTR_WIDTH-1:0];
      wire [ENG_PTR_WIDTH-1:0] out_index = out_ptr_reg[ENG_PTR_WIDTH-1:0];
      wire push = disp_fire[e];
      wire eng_report = eng_done_valid[e];
      wire out_report = out_done_valid[1+e];
      wire [7:0] head_eng_error = eng_error_mem[first_index];

      assign eng_room[e] = ~count[ENG_PTR_WIDTH];
      assign eng_idle[e] = idle_reg;
      assign eng_cpl_ready[e] = (head_reg != eng_ptr_reg) & (head_reg != out_ptr_reg);
      assign eng_cpl_slot[5*e+:5] = slot_mem[first_index];
      assign eng_cpl_bytes[32*e+:32] = bytes_mem[first_index];
      assign eng_cpl_bins[32*e+:32] = eng_bins_mem[first_index];
      assign eng_cpl_cycles[32*e+:32] = eng_cycles_mem[first_index];
      assign eng_cpl_rec_bytes[32*e+:32] = rec_bytes_mem[first_index];

      // Report the engine error ahead of the writer error
      assign eng_cpl_error[8*e+:8] = (head_eng_error != 8'd0) ? head_eng_error
          : out_error_mem[first_index];
      assign eng_cpl_err_ctu[32*e+:32] = (head_eng_error != 8'd0) ? eng_err_ctu_mem[first_index]
          : NO_CTU;

      always @* begin
        alloc_next = alloc_reg + {{ENG_PTR_WIDTH{1'b0}}, push};
        eng_ptr_next = eng_ptr_reg + {{ENG_PTR_WIDTH{1'b0}}, eng_report};
        out_ptr_next = out_ptr_reg + {{ENG_PTR_WIDTH{1'b0}}, out_report};
        head_next = head_reg + {{ENG_PTR_WIDTH{1'b0}}, eng_pop[e]};
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          alloc_reg <= {(ENG_PTR_WIDTH + 1) {1'b0}};
          eng_ptr_reg <= {(ENG_PTR_WIDTH + 1) {1'b0}};
          out_ptr_reg <= {(ENG_PTR_WIDTH + 1) {1'b0}};
          head_reg <= {(ENG_PTR_WIDTH + 1) {1'b0}};
          idle_reg <= 1'b1;
        end else begin
          alloc_reg <= alloc_next;
          eng_ptr_reg <= eng_ptr_next;
          out_ptr_reg <= out_ptr_next;
          head_reg <= head_next;
          idle_reg <= (alloc_next == eng_ptr_next);
        end
      end

      always @(posedge clk) begin
        if (push) begin
          slot_mem[alloc_reg[ENG_PTR_WIDTH-1:0]] <= disp_slot_reg;
          bytes_mem[alloc_reg[ENG_PTR_WIDTH-1:0]] <= disp_bytes_reg;
          hdr_rec_bytes_mem[alloc_reg[ENG_PTR_WIDTH-1:0]] <= disp_rec_bytes_reg;
        end
        if (eng_report) begin
          eng_error_mem[eng_ptr_reg[ENG_PTR_WIDTH-1:0]] <= eng_done_error[8*e+:8];
          eng_err_ctu_mem[eng_ptr_reg[ENG_PTR_WIDTH-1:0]] <= eng_done_err_ctu[32*e+:32];
          eng_bins_mem[eng_ptr_reg[ENG_PTR_WIDTH-1:0]] <= eng_done_bins[32*e+:32];
          eng_cycles_mem[eng_ptr_reg[ENG_PTR_WIDTH-1:0]] <= eng_done_cycles[32*e+:32];
        end
        if (out_report) begin
          out_error_mem[out_index] <= out_done_error[8*(1+e)+:8];
          rec_bytes_mem[out_index] <= hdr_rec_bytes_mem[out_index] + out_done_bytes[32*(1+e)+:32];
        end
      end
    end
  endgenerate

  // Outputs
  assign job_valid = job_valid_reg;
  assign job_bs_addr = job_bs_addr_reg;
  assign job_bs_len = job_bs_len_reg;
  assign job_rec_addr = job_rec_addr_reg;
  assign job_rec_size = job_rec_size_reg;
  assign job_slot = job_slot_reg;
  assign disp_valid = disp_valid_reg;
  assign disp_slot = disp_slot_reg;
  assign disp_rec_addr = disp_rec_addr_reg;
  assign disp_rec_size = disp_rec_size_reg;
  assign disp_hdr_len = disp_hdr_len_reg;
  assign disp_seg_count = disp_seg_count_reg;
  assign cpl_valid = cpl_valid_reg;
  assign cpl_slot = cpl_slot_reg;
  assign cpl_error = cpl_error_reg;
  assign cpl_err_ctu = cpl_err_ctu_reg;
  assign cpl_engine = cpl_engine_reg;
  assign cpl_bytes = cpl_bytes_reg;
  assign cpl_bins = cpl_bins_reg;
  assign cpl_cycles = cpl_cycles_reg;
  assign cpl_rec_bytes = cpl_rec_bytes_reg;

  // The ring keeps the tag and the header reports its own slot
  wire unused_inputs = &{1'b0, cmd_tag, hdr_done_slot, eng_done_slot};

endmodule
