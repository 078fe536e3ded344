// Slice header POC value lists
module nel_hdr_pocs #(
    parameter BE_BASE = 9'd384
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         init,
    input  wire         st_start,
    input  wire         lt_start,
    input  wire         flush,
    input  wire [ 31:0] poc,
    input  wire [  4:0] rps_num_neg,
    input  wire [  4:0] rps_num_pos,
    input  wire [ 15:0] rps_used,
    input  wire [255:0] rps_delta,
    input  wire [  4:0] lt_total,
    output wire [  3:0] lt_rd_idx,
    input  wire [ 31:0] lt_rd_poc,
    input  wire         lt_rd_msb,
    input  wire         lt_rd_used,
    output reg          done,
    output reg          rec_en,
    output reg  [  8:0] rec_addr,
    output reg  [ 63:0] rec_wdata,
    output wire [  8:0] word_next,
    output wire [ 24:0] counts,
    output wire [  5:0] total_curr
);

  localparam P_IDLE = 2'd0;
  localparam P_ST = 2'd1;
  localparam P_LT = 2'd2;

  reg [1:0] state_reg, state_next;
  reg [4:0] cnt_before_reg, cnt_before_next;
  reg [4:0] cnt_after_reg, cnt_after_next;
  reg [4:0] cnt_foll_reg, cnt_foll_next;
  reg [4:0] cnt_lt_curr_reg, cnt_lt_curr_next;
  reg [4:0] cnt_lt_foll_reg, cnt_lt_foll_next;
  reg [8:0] bw_reg, bw_next;
  reg [1:0] pass_reg, pass_next;
  reg [4:0] idx_reg, idx_next;
  reg [31:0] half_reg, half_next;
  reg half_valid_reg, half_valid_next;
  reg [31:0] st_poc_reg;

  assign word_next = bw_next;
  assign counts = {cnt_lt_foll_reg, cnt_lt_curr_reg, cnt_foll_reg, cnt_after_reg, cnt_before_reg};
  assign total_curr = {1'b0, cnt_before_reg} + {1'b0, cnt_after_reg} + {1'b0, cnt_lt_curr_reg};

  // Short-term entry in the current pass
  wire [4:0] st_total = rps_num_neg + rps_num_pos;
  wire st_used = rps_used[idx_reg[3:0]];
  wire st_take = (idx_reg < st_total) && ((pass_reg == 2'd0) ? (idx_reg < rps_num_neg && st_used) :
                 (pass_reg == 2'd1) ? (idx_reg >= rps_num_neg && st_used) : !st_used);

  // Add the delta of the next entry a cycle ahead of its emission. The next index is the
  // successor in a short-term pass and 0 everywhere else, which the registers alone decide.
  wire [3:0] st_idx_next = (state_reg == P_ST) ? idx_reg[3:0] + 4'd1 : 4'd0;
  wire [15:0] st_delta = rps_delta[16*st_idx_next+:16];
  wire [31:0] st_poc_next = poc + {{16{st_delta[15]}}, st_delta};

  // Long-term entry in the current pass
  assign lt_rd_idx = idx_reg[3:0];
  wire [31:0] lt_e_flag = {lt_rd_msb, 31'd0};
  wire lt_take = (idx_reg < lt_total) && ((pass_reg == 2'd0) ? lt_rd_used : !lt_rd_used);

  // Pack one or two 32-bit values into back-end words
  task automatic push_values;
    input [31:0] v0;
    input [31:0] v1;
    input two;
    input held;
    input [31:0] half;
    input [8:0] word;
    begin
      if (held) begin
        rec_en          = 1'b1;
        rec_addr        = word;
        rec_wdata       = {v0, half};
        bw_next         = word + 9'd1;
        half_valid_next = two;
        half_next       = v1;
      end else if (two) begin
        rec_en    = 1'b1;
        rec_addr  = word;
        rec_wdata = {v1, v0};
        bw_next   = word + 9'd1;
      end else begin
        half_valid_next = 1'b1;
        half_next       = v0;
      end
    end
  endtask

  always @(*) begin
    state_next       = state_reg;
    cnt_before_next  = cnt_before_reg;
    cnt_after_next   = cnt_after_reg;
    cnt_foll_next    = cnt_foll_reg;
    cnt_lt_curr_next = cnt_lt_curr_reg;
    cnt_lt_foll_next = cnt_lt_foll_reg;
    bw_next          = bw_reg;
    pass_next        = pass_reg;
    idx_next         = idx_reg;
    half_next        = half_reg;
    half_valid_next  = half_valid_reg;
    done             = 1'b0;
    rec_en           = 1'b0;
    rec_addr         = bw_reg;
    rec_wdata        = 64'd0;

    case (state_reg)
      P_IDLE: begin
        if (init) begin
          cnt_before_next  = 5'd0;
          cnt_after_next   = 5'd0;
          cnt_foll_next    = 5'd0;
          cnt_lt_curr_next = 5'd0;
          cnt_lt_foll_next = 5'd0;
          bw_next          = BE_BASE;
          half_valid_next  = 1'b0;
        end
        if (st_start || lt_start) begin
          idx_next   = 5'd0;
          pass_next  = 2'd0;
          state_next = st_start ? P_ST : P_LT;
        end

        // Close the list with a half-filled word
        if (flush && half_valid_reg) begin
          rec_en          = 1'b1;
          rec_addr        = bw_reg;
          rec_wdata       = {32'd0, half_reg};
          bw_next         = bw_reg + 9'd1;
          half_valid_next = 1'b0;
        end
      end

      // Before, after and follow passes over the short-term set
      P_ST: begin
        if (st_take) begin
          push_values(st_poc_reg, 32'd0, 1'b0, half_valid_reg, half_reg, bw_reg);
          case (pass_reg)
            2'd0: cnt_before_next = cnt_before_reg + 5'd1;
            2'd1: cnt_after_next = cnt_after_reg + 5'd1;
            default: cnt_foll_next = cnt_foll_reg + 5'd1;
          endcase
        end
        idx_next = idx_reg + 5'd1;
        if (idx_reg == 5'd15) begin
          idx_next  = 5'd0;
          pass_next = pass_reg + 2'd1;
          if (pass_reg == 2'd2) begin
            done       = 1'b1;
            state_next = P_IDLE;
          end
        end
      end

      // Current and follow passes over the long-term entries
      P_LT: begin
        if (lt_take) begin
          push_values(lt_rd_poc, lt_e_flag, 1'b1, half_valid_reg, half_reg, bw_reg);
          if (pass_reg == 2'd0) begin
            cnt_lt_curr_next = cnt_lt_curr_reg + 5'd1;
          end else begin
            cnt_lt_foll_next = cnt_lt_foll_reg + 5'd1;
          end
        end
        idx_next = idx_reg + 5'd1;
        if (idx_reg == 5'd15) begin
          idx_next  = 5'd0;
          pass_next = pass_reg + 2'd1;
          if (pass_reg == 2'd1) begin
            done       = 1'b1;
            state_next = P_IDLE;
          end
        end
      end
      default: state_next = P_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg       <= P_IDLE;
      cnt_before_reg  <= 5'd0;
      cnt_after_reg   <= 5'd0;
      cnt_foll_reg    <= 5'd0;
      cnt_lt_curr_reg <= 5'd0;
      cnt_lt_foll_reg <= 5'd0;
      bw_reg          <= BE_BASE;
      pass_reg        <= 2'd0;
      idx_reg         <= 5'd0;
      half_reg        <= 32'd0;
      half_valid_reg  <= 1'b0;
      st_poc_reg      <= 32'd0;
    end else begin
      state_reg       <= state_next;
      cnt_before_reg  <= cnt_before_next;
      cnt_after_reg   <= cnt_after_next;
      cnt_foll_reg    <= cnt_foll_next;
      cnt_lt_curr_reg <= cnt_lt_curr_next;
      cnt_lt_foll_reg <= cnt_lt_foll_next;
      bw_reg          <= bw_next;
      pass_reg        <= pass_next;
      idx_reg         <= idx_next;
      half_reg        <= half_next;
      half_valid_reg  <= half_valid_next;
      st_poc_reg      <= st_poc_next;
    end
  end

endmodule
