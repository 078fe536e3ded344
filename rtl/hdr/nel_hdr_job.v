// Header path job and NAL unit sequencer
module nel_hdr_job #(
    parameter AXI_ADDR_WIDTH = 40
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      job_valid,
    output wire                      job_ready,
    input  wire [AXI_ADDR_WIDTH-1:0] job_bs_addr,
    input  wire [              31:0] job_bs_len,
    input  wire [AXI_ADDR_WIDTH-1:0] job_rec_addr,
    input  wire [              31:0] job_rec_size,
    input  wire [               4:0] job_slot,
    output reg                       hdr_done_valid,
    output wire [               4:0] hdr_done_slot,
    output wire [               7:0] hdr_done_error,
    output wire [              31:0] hdr_done_bytes,
    output wire [              31:0] hdr_done_hdr_len,
    output wire [               9:0] hdr_done_seg_count,
    output wire                      hdr_busy,
    output wire                      rq_valid,
    input  wire                      rq_ready,
    output wire [AXI_ADDR_WIDTH-1:0] rq_addr,
    output wire [              31:0] rq_len,
    output wire                      fl_req,
    input  wire                      fl_busy,
    output reg                       nal_start,
    output wire [AXI_ADDR_WIDTH-1:0] nal_start_addr,
    input  wire                      nu_valid,
    output reg                       nu_ready,
    input  wire [               5:0] nu_type,
    input  wire [               5:0] nu_layer_id,
    input  wire [               2:0] nu_tid,
    input  wire [AXI_ADDR_WIDTH-1:0] nu_addr,
    input  wire [AXI_ADDR_WIDTH-1:0] nu_end,
    input  wire                      nu_end_valid,
    output reg                       skip,
    input  wire                      au_done,
    input  wire                      au_err,
    output wire [AXI_ADDR_WIDTH-1:0] rs_base,
    output wire [              31:0] rs_size,
    output wire [              31:0] rs_offset,
    // parsers and helpers
    input  wire                      parsers_busy,
    output reg                       unit_start,
    output reg                       unit_stop,
    input  wire [AXI_ADDR_WIDTH-1:0] data_addr,
    output reg                       sps_start,
    input  wire                      sps_done,
    input  wire [               7:0] sps_status_code,
    output reg                       pps_start,
    input  wire                      pps_done,
    input  wire [               7:0] pps_status_code,
    output reg                       slice_start,
    output wire                      first_in_au,
    output wire                      indep_seen,
    output wire                      indep_bad,
    input  wire                      sl_pps_ready,
    input  wire [               5:0] sl_pps_id,
    input  wire                      sl_first_flag,
    output reg                       slice_go,
    output reg                       slice_go_bad,
    output reg                       slice_go_abort,
    input  wire                      sl_poc_start,
    input  wire                      sl_done,
    input  wire                      sl_bad,
    input  wire                      sl_abort,
    input  wire [               7:0] sl_err,
    input  wire [              63:0] sl_word0,
    input  wire [              63:0] sl_word2,
    input  wire [              63:0] sl_word3,
    input  wire [              63:0] sl_be0,
    input  wire [              15:0] sl_num_entry,
    input  wire [              32:0] sl_entry_total,
    input  wire [               7:0] sl_be_words,
    output reg                       pic_start,
    input  wire                      pic_done,
    input  wire [               7:0] pic_err,
    input  wire                      scl_enabled,
    output reg                       ts_start,
    input  wire                      ts_done,
    input  wire [              17:0] ts_addr,
    output reg                       poc_reset,
    output wire [               5:0] nal_type,
    output wire [               2:0] nal_tid,
    output wire [               5:0] pic_type,
    output wire [               2:0] pic_tid,
    output wire [               5:0] pic_pps,
    output reg                       wr_cmd_valid,
    output reg  [               2:0] wr_cmd,
    input  wire                      wr_busy,
    input  wire                      wr_close_sent,
    input  wire [              31:0] wr_bytes,
    output wire [              63:0] rec_w0,
    output wire [              63:0] rec_w1,
    output wire [              63:0] rec_w2,
    output wire [              63:0] rec_w3,
    output wire [              63:0] rec_be0,
    output wire [               8:0] rec_ent_words,
    output wire [               7:0] rec_be_words,
    output wire                      rec_bad
);

  `include "nel_defs.vh"

  localparam CMD_OPEN = 3'd0;
  localparam CMD_PIC = 3'd1;
  localparam CMD_TILES = 3'd2;
  localparam CMD_SCL = 3'd3;
  localparam CMD_SLICE = 3'd4;
  localparam CMD_CLOSE = 3'd5;

  localparam J_IDLE = 5'd0;
  localparam J_REQ = 5'd1;
  localparam J_OPEN = 5'd2;
  localparam J_NAL = 5'd3;
  localparam J_SKIP = 5'd4;
  localparam J_SPS = 5'd5;
  localparam J_PPS = 5'd6;
  localparam J_SLICE = 5'd7;
  localparam J_PIC = 5'd8;
  localparam J_SLICE_END = 5'd9;
  localparam J_PIC_REC = 5'd10;
  localparam J_TILES_REC = 5'd11;
  localparam J_SCL_REC = 5'd12;
  localparam J_TS = 5'd13;
  localparam J_TS_WAIT = 5'd14;
  localparam J_NAL_END = 5'd15;
  localparam J_SLICE_REC = 5'd16;
  localparam J_END = 5'd17;
  localparam J_CLOSE = 5'd18;
  localparam J_REC_WAIT = 5'd19;
  localparam J_HEAD = 5'd20;
  localparam J_HEAD_WAIT = 5'd21;

  reg [4:0] state_reg, state_next;
  reg [AXI_ADDR_WIDTH-1:0] bs_addr_reg, bs_addr_next;
  reg [31:0] bs_len_reg, bs_len_next;
  reg [AXI_ADDR_WIDTH-1:0] rec_addr_reg, rec_addr_next;
  reg [31:0] rec_size_reg, rec_size_next;
  reg [4:0] slot_reg, slot_next;
  reg [7:0] job_err_reg, job_err_next;
  reg au_seen_reg, au_seen_next;
  reg au_err_reg, au_err_next;
  reg pic_started_reg, pic_started_next;
  reg pic_recs_reg, pic_recs_next;
  reg poc_pending_reg, poc_pending_next;
  reg sl_fin_reg, sl_fin_next;
  reg indep_seen_reg, indep_seen_next;
  reg indep_bad_reg, indep_bad_next;
  reg [9:0] seg_count_reg, seg_count_next;
  reg [5:0] nal_type_reg, nal_type_next;
  reg [2:0] nal_tid_reg, nal_tid_next;
  reg [5:0] pic_type_reg, pic_type_next;
  reg [2:0] pic_tid_reg, pic_tid_next;
  reg [5:0] pic_pps_reg, pic_pps_next;
  reg [AXI_ADDR_WIDTH-1:0] nal_end_reg, nal_end_next;
  reg nal_end_known_reg, nal_end_known_next;
  reg nal_base_layer_reg, nal_base_layer_next;
  reg [AXI_ADDR_WIDTH-1:0] head_addr_reg, head_addr_next;
  reg seg_bad_reg, seg_bad_next;
  reg [7:0] seg_err_reg, seg_err_next;
  reg cut_unit_reg, cut_unit_next;
  wire bs_empty = (bs_len_reg == 32'd0);

  // Unit end, registered at the port
  reg [AXI_ADDR_WIDTH-1:0] nu_end_reg;
  reg nu_end_valid_reg;

  // Slice segment record words
  wire seg_bad = seg_bad_reg;
  assign rec_bad = seg_bad_reg;
  reg [AXI_ADDR_WIDTH-1:0] data_addr_reg, data_addr_next;
  wire [39:0] data_addr_40 = {{(40 - AXI_ADDR_WIDTH) {1'b0}}, data_addr_reg};
  wire [39:0] nal_end_40 = {{(40 - AXI_ADDR_WIDTH) {1'b0}}, nal_end_reg};
  wire [15:0] rec_num_entry = seg_bad ? 16'd0 : sl_num_entry;
  // verilator lint_off UNUSEDSIGNAL
  wire [ 9:0] rec_ent_round = rec_num_entry[9:0] + 10'd1;
  // verilator lint_on UNUSEDSIGNAL
  assign rec_ent_words = rec_ent_round[9:1];
  assign rec_w0 = seg_bad ? {1'b1, 24'd0, sl_word0[38:20], 20'd0} : sl_word0;
  assign rec_w1 = {rec_num_entry, seg_bad ? seg_err_reg : 8'd0, seg_bad ? 40'd0 : data_addr_40};
  assign rec_w2 = (seg_bad ? 64'd0 : sl_word2) | {14'd0, seg_count_reg, nal_end_40};
  assign rec_w3 = seg_bad ? 64'd0 : (sl_word3 | {28'd0, ts_addr, 18'd0});
  assign rec_be0 = seg_bad ? 64'd0 : sl_be0;
  assign rec_be_words = seg_bad ? 8'd0 : sl_be_words;
  wire [AXI_ADDR_WIDTH:0] entry_end = {1'b0, data_addr_reg} + {{(AXI_ADDR_WIDTH - 32) {1'b0}}, sl_entry_total};

  // Job outputs
  assign first_in_au = poc_pending_reg;
  assign indep_seen = indep_seen_reg;
  assign indep_bad = indep_bad_reg;
  assign nal_type = nal_type_reg;
  assign nal_tid = nal_tid_reg;
  assign pic_type = pic_type_reg;
  assign pic_tid = pic_tid_reg;
  assign pic_pps = pic_pps_reg;
  assign job_ready = rst_n && (state_reg == J_IDLE);
  assign hdr_busy = (state_reg != J_IDLE);
  assign hdr_done_slot = slot_reg;
  assign hdr_done_error = job_err_reg;
  assign hdr_done_bytes = bs_len_reg;
  assign hdr_done_hdr_len = wr_bytes;
  assign hdr_done_seg_count = seg_count_reg;
  assign rq_valid = (state_reg == J_REQ) && !fl_busy && !bs_empty;
  assign rq_addr = bs_addr_reg;
  assign rq_len = bs_len_reg;
  assign fl_req = 1'b0;
  assign nal_start_addr = bs_addr_reg;
  assign rs_base = rec_addr_reg;
  assign rs_size = rec_size_reg;
  assign rs_offset = 32'd0;

  wire is_slice = (nal_type_reg <= 6'd9) || (nal_type_reg >= 6'd16 && nal_type_reg <= 6'd21);
  wire is_eos = (nal_type_reg == 6'd36) || (nal_type_reg == 6'd37);

  // Add the header length after the unit's address is registered. The address comes from a
  // port, and a wide add behind the port's input delay missed setup in the layout.
  wire [AXI_ADDR_WIDTH:0] head_end = {1'b0, head_addr_reg} + {{AXI_ADDR_WIDTH - 1{1'b0}}, 2'd2};
  wire head_cut = nu_end_valid_reg && ({1'b0, nu_end_reg} < head_end);

  // Record the first error of the job
  task automatic job_error;
    input [7:0] code;
    begin
      if (job_err_next == `NEL_ERR_NONE) begin
        job_err_next = code;
      end
    end
  endtask

  always @(*) begin
    state_next          = state_reg;
    bs_addr_next        = bs_addr_reg;
    bs_len_next         = bs_len_reg;
    rec_addr_next       = rec_addr_reg;
    rec_size_next       = rec_size_reg;
    slot_next           = slot_reg;
    job_err_next        = job_err_reg;
    au_seen_next        = au_seen_reg | au_done;
    au_err_next         = au_err_reg | (au_done & au_err);
    pic_started_next    = pic_started_reg;
    pic_recs_next       = pic_recs_reg;
    poc_pending_next    = poc_pending_reg && !sl_poc_start;
    sl_fin_next         = sl_fin_reg;
    indep_seen_next     = indep_seen_reg;
    indep_bad_next      = indep_bad_reg;
    seg_count_next      = seg_count_reg;
    nal_type_next       = nal_type_reg;
    nal_tid_next        = nal_tid_reg;
    pic_type_next       = pic_type_reg;
    pic_tid_next        = pic_tid_reg;
    pic_pps_next        = pic_pps_reg;
    nal_end_next        = nal_end_reg;
    nal_end_known_next  = nal_end_known_reg;
    nal_base_layer_next = nal_base_layer_reg;
    head_addr_next      = head_addr_reg;
    seg_bad_next        = seg_bad_reg;
    seg_err_next        = seg_err_reg;
    data_addr_next      = data_addr_reg;
    cut_unit_next       = cut_unit_reg;
    hdr_done_valid      = 1'b0;
    nal_start           = 1'b0;
    nu_ready            = 1'b0;
    skip                = 1'b0;
    wr_cmd_valid        = 1'b0;
    wr_cmd              = CMD_OPEN;
    sps_start           = 1'b0;
    pps_start           = 1'b0;
    slice_start         = 1'b0;
    pic_start           = 1'b0;
    ts_start            = 1'b0;
    unit_start          = 1'b0;
    unit_stop           = 1'b0;
    slice_go            = 1'b0;
    slice_go_bad        = 1'b0;
    slice_go_abort      = 1'b0;
    poc_reset           = 1'b0;

    // Learn the end of the unit last taken
    if (!nal_end_known_reg && nu_end_valid && !nu_valid) begin
      nal_end_next       = nu_end;
      nal_end_known_next = 1'b1;
    end

    case (state_reg)
      J_IDLE: begin
        if (job_valid) begin
          bs_addr_next     = job_bs_addr;
          bs_len_next      = job_bs_len;
          rec_addr_next    = job_rec_addr;
          rec_size_next    = job_rec_size;
          slot_next        = job_slot;
          job_err_next     = `NEL_ERR_NONE;
          au_seen_next     = 1'b0;
          au_err_next      = 1'b0;
          pic_started_next = 1'b0;
          pic_recs_next    = 1'b0;
          poc_pending_next = 1'b1;
          indep_seen_next  = 1'b0;
          indep_bad_next   = 1'b0;
          seg_count_next   = 10'd0;
          cut_unit_next    = 1'b0;
          state_next       = J_REQ;
        end
      end
      // Ignore the previous access unit's end until the parser restarts
      J_REQ: begin
        au_seen_next = 1'b0;
        au_err_next  = 1'b0;
        if (bs_empty) begin
          // Read nothing for an empty job, since the stream returns no beat for it
          au_seen_next = 1'b1;
          state_next   = J_OPEN;
        end else if (rq_ready) begin
          nal_start  = 1'b1;
          state_next = J_OPEN;
        end
      end
      J_OPEN: begin
        if (!wr_busy) begin
          wr_cmd_valid = 1'b1;
          wr_cmd       = CMD_OPEN;
          state_next   = J_NAL;
        end
      end

      // Take each NAL unit
      J_NAL: begin
        if (nu_valid && !parsers_busy) begin
          nu_ready            = 1'b1;
          nal_type_next       = nu_type;
          nal_tid_next        = nu_tid;
          nal_base_layer_next = (nu_layer_id == 6'd0);
          head_addr_next      = nu_addr;
          nal_end_known_next  = 1'b0;
          cut_unit_next       = 1'b0;
          state_next          = J_HEAD_WAIT;
        end else if (au_seen_reg) begin
          state_next = J_END;
        end
      end

      // Dispatch it once its end is seen. The end of a unit of at most 64 bytes
      // is known one cycle after the unit is taken and is compared from its
      // register a cycle later, so a unit cut inside its two header bytes is
      // caught here and never reaches a parser.
      J_HEAD_WAIT: begin
        state_next = J_HEAD;
      end
      J_HEAD: begin
        state_next = J_SKIP;
        if (head_cut) begin
          job_error(`NEL_ERR_HDR_TRUNC);
        end else if (!nal_base_layer_reg) begin
          // Skip units of another layer
        end else if (nal_type_reg == 6'd33) begin
          unit_start = 1'b1;
          sps_start  = 1'b1;
          state_next = J_SPS;
        end else if (nal_type_reg == 6'd34) begin
          unit_start = 1'b1;
          pps_start  = 1'b1;
          state_next = J_PPS;
        end else if (is_slice && job_err_reg == `NEL_ERR_NONE) begin
          unit_start  = 1'b1;
          slice_start = 1'b1;
          state_next  = J_SLICE;
        end else if (is_eos) begin
          poc_reset = 1'b1;
        end
      end
      J_SKIP: begin
        skip       = 1'b1;
        unit_stop  = 1'b1;
        state_next = J_NAL;
      end
      J_SPS: begin
        if (sps_done) begin
          if (sps_status_code == `NEL_ERR_HDR_TRUNC) begin
            job_error(`NEL_ERR_HDR_TRUNC);
          end
          state_next = J_SKIP;
        end
      end
      J_PPS: begin
        if (pps_done) begin
          if (pps_status_code == `NEL_ERR_HDR_TRUNC) begin
            job_error(`NEL_ERR_HDR_TRUNC);
          end
          state_next = J_SKIP;
        end
      end

      // Slice segment header
      J_SLICE: begin
        // A header that ends before its PPS id still completes
        if (sl_done) begin
          sl_fin_next = 1'b1;
          state_next  = J_SLICE_END;
        end else if (sl_pps_ready) begin
          if (!pic_started_reg) begin
            pic_start        = 1'b1;
            pic_started_next = 1'b1;
            pic_type_next    = nal_type_reg;
            pic_tid_next     = nal_tid_reg;
            pic_pps_next     = sl_pps_id;
            state_next       = J_PIC;
          end else if (sl_first_flag) begin
            job_error(`NEL_ERR_HDR_TWO_PICS);
            slice_go_abort = 1'b1;
            state_next     = J_SLICE_END;
          end else if (sl_pps_id != pic_pps_reg) begin
            slice_go_bad = 1'b1;
            state_next   = J_SLICE_END;
          end else begin
            slice_go   = 1'b1;
            state_next = J_SLICE_END;
          end
        end
      end
      J_PIC: begin
        if (pic_done) begin
          if (pic_err != `NEL_ERR_NONE) begin
            job_error(pic_err);
            slice_go_abort = 1'b1;
          end else begin
            slice_go = 1'b1;
          end
          state_next = J_SLICE_END;
        end
      end
      J_SLICE_END: begin
        if (sl_done || sl_fin_reg) begin
          sl_fin_next    = 1'b0;
          seg_bad_next   = sl_bad;
          seg_err_next   = sl_err;
          data_addr_next = data_addr;
          if (sl_err == `NEL_ERR_HDR_TRUNC) begin
            job_error(`NEL_ERR_HDR_TRUNC);
          end
          if (sl_abort || sl_err == `NEL_ERR_HDR_TRUNC || job_err_next != `NEL_ERR_NONE) begin
            state_next = J_SKIP;
          end else begin
            if (!sl_word0[38]) begin
              indep_seen_next = 1'b1;
              indep_bad_next  = sl_bad;
            end
            skip       = 1'b1;
            unit_stop  = 1'b1;
            state_next = pic_recs_reg ? J_TS : J_PIC_REC;
          end
        end
      end

      // Picture, tiles and scaling-list records after the first header
      J_PIC_REC: begin
        pic_recs_next = 1'b1;
        if (!wr_busy) begin
          wr_cmd_valid = 1'b1;
          wr_cmd       = CMD_PIC;
          state_next   = J_TILES_REC;
        end
      end
      J_TILES_REC: begin
        if (!wr_busy && !wr_cmd_valid) begin
          wr_cmd_valid = 1'b1;
          wr_cmd       = CMD_TILES;
          state_next   = scl_enabled ? J_SCL_REC : J_TS;
        end
      end
      J_SCL_REC: begin
        if (!wr_busy) begin
          wr_cmd_valid = 1'b1;
          wr_cmd       = CMD_SCL;
          state_next   = J_TS;
        end
      end

      // Tile-scan address and the NAL end
      J_TS: begin
        if (seg_bad_reg) begin
          state_next = J_NAL_END;
        end else begin
          ts_start   = 1'b1;
          state_next = J_TS_WAIT;
        end
      end
      J_TS_WAIT: begin
        if (ts_done) begin
          state_next = J_NAL_END;
        end
      end
      J_NAL_END: begin
        if (nal_end_known_reg) begin
          if (!seg_bad_reg && ({1'b0, data_addr_reg} >= {1'b0, nal_end_reg} || entry_end >= {1'b0, nal_end_reg})) begin
            seg_bad_next = 1'b1;
            seg_err_next = `NEL_ERR_HDR_SLICE;
            if (!sl_word0[38]) begin
              indep_bad_next = 1'b1;
            end
          end else if (seg_bad_reg) begin
            seg_err_next = `NEL_ERR_HDR_SLICE;
          end
          state_next = J_SLICE_REC;
        end else if (au_seen_reg) begin
          // A read error can end the access unit before the end is found
          seg_bad_next = 1'b1;
          seg_err_next = `NEL_ERR_HDR_SLICE;
          nal_end_next = {AXI_ADDR_WIDTH{1'b0}};
          state_next   = J_SLICE_REC;
        end
      end
      J_SLICE_REC: begin
        if (!wr_busy) begin
          wr_cmd_valid = 1'b1;
          wr_cmd       = CMD_SLICE;
          state_next   = J_REC_WAIT;
        end
      end
      J_REC_WAIT: begin
        if (!wr_busy && !wr_cmd_valid) begin
          seg_count_next = seg_count_reg + 10'd1;
          state_next     = J_NAL;
        end
      end

      // Close the header section. A read error ends the access unit inside its last unit,
      // so a header cut in that unit is the read error's and reports it.
      J_END: begin
        if (au_err_reg && cut_unit_reg) begin
          job_err_next = `NEL_ERR_AXI_READ;
        end else if (au_err_reg) begin
          job_error(`NEL_ERR_AXI_READ);
        end
        if (!pic_started_reg) begin
          job_error(`NEL_ERR_HDR_NO_SLICE);
        end
        if (!wr_busy) begin
          wr_cmd_valid = 1'b1;
          wr_cmd       = CMD_CLOSE;
          state_next   = J_CLOSE;
        end
      end
      J_CLOSE: begin
        if (wr_close_sent) begin
          state_next     = J_IDLE;
          hdr_done_valid = 1'b1;
        end
      end
      default: state_next = J_IDLE;
    endcase

    // Note a job failed by a cut in the current unit
    if (job_err_reg == `NEL_ERR_NONE && job_err_next == `NEL_ERR_HDR_TRUNC) begin
      cut_unit_next = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg          <= J_IDLE;
      bs_addr_reg        <= {AXI_ADDR_WIDTH{1'b0}};
      bs_len_reg         <= 32'd0;
      rec_addr_reg       <= {AXI_ADDR_WIDTH{1'b0}};
      rec_size_reg       <= 32'd0;
      slot_reg           <= 5'd0;
      job_err_reg        <= 8'd0;
      au_seen_reg        <= 1'b0;
      au_err_reg         <= 1'b0;
      pic_started_reg    <= 1'b0;
      pic_recs_reg       <= 1'b0;
      poc_pending_reg    <= 1'b0;
      sl_fin_reg         <= 1'b0;
      indep_seen_reg     <= 1'b0;
      indep_bad_reg      <= 1'b0;
      seg_count_reg      <= 10'd0;
      nal_type_reg       <= 6'd0;
      nal_tid_reg        <= 3'd0;
      pic_type_reg       <= 6'd0;
      pic_tid_reg        <= 3'd0;
      pic_pps_reg        <= 6'd0;
      nal_end_reg        <= {AXI_ADDR_WIDTH{1'b0}};
      nal_end_known_reg  <= 1'b0;
      nal_base_layer_reg <= 1'b0;
      head_addr_reg      <= {AXI_ADDR_WIDTH{1'b0}};
      seg_bad_reg        <= 1'b0;
      seg_err_reg        <= 8'd0;
      cut_unit_reg       <= 1'b0;
      nu_end_valid_reg   <= 1'b0;
      data_addr_reg      <= {AXI_ADDR_WIDTH{1'b0}};
    end else begin
      state_reg          <= state_next;
      bs_addr_reg        <= bs_addr_next;
      bs_len_reg         <= bs_len_next;
      rec_addr_reg       <= rec_addr_next;
      rec_size_reg       <= rec_size_next;
      slot_reg           <= slot_next;
      job_err_reg        <= job_err_next;
      au_seen_reg        <= au_seen_next;
      au_err_reg         <= au_err_next;
      pic_started_reg    <= pic_started_next;
      pic_recs_reg       <= pic_recs_next;
      poc_pending_reg    <= poc_pending_next;
      sl_fin_reg         <= sl_fin_next;
      indep_seen_reg     <= indep_seen_next;
      indep_bad_reg      <= indep_bad_next;
      seg_count_reg      <= seg_count_next;
      nal_type_reg       <= nal_type_next;
      nal_tid_reg        <= nal_tid_next;
      pic_type_reg       <= pic_type_next;
      pic_tid_reg        <= pic_tid_next;
      pic_pps_reg        <= pic_pps_next;
      nal_end_reg        <= nal_end_next;
      nal_end_known_reg  <= nal_end_known_next;
      nal_base_layer_reg <= nal_base_layer_next;
      head_addr_reg      <= head_addr_next;
      seg_bad_reg        <= seg_bad_next;
      seg_err_reg        <= seg_err_next;
      cut_unit_reg       <= cut_unit_next;
      nu_end_valid_reg   <= nu_end_valid;
      data_addr_reg      <= data_addr_next;
    end
  end

  always @(posedge clk) begin
    nu_end_reg <= nu_end;
  end

endmodule
