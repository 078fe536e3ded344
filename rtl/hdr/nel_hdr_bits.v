// Header bit reader
module nel_hdr_bits #(
    parameter AXI_ADDR_WIDTH = 40
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      unit_start,
    input  wire                      unit_stop,
    input  wire                      win_valid,
    input  wire [              31:0] win_data,
    input  wire [               2:0] win_count,
    input  wire [AXI_ADDR_WIDTH-1:0] win_addr,
    input  wire                      win_end,
    output wire [               2:0] win_take,
    input  wire                      el_valid,
    input  wire [               1:0] el_kind,
    input  wire [               5:0] el_bits,
    output wire                      el_done,
    output wire [              31:0] el_value,
    output wire                      el_fail,
    output wire                      el_trunc,
    output wire [AXI_ADDR_WIDTH-1:0] data_addr
);

  localparam KIND_U = 2'd0;
  localparam KIND_UE = 2'd1;
  localparam KIND_SE = 2'd2;
  localparam KIND_ALIGN = 2'd3;
  localparam BUF_W = 96;
  localparam CNT_W = 7;
  localparam FILL_LIMIT = 64;
  localparam BYTES_MAX = 12;

  reg  [         BUF_W-1:0] buf_reg;
  reg  [         BUF_W-1:0] buf_next;
  reg  [         CNT_W-1:0] bcnt_reg;
  reg  [         CNT_W-1:0] bcnt_next;
  reg                       active_reg;
  reg                       active_next;
  reg                       end_reg;
  reg                       end_next;
  reg                       fresh_reg;
  reg                       fresh_next;
  reg  [               1:0] zero_reg;
  reg  [               1:0] zero_next;
  reg  [AXI_ADDR_WIDTH-1:0] raw_reg;
  reg  [AXI_ADDR_WIDTH-1:0] raw_next;
  reg  [     BYTES_MAX-1:0] ep_reg;
  reg  [     BYTES_MAX-1:0] ep_next;
  reg  [AXI_ADDR_WIDTH-1:0] data_addr_reg;
  reg  [AXI_ADDR_WIDTH-1:0] data_addr_next;

  // Window stage in front of the buffer
  reg                       stage_valid_reg;
  reg                       stage_valid_next;
  reg  [              31:0] stage_data_reg;
  reg  [              31:0] stage_data_next;
  reg  [               2:0] stage_count_reg;
  reg  [               2:0] stage_count_next;
  reg  [AXI_ADDR_WIDTH-1:0] stage_addr_reg;
  reg  [AXI_ADDR_WIDTH-1:0] stage_addr_next;
  reg                       stage_end_reg;
  reg                       stage_end_next;
  reg                       seen_end_reg;
  reg                       seen_end_next;

  // Leading zeros of the buffer head, registered with the buffer
  reg  [               5:0] lz_reg;
  reg  [               5:0] lz_next;

  // Size the requested element
  wire [               6:0] ue_len = {lz_reg, 1'b1};
  wire                      overlong = lz_reg[5];
  wire [               3:0] align_len = (bcnt_reg[2:0] == 3'd0) ? 4'd8 : {1'b0, bcnt_reg[2:0]};
  wire                      eg_kind = (el_kind == KIND_UE) || (el_kind == KIND_SE);
  reg  [               6:0] el_len;
  reg                       el_ready;
  always @(*) begin
    case (el_kind)
      KIND_U:     el_len = {1'b0, el_bits};
      KIND_ALIGN: el_len = {3'd0, align_len};
      default:    el_len = ue_len;
    endcase
    el_ready = !(eg_kind && overlong) && (el_len <= bcnt_reg);
  end

  // Extract a fixed-length field from the head
  wire [ 6:0] u_shift = 7'd64 - {1'b0, el_bits};
  // verilator lint_off UNUSEDSIGNAL
  wire [63:0] u_field = buf_reg[BUF_W-1:BUF_W-64] >> u_shift;
  // verilator lint_on UNUSEDSIGNAL

  // Decode an Exp-Golomb code from the registered zero count
  // Only the low 33 bits of the shifted code can hold an element
  wire [ 6:0] eg_shift = 7'd63 - {lz_reg, 1'b0};
  // verilator lint_off UNUSEDSIGNAL
  wire [63:0] eg_field = buf_reg[BUF_W-1:BUF_W-64] >> eg_shift;
  wire [32:0] code_plus1 = eg_field[32:0];
  wire [32:0] ue_code = code_plus1 - 33'd1;
  // verilator lint_on UNUSEDSIGNAL

  // Map codeNum + 1 to se(v): an even one gives a positive value, an odd one a negative
  wire [31:0] se_magnitude = code_plus1[32:1];
  wire [31:0] se_value = code_plus1[0] ? (32'd0 - se_magnitude) : se_magnitude;

  // Check the alignment bits against a one followed by zeros
  wire [ 7:0] align_field = buf_reg[BUF_W-1:BUF_W-8] >> (4'd8 - align_len);
  wire        align_bad = (el_kind == KIND_ALIGN) && (align_field != (8'd1 << (align_len - 4'd1)));

  reg  [31:0] value;
  always @(*) begin
    case (el_kind)
      KIND_UE: value = ue_code[31:0];
      KIND_SE: value = se_value;
      KIND_ALIGN: value = {24'd0, align_field};
      default: value = u_field[31:0];
    endcase
  end

  wire fire = active_reg && el_valid && el_ready;
  assign el_done = fire && !align_bad;
  assign el_fail = active_reg && el_valid && ((eg_kind && overlong && bcnt_reg >= 7'd32) || (el_ready && align_bad));
  assign el_trunc = active_reg && el_valid && end_reg && !el_ready && !(eg_kind && overlong && bcnt_reg >= 7'd32);
  assign el_value = value;
  wire [6:0] consume = fire ? el_len : 7'd0;

  // Move the staged bytes into the buffer while it has room
  reg        fill_room_reg;
  wire       fill_room_next = (bcnt_next <= FILL_LIMIT);
  wire       drain = stage_valid_reg && fill_room_reg;
  wire [2:0] take = drain ? stage_count_reg : 3'd0;
  assign data_addr = data_addr_reg;

  // Stage the window when the stage empties. The window ports reach only the
  // stage registers, so the hold buffers that every input needs in the layout
  // sit in front of no logic.
  wire stage_open = active_reg && !seen_end_reg && (!stage_valid_reg || drain);
  wire stage_bytes = stage_open && win_valid;
  wire stage_mark = stage_open && !win_valid && win_end;
  assign win_take = stage_bytes ? win_count : 3'd0;

  always @(*) begin
    stage_valid_next = stage_valid_reg && !drain;
    stage_data_next  = stage_data_reg;
    stage_count_next = stage_count_reg;
    stage_addr_next  = stage_addr_reg;
    stage_end_next   = stage_end_reg;
    seen_end_next    = seen_end_reg;
    if (stage_bytes) begin
      stage_valid_next = 1'b1;
      stage_data_next  = win_data;
      stage_count_next = win_count;
      stage_addr_next  = win_addr;
      stage_end_next   = win_end;
      seen_end_next    = win_end;
    end else if (stage_mark) begin
      // A unit with no RBSP bytes left shows win_end without win_valid
      stage_valid_next = 1'b1;
      stage_count_next = 3'd0;
      stage_end_next   = 1'b1;
      seen_end_next    = 1'b1;
    end
    if (unit_stop || unit_start) begin
      stage_valid_next = 1'b0;
      seen_end_next    = 1'b0;
    end
  end

  // Mask and place the staged bytes from registers alone, so the drain decision only gates them
  reg [31:0] stage_masked;
  always @(*) begin
    case (stage_count_reg)
      3'd1: stage_masked = {stage_data_reg[31:24], 24'd0};
      3'd2: stage_masked = {stage_data_reg[31:16], 16'd0};
      3'd3: stage_masked = {stage_data_reg[31:8], 8'd0};
      3'd4: stage_masked = stage_data_reg;
      default: stage_masked = 32'd0;
    endcase
  end
  wire [BUF_W-1:0] stage_place = {stage_masked, 64'd0} >> bcnt_reg;

  // Infer emulation-prevention bytes between taken bytes
  reg [3:0] ep_new;
  reg [1:0] zero_walk;
  reg [2:0] ep_inner;
  reg [7:0] byte_value;
  integer k;
  always @(*) begin
    zero_walk = zero_reg;
    ep_new    = 4'd0;
    ep_inner  = 3'd0;
    for (k = 0; k < 4; k = k + 1) begin
      byte_value = stage_data_reg[31-8*k-:8];
      if (k < take) begin
        if (k == 0) begin
          ep_new[0] = !fresh_reg && (stage_addr_reg != raw_reg);
        end else begin
          ep_new[k] = (zero_walk == 2'd2) && (byte_value <= 8'd3);
          ep_inner  = ep_inner + {2'd0, ep_new[k]};
        end
        if (ep_new[k]) begin
          zero_walk = (byte_value == 8'd0) ? 2'd1 : 2'd0;
        end else if (byte_value == 8'd0) begin
          zero_walk = (zero_walk == 2'd2) ? 2'd2 : zero_walk + 2'd1;
        end else begin
          zero_walk = 2'd0;
        end
      end
    end
  end

  // Place new flags with the newest byte in bit 0
  reg [3:0] ep_order;
  always @(*) begin
    case (take)
      3'd1: ep_order = {3'd0, ep_new[0]};
      3'd2: ep_order = {2'd0, ep_new[0], ep_new[1]};
      3'd3: ep_order = {1'd0, ep_new[0], ep_new[1], ep_new[2]};
      3'd4: ep_order = {ep_new[0], ep_new[1], ep_new[2], ep_new[3]};
      default: ep_order = 4'd0;
    endcase
  end

  // Locate the first byte after the alignment bits
  // verilator lint_off UNUSEDSIGNAL
  wire [6:0] left_bits = bcnt_reg - {3'd0, align_len};
  // verilator lint_on UNUSEDSIGNAL
  wire [3:0] left_bytes = left_bits[6:3];
  reg  [3:0] ep_left;
  integer    m;
  always @(*) begin
    ep_left = 4'd0;
    for (m = 0; m < BYTES_MAX - 1; m = m + 1) begin
      if ((m + 1) < left_bytes) begin
        ep_left = ep_left + {3'd0, ep_reg[m]};
      end
    end
  end

  // Shift the filled buffer by each element length ahead of the element handshake. The
  // handshake arrives late from the parsers, so it only selects among finished heads.
  wire [BUF_W-1:0] fill_buf = drain ? (buf_reg | stage_place) : buf_reg;
  wire [BUF_W-1:0] u_buf = fill_buf << el_bits;
  wire [BUF_W-1:0] eg_buf = fill_buf << ue_len;
  wire [BUF_W-1:0] align_buf = fill_buf << align_len;

  // Count leading zeros of each candidate head
  function automatic [5:0] head_zeros;
    input [31:0] head;
    integer z;
    begin
      head_zeros = 6'd32;
      for (z = 0; z < 32; z = z + 1) begin
        if (head[z]) begin
          head_zeros = 6'd31 - z[5:0];
        end
      end
    end
  endfunction

  wire [5:0] fill_lz = head_zeros(fill_buf[BUF_W-1-:32]);
  wire [5:0] u_lz = head_zeros(u_buf[BUF_W-1-:32]);
  wire [5:0] eg_lz = head_zeros(eg_buf[BUF_W-1-:32]);
  wire [5:0] align_lz = head_zeros(align_buf[BUF_W-1-:32]);

  // Pick the head that the element handshake leaves
  reg [BUF_W-1:0] head_buf;
  reg [5:0] head_lz;
  always @(*) begin
    head_buf = fill_buf;
    head_lz  = fill_lz;
    if (fire) begin
      case (el_kind)
        KIND_U: begin
          head_buf = u_buf;
          head_lz  = u_lz;
        end
        KIND_ALIGN: begin
          head_buf = align_buf;
          head_lz  = align_lz;
        end
        default: begin
          head_buf = eg_buf;
          head_lz  = eg_lz;
        end
      endcase
    end
  end

  always @(*) begin
    buf_next       = head_buf;
    lz_next        = head_lz;
    bcnt_next      = bcnt_reg + {take, 3'd0} - consume;
    active_next    = active_reg;
    end_next       = end_reg;
    fresh_next     = fresh_reg;
    zero_next      = zero_reg;
    raw_next       = raw_reg;
    ep_next        = ep_reg;
    data_addr_next = data_addr_reg;
    if (drain) begin
      end_next = stage_end_reg;
    end
    if (take != 3'd0) begin
      fresh_next = 1'b0;
      zero_next = zero_walk;
      raw_next   = stage_addr_reg + {{(AXI_ADDR_WIDTH - 3) {1'b0}}, take} + {{(AXI_ADDR_WIDTH - 3) {1'b0}}, ep_inner};
      ep_next = (ep_reg << take) | {{(BYTES_MAX - 4) {1'b0}}, ep_order};
    end
    if (fire && !align_bad && el_kind == KIND_ALIGN) begin
      data_addr_next = raw_reg - {{(AXI_ADDR_WIDTH - 4) {1'b0}}, left_bytes} - {{(AXI_ADDR_WIDTH - 4) {1'b0}}, ep_left};
    end
    if (unit_stop) begin
      active_next = 1'b0;
    end
    if (unit_start) begin
      buf_next    = {BUF_W{1'b0}};
      lz_next     = 6'd32;
      bcnt_next   = {CNT_W{1'b0}};
      active_next = 1'b1;
      end_next    = 1'b0;
      fresh_next  = 1'b1;
      zero_next   = 2'd0;
      ep_next     = {BYTES_MAX{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      lz_reg          <= 6'd32;
      fill_room_reg   <= 1'b1;
      buf_reg         <= {BUF_W{1'b0}};
      bcnt_reg        <= {CNT_W{1'b0}};
      active_reg      <= 1'b0;
      end_reg         <= 1'b0;
      fresh_reg       <= 1'b1;
      zero_reg        <= 2'd0;
      raw_reg         <= {AXI_ADDR_WIDTH{1'b0}};
      ep_reg          <= {BYTES_MAX{1'b0}};
      data_addr_reg   <= {AXI_ADDR_WIDTH{1'b0}};
      stage_valid_reg <= 1'b0;
      stage_count_reg <= 3'd0;
      stage_end_reg   <= 1'b0;
      seen_end_reg    <= 1'b0;
    end else begin
      lz_reg          <= lz_next;
      fill_room_reg   <= fill_room_next;
      buf_reg         <= buf_next;
      bcnt_reg        <= bcnt_next;
      active_reg      <= active_next;
      end_reg         <= end_next;
      fresh_reg       <= fresh_next;
      zero_reg        <= zero_next;
      raw_reg         <= raw_next;
      ep_reg          <= ep_next;
      data_addr_reg   <= data_addr_next;
      stage_valid_reg <= stage_valid_next;
      stage_count_reg <= stage_count_next;
      stage_end_reg   <= stage_end_next;
      seen_end_reg    <= seen_end_next;
    end
  end

  // Stage data is read only while the stage is valid
  always @(posedge clk) begin
    stage_data_reg <= stage_data_next;
    stage_addr_reg <= stage_addr_next;
  end

endmodule
