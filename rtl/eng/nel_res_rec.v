// Residual coefficient store and record writer
`include "nel_defs.vh"

module nel_res_rec (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        clr,
    input  wire [ 1:0] cidx,
    input  wire        lower,
    input  wire        ts_flag,
    input  wire        rdpcm,
    input  wire        rdpcm_dir,
    input  wire        wbank,
    input  wire        g1_we,
    input  wire [ 3:0] g1_slot,
    input  wire        g1_val,
    input  wire        g2_we,
    input  wire [ 3:0] g2_slot,
    input  wire        g2_val,
    input  wire [ 3:0] sign_we,
    input  wire [15:0] sign_slot,
    input  wire [ 3:0] sign_val,
    input  wire        lvl_we,
    input  wire        lvl_bank,
    input  wire [ 3:0] lvl_slot,
    input  wire [ 5:0] lvl_prefix,
    input  wire [ 3:0] lvl_rice,
    input  wire [15:0] lvl_acc,
    input  wire [ 1:0] lvl_base,
    input  wire        lvl2_we,
    input  wire [ 3:0] lvl2_slot,
    input  wire [ 5:0] lvl2_abs,
    input  wire        close_load,
    input  wire        close_we,
    input  wire [15:0] close_sig,
    input  wire [ 4:0] close_nsig,
    input  wire [ 2:0] close_xs,
    input  wire [ 2:0] close_ys,
    input  wire [ 3:0] close_first,
    input  wire        close_hidden,
    input  wire        rec_afull,
    output wire [ 1:0] bank_free,
    output wire        idle,
    output reg         rec_valid,
    output wire [ 1:0] rec_kind,
    output reg  [63:0] rec_data,
    output reg         rec_last,
    output wire        level_err
);

  localparam SLOTS = 16;
  localparam ABS_W = 16;
  localparam RANK_W = 4;
  localparam [1:0] W_IDLE = 2'd0;
  localparam [1:0] W_VAL = 2'd1;
  localparam [1:0] W_ERR = 2'd2;

  // Bank storage, entry b*16+r
  reg [2*SLOTS-1:0] g1_reg, g1_next;
  reg [2*SLOTS-1:0] g2_reg, g2_next;
  reg [2*SLOTS-1:0] sign_reg, sign_next;
  reg [2*SLOTS-1:0] rem_reg, rem_next;
  reg [2*SLOTS-1:0] over_reg, over_next;
  reg [2*SLOTS-1:0] edge_reg, edge_next;
  reg [2*SLOTS*ABS_W-1:0] abs_reg, abs_next;
  reg [1:0] closed_reg, closed_next;
  reg [31:0] sig_reg, sig_next;
  reg [2*SLOTS*RANK_W-1:0] rank_reg, rank_next;
  reg [9:0] nsig_reg, nsig_next;
  reg [5:0] xs_reg, xs_next;
  reg [5:0] ys_reg, ys_next;
  reg [7:0] first_reg, first_next;
  reg [1:0] hidden_reg, hidden_next;
  reg [3:0] cidx_reg, cidx_next;
  reg [1:0] lower_reg, lower_next;
  reg [1:0] ts_reg, ts_next;
  reg [1:0] rdpcm_reg, rdpcm_next;
  reg [1:0] rdir_reg, rdir_next;

  // Writer state
  reg [1:0] state_reg, state_next;
  reg rbank_reg, rbank_next;
  reg [1:0] word_reg, word_next;
  reg [15:0] neg_reg, neg_next;
  reg err_reg, err_next;
  reg drain_reg;

  // Bank writes of the decided bins, applied one cycle later
  reg bin_bank_reg;
  reg g1_we_reg;
  reg [3:0] g1_slot_reg;
  reg g1_val_reg;
  reg g2_we_reg;
  reg [3:0] g2_slot_reg;
  reg g2_val_reg;
  reg [3:0] sign_we_reg;
  reg [15:0] sign_slot_reg;
  reg [3:0] sign_val_reg;
  reg [1:0] close_reg;

  // Range and parity of the bank read in the next cycle, and the next value word
  reg range_bad_reg;
  reg parity_reg;
  reg [63:0] value_reg;

  // Count a bank whose close is still in flight as closed
  wire [1:0] closed_view = closed_reg | close_reg;

  // Compute the absolute level of a finished remaining code. The prefix limit
  // keeps its suffix within 14 bits, so the shift fits four bits, and the
  // accumulator holds no bit of an earlier code.
  reg [3:0] lvl_shift;
  reg [19:0] lvl_value;
  reg [19:0] lvl_abs;
  always @(*) begin
    lvl_shift = lvl_prefix[3:0] - 4'd3 + lvl_rice;
    if (lvl_prefix < 6'd4) begin
      lvl_value = ({14'd0, lvl_prefix} << lvl_rice) + {4'd0, lvl_acc};
    end else begin
      lvl_value = (20'd1 << lvl_shift) + (20'd2 << lvl_rice) + {4'd0, lvl_acc};
    end
    lvl_abs = lvl_value + {18'd0, lvl_base};
  end
  wire lvl_over = (lvl_abs > 20'd32767);
  wire lvl_edge = (lvl_abs == 20'd32768);

  // Read the bank being written out
  wire [15:0] rd_sig = rbank_reg ? sig_reg[31:16] : sig_reg[15:0];
  wire [4:0] rd_nsig = rbank_reg ? nsig_reg[9:5] : nsig_reg[4:0];
  wire [2:0] rd_xs = rbank_reg ? xs_reg[5:3] : xs_reg[2:0];
  wire [2:0] rd_ys = rbank_reg ? ys_reg[5:3] : ys_reg[2:0];
  wire [3:0] rd_first = rbank_reg ? first_reg[7:4] : first_reg[3:0];
  wire rd_hidden = rbank_reg ? hidden_reg[1] : hidden_reg[0];
  wire [1:0] rd_cidx = rbank_reg ? cidx_reg[3:2] : cidx_reg[1:0];
  wire rd_lower = rbank_reg ? lower_reg[1] : lower_reg[0];
  wire rd_ts = rbank_reg ? ts_reg[1] : ts_reg[0];
  wire rd_rdpcm = rbank_reg ? rdpcm_reg[1] : rdpcm_reg[0];
  wire rd_rdir = rbank_reg ? rdir_reg[1] : rdir_reg[0];
  wire [15:0] rd_g1 = rbank_reg ? g1_reg[31:16] : g1_reg[15:0];
  wire [15:0] rd_g2 = rbank_reg ? g2_reg[31:16] : g2_reg[15:0];
  wire [15:0] rd_sign_bank = rbank_reg ? sign_reg[31:16] : sign_reg[15:0];
  wire [15:0] rd_rem = rbank_reg ? rem_reg[31:16] : rem_reg[15:0];
  wire [SLOTS*RANK_W-1:0] rd_rank = rbank_reg ? rank_reg[2*SLOTS*RANK_W-1:SLOTS*RANK_W] :
      rank_reg[SLOTS*RANK_W-1:0];
  wire [SLOTS*ABS_W-1:0] rd_abs = rbank_reg ? abs_reg[2*SLOTS*ABS_W-1:SLOTS*ABS_W] :
      abs_reg[SLOTS*ABS_W-1:0];
  reg [1:0] rd_words;
  always @(*) begin
    if (rd_nsig <= 5'd4) rd_words = 2'd0;
    else if (rd_nsig <= 5'd8) rd_words = 2'd1;
    else if (rd_nsig <= 5'd12) rd_words = 2'd2;
    else rd_words = 2'd3;
  end

  // Take the signs still in flight, since a record can start in the cycle after its close
  reg [15:0] rd_sign;
  integer f;
  always @(*) begin
    rd_sign = rd_sign_bank;
    for (f = 0; f < 4; f = f + 1) begin
      if (sign_we_reg[f] && (bin_bank_reg == rbank_reg)) begin
        rd_sign[sign_slot_reg[f*4+:4]] = sign_val_reg[f];
      end
    end
  end

  // Form both signed levels of each slot of the read bank
  reg [SLOTS*ABS_W-1:0] level_pos;
  reg [SLOTS*ABS_W-1:0] level_neg;
  reg [15:0] neg_now;
  integer r;
  always @(*) begin
    for (r = 0; r < SLOTS; r = r + 1) begin
      if (rd_rem[r]) begin
        level_pos[r*ABS_W+:ABS_W] = rd_abs[r*ABS_W+:ABS_W];
        level_neg[r*ABS_W+:ABS_W] = ~rd_abs[r*ABS_W+:ABS_W] + 16'd1;
      end else begin
        level_pos[r*ABS_W+:ABS_W] = 16'd1 + {15'd0, rd_g1[r]} + {15'd0, rd_g2[r]};
        level_neg[r*ABS_W+:ABS_W] = 16'hffff - {15'd0, rd_g1[r]} - {15'd0, rd_g2[r]};
      end
      neg_now[r] = rd_sign[r] ^ (rd_hidden && parity_reg && (rd_first == r[3:0]));
    end
  end

  // Select the four values of the next word, the first one in the header cycle. The ranks
  // of the significant slots are distinct, so at most one slot matches each value and its
  // signed level can be picked directly.
  wire [1:0] value_index = (state_reg == W_VAL) ? word_reg + 2'd1 : 2'd0;
  wire [15:0] value_neg = (state_reg == W_VAL) ? neg_reg : neg_now;
  reg [SLOTS*ABS_W-1:0] level_signed;
  reg [63:0] value_word;
  reg [RANK_W-1:0] slot_rank;
  integer q;
  always @(*) begin
    for (r = 0; r < SLOTS; r = r + 1) begin
      level_signed[r*ABS_W+:ABS_W] = value_neg[r] ? level_neg[r*ABS_W+:ABS_W] :
          level_pos[r*ABS_W+:ABS_W];
    end
    value_word = 64'd0;
    for (q = 0; q < 4; q = q + 1) begin
      for (r = 0; r < SLOTS; r = r + 1) begin
        slot_rank = rd_rank[r*RANK_W+:RANK_W];
        if (rd_sig[r] && (slot_rank == {value_index, q[1:0]})) begin
          value_word[q*16+:16] = value_word[q*16+:16] | level_signed[r*ABS_W+:ABS_W];
        end
      end
    end
  end

  // Rank the significant slots of the closing sub-block, stored with its map. Each rank
  // adds the counts of aligned blocks below the slot, so the sum is a tree, not a chain.
  reg [8*2-1:0] pair_count;
  reg [4*3-1:0] quad_count;
  reg [RANK_W-1:0] octet_count;
  reg [SLOTS*RANK_W-1:0] close_rank;
  reg [RANK_W-1:0] rank_sum;
  integer c;
  always @(*) begin
    for (c = 0; c < 8; c = c + 1) begin
      pair_count[c*2+:2] = {1'b0, close_sig[2*c]} + {1'b0, close_sig[2*c+1]};
    end
    for (c = 0; c < 4; c = c + 1) begin
      quad_count[c*3+:3] = {1'b0, pair_count[4*c+:2]} + {1'b0, pair_count[4*c+2+:2]};
    end
    octet_count = {1'b0, quad_count[0+:3]} + {1'b0, quad_count[3+:3]};
    for (c = 0; c < SLOTS; c = c + 1) begin
      rank_sum = {RANK_W{1'b0}};
      if (c[3]) rank_sum = rank_sum + octet_count;
      if (c[2]) rank_sum = rank_sum + {1'b0, quad_count[((c>>2)-1)*3+:3]};
      if (c[1]) rank_sum = rank_sum + {2'b0, pair_count[((c>>1)-1)*2+:2]};
      if (c[0]) rank_sum = rank_sum + {3'b0, close_sig[c-1]};
      close_rank[c*RANK_W+:RANK_W] = rank_sum;
    end
  end

  wire start_ok = closed_view[rbank_reg] && !((lvl_we || lvl2_we) && (lvl_bank == rbank_reg)) &&
      !rec_afull;

  // Run the writer
  always @(*) begin
    state_next = state_reg;
    rbank_next = rbank_reg;
    word_next  = word_reg;
    neg_next   = neg_reg;
    err_next   = err_reg;
    rec_valid  = 1'b0;
    rec_last   = 1'b0;
    rec_data   = 64'd0;
    case (state_reg)
      W_IDLE: begin
        if (start_ok) begin
          if (range_bad_reg) begin
            err_next   = !drain_reg;
            state_next = W_ERR;
          end else begin
            rec_valid = 1'b1;
            rec_data[`NEL_REC_TYPE_W-1:0] = `NEL_REC_COEF;
            rec_data[`NEL_REC_LEN_MSB:`NEL_REC_LEN_LSB] = {10'd0, rd_words} + 12'd1;
            rec_data[21:20] = rd_cidx;
            rec_data[24:22] = rd_xs;
            rec_data[27:25] = rd_ys;
            rec_data[43:28] = rd_sig;
            rec_data[48:44] = rd_nsig;
            rec_data[49] = rd_ts;
            rec_data[50] = rd_lower;
            rec_data[51] = rd_rdpcm;
            rec_data[52] = rd_rdir;
            neg_next = neg_now;
            word_next = 2'd0;
            state_next = W_VAL;
          end
        end
      end
      W_VAL: begin
        rec_valid = 1'b1;
        rec_data  = value_reg;
        rec_last  = (word_reg == rd_words);
        word_next = word_reg + 2'd1;
        if (word_reg == rd_words) begin
          rbank_next = !rbank_reg;
          state_next = W_IDLE;
        end
      end
      default: begin
        state_next = W_ERR;
      end
    endcase
  end

  // Update bank storage
  integer s;
  always @(*) begin
    g1_next = g1_reg;
    g2_next = g2_reg;
    sign_next = sign_reg;
    rem_next = rem_reg;
    over_next = over_reg;
    edge_next = edge_reg;
    abs_next = abs_reg;
    closed_next = closed_reg;
    sig_next = sig_reg;
    rank_next = rank_reg;
    nsig_next = nsig_reg;
    xs_next = xs_reg;
    ys_next = ys_reg;
    first_next = first_reg;
    hidden_next = hidden_reg;
    cidx_next = cidx_reg;
    lower_next = lower_reg;
    ts_next = ts_reg;
    rdpcm_next = rdpcm_reg;
    rdir_next = rdir_reg;
    if (g1_we_reg) g1_next[{bin_bank_reg, g1_slot_reg}] = g1_val_reg;
    if (g2_we_reg) g2_next[{bin_bank_reg, g2_slot_reg}] = g2_val_reg;
    for (s = 0; s < 4; s = s + 1) begin
      if (sign_we_reg[s]) sign_next[{bin_bank_reg, sign_slot_reg[s*4+:4]}] = sign_val_reg[s];
    end
    if (lvl_we) begin
      rem_next[{lvl_bank, lvl_slot}] = 1'b1;
      over_next[{lvl_bank, lvl_slot}] = lvl_over;
      edge_next[{lvl_bank, lvl_slot}] = lvl_edge;
      abs_next[{lvl_bank, lvl_slot}*ABS_W+:ABS_W] = lvl_abs[ABS_W-1:0];
    end
    if (lvl2_we) begin
      rem_next[{lvl_bank, lvl2_slot}] = 1'b1;
      over_next[{lvl_bank, lvl2_slot}] = 1'b0;
      edge_next[{lvl_bank, lvl2_slot}] = 1'b0;
      abs_next[{lvl_bank, lvl2_slot}*ABS_W+:ABS_W] = {10'd0, lvl2_abs};
    end
    closed_next = closed_next | close_reg;
    if (close_load) begin
      sig_next[wbank*16+:16] = close_sig;
      rank_next[wbank*SLOTS*RANK_W+:SLOTS*RANK_W] = close_rank;
      nsig_next[wbank*5+:5] = close_nsig;
      xs_next[wbank*3+:3] = close_xs;
      ys_next[wbank*3+:3] = close_ys;
      first_next[wbank*4+:4] = close_first;
      hidden_next[wbank] = close_hidden;
      cidx_next[wbank*2+:2] = cidx;
      lower_next[wbank] = lower;
      ts_next[wbank] = ts_flag;
      rdpcm_next[wbank] = rdpcm;
      rdir_next[wbank] = rdpcm_dir;
    end
    if ((state_reg == W_VAL) && (word_reg == rd_words)) begin
      closed_next[rbank_reg] = 1'b0;
      g1_next[rbank_reg*16+:16] = 16'd0;
      g2_next[rbank_reg*16+:16] = 16'd0;
      sign_next[rbank_reg*16+:16] = 16'd0;
      rem_next[rbank_reg*16+:16] = 16'd0;
    end
  end

  // Check the bank that the writer reads in the next cycle from its next contents, so that
  // a record start waits on no level logic. Signs decided in this cycle are left out: a
  // record can start in the next cycle only when its sub-block ended without a remaining
  // level, and then no level of it can be out of range.
  wire [15:0] ahead_sig = rbank_next ? sig_next[31:16] : sig_next[15:0];
  wire ahead_hidden = rbank_next ? hidden_next[1] : hidden_next[0];
  wire [3:0] ahead_first = rbank_next ? first_next[7:4] : first_next[3:0];
  wire [15:0] ahead_g1 = rbank_next ? g1_next[31:16] : g1_next[15:0];
  wire [15:0] ahead_g2 = rbank_next ? g2_next[31:16] : g2_next[15:0];
  wire [15:0] ahead_sign = rbank_next ? sign_next[31:16] : sign_next[15:0];
  wire [15:0] ahead_rem = rbank_next ? rem_next[31:16] : rem_next[15:0];
  wire [15:0] ahead_over = rbank_next ? over_next[31:16] : over_next[15:0];
  wire [15:0] ahead_edge = rbank_next ? edge_next[31:16] : edge_next[15:0];
  wire [SLOTS*ABS_W-1:0] ahead_abs = rbank_next ? abs_next[2*SLOTS*ABS_W-1:SLOTS*ABS_W] :
      abs_next[SLOTS*ABS_W-1:0];
  reg ahead_parity;
  reg ahead_neg;
  reg ahead_bad;
  integer a;
  always @(*) begin
    ahead_parity = 1'b0;
    for (a = 0; a < SLOTS; a = a + 1) begin
      ahead_parity = ahead_parity ^ (ahead_sig[a] &&
          (ahead_rem[a] ? ahead_abs[a*ABS_W] : !(ahead_g1[a] ^ ahead_g2[a])));
    end
    ahead_bad = 1'b0;
    for (a = 0; a < SLOTS; a = a + 1) begin
      ahead_neg = ahead_sign[a] ^ (ahead_hidden && ahead_parity && (ahead_first == a[3:0]));
      if (ahead_sig[a] && ahead_rem[a] && ahead_over[a] && !(ahead_edge[a] && ahead_neg)) begin
        ahead_bad = 1'b1;
      end
    end
  end

  // Keep the banks closed before a clear and write them out, since their records were
  // complete before the error. The bank being filled is dropped, and the writer then
  // reads from the held write bank. A kept bank found out of range is dropped as well.
  wire keep = clr && (closed_view != 2'd0) && (state_reg != W_ERR);
  wire drop_all = !rst_n || (clr && !keep) || (drain_reg && (state_next == W_ERR));
  wire [2*SLOTS-1:0] keep_mask = {{SLOTS{closed_view[1]}}, {SLOTS{closed_view[0]}}};

  always @(posedge clk) begin
    if (drop_all) begin
      g1_reg <= {2 * SLOTS{1'b0}};
      g2_reg <= {2 * SLOTS{1'b0}};
      sign_reg <= {2 * SLOTS{1'b0}};
      rem_reg <= {2 * SLOTS{1'b0}};
      closed_reg <= 2'd0;
      state_reg <= W_IDLE;
      rbank_reg <= rst_n ? wbank : 1'b0;
      word_reg <= 2'd0;
      err_reg <= 1'b0;
      drain_reg <= 1'b0;
    end else if (keep) begin
      g1_reg <= g1_next & keep_mask;
      g2_reg <= g2_next & keep_mask;
      sign_reg <= sign_next & keep_mask;
      rem_reg <= rem_next & keep_mask;
      closed_reg <= closed_next & closed_view;
      state_reg <= state_next;
      rbank_reg <= rbank_next;
      word_reg <= word_next;
      err_reg <= 1'b0;
      drain_reg <= 1'b1;
    end else begin
      drain_reg <= drain_reg && !idle;
      g1_reg <= g1_next;
      g2_reg <= g2_next;
      sign_reg <= sign_next;
      rem_reg <= rem_next;
      closed_reg <= closed_next;
      state_reg <= state_next;
      rbank_reg <= rbank_next;
      word_reg <= word_next;
      err_reg <= err_next;
    end
  end

  // Delay the bank writes of the decided bins by one cycle. Those of the abort cycle are
  // dropped, as the bank they write is never kept.
  always @(posedge clk) begin
    if (!rst_n || clr) begin
      g1_we_reg   <= 1'b0;
      g2_we_reg   <= 1'b0;
      sign_we_reg <= 4'd0;
      close_reg   <= 2'd0;
    end else begin
      g1_we_reg   <= g1_we;
      g2_we_reg   <= g2_we;
      sign_we_reg <= sign_we;
      close_reg   <= {close_we && wbank, close_we && !wbank};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      range_bad_reg <= 1'b0;
      parity_reg <= 1'b0;
    end else begin
      range_bad_reg <= ahead_bad;
      parity_reg <= ahead_parity;
    end
  end

  // Data fields need no reset: they are written before a closed bank is read
  always @(posedge clk) begin
    over_reg <= over_next;
    edge_reg <= edge_next;
    abs_reg <= abs_next;
    sig_reg <= sig_next;
    rank_reg <= rank_next;
    nsig_reg <= nsig_next;
    xs_reg <= xs_next;
    ys_reg <= ys_next;
    first_reg <= first_next;
    hidden_reg <= hidden_next;
    cidx_reg <= cidx_next;
    lower_reg <= lower_next;
    ts_reg <= ts_next;
    rdpcm_reg <= rdpcm_next;
    rdir_reg <= rdir_next;
    neg_reg <= neg_next;
    value_reg <= value_word;
    bin_bank_reg <= wbank;
    g1_slot_reg <= g1_slot;
    g1_val_reg <= g1_val;
    g2_slot_reg <= g2_slot;
    g2_val_reg <= g2_val;
    sign_slot_reg <= sign_slot;
    sign_val_reg <= sign_val;
  end

  assign bank_free = ~closed_view;
  assign idle = (closed_view == 2'd0) && (state_reg == W_IDLE);
  assign rec_kind = `NEL_RK_WORD;
  assign level_err = err_reg;

endmodule
