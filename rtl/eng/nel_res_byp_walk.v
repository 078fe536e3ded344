// Residual bypass pattern walk
`include "nel_defs.vh"

module nel_res_byp_walk (
    input  wire [ 1:0] group_kind,
    input  wire [ 3:0] s2_byp_bits,
    input  wire [ 2:0] s2_byp_n,
    input  wire [ 2:0] count,
    input  wire        count_fit,
    input  wire [ 4:0] signs,
    input  wire [ 3:0] sign_bins,
    input  wire        suffix,
    input  wire [ 5:0] prefix,
    input  wire        group_error,
    input  wire [ 5:0] suffix_left,
    input  wire [ 3:0] suffix_low,
    input  wire        suffix_upper,
    input  wire [ 3:0] rice,
    input  wire [ 3:0] rice_cap,
    input  wire [14:0] rice_hot,
    input  wire [14:0] rice_up_hot,
    input  wire        first_last,
    input  wire        second_last,
    input  wire [ 1:0] second_base,
    input  wire [23:0] suffix_lengths,
    input  wire [63:0] raises,
    output reg  [ 2:0] byp_used,
    output reg         byp_done,
    output wire [ 4:0] leaf_signs,
    output wire        leaf_suffix,
    output wire [ 5:0] leaf_prefix,
    output wire [ 5:0] leaf_suffix_left,
    output wire        leaf_error,
    output wire [ 2:0] leaf_count,
    output wire [ 3:0] leaf_bits,
    output wire        leaf_closed,
    output wire [ 2:0] leaf_ones,
    output wire        first_end,
    output wire [ 5:0] first_prefix,
    output wire [ 2:0] first_count,
    output wire [ 3:0] first_bits,
    output wire        first_raise,
    output wire        second_end,
    output wire [ 1:0] second_prefix,
    output wire [ 3:0] second_suffix,
    output wire        second_raise
);

  localparam [1:0] GROUP_COUNT = 2'd1;
  localparam [1:0] GROUP_REM = 2'd2;
  localparam RICE_VALUES = 15;
  localparam NODES = 31;
  localparam LENGTH_W = 6;
  localparam RAISE_W = 16;

  `include "nel_res_rice.vh"

  // Stop a code at the prefix one that leaves no level within 16 bits
  localparam LEVEL_MAX = 32768;
  localparam [6*RICE_VALUES-1:0] LIMIT_ONES = limit_ones_table(LEVEL_MAX);

  // Unpack the tables prepared at the previous edge
  reg [LENGTH_W-1:0] length_at[0:3];
  reg [RAISE_W-1:0] raise_at[0:3];
  integer p;
  always @(*) begin
    for (p = 0; p < 4; p = p + 1) begin
      length_at[p] = suffix_lengths[p*LENGTH_W+:LENGTH_W];
      raise_at[p]  = raises[p*RAISE_W+:RAISE_W];
    end
  end

  // Flag the prefix bins that reach the limit by their place in the cycle,
  // and look up the raise of a second code for both Rice parameters it can
  // have, which keeps counters and sums out of the walk. The limit of the
  // current code is picked by its one-hot Rice parameter. A second code has
  // at most three prefix ones in the cycle, which only the limit of 2 at Rice
  // parameter 14 can reach, so the stop search flags that case apart.
  reg [ 4:0] limit_before;
  reg [15:0] second_raise_keep[0:3];
  reg [15:0] second_raise_up  [0:3];
  integer e, l;
  always @(*) begin
    limit_before[0] = 1'b0;
    for (e = 0; e < 4; e = e + 1) begin
      limit_before[e+1] = 1'b0;
      for (l = 0; l < RICE_VALUES; l = l + 1) begin
        limit_before[e+1] = limit_before[e+1] ||
            (rice_hot[l] && (prefix + e[5:0] + 6'd1 >= LIMIT_ONES[6*l+:6]));
      end
      second_raise_keep[e] = raise_table_hot(e[5:0], rice_hot, second_base);
      second_raise_up[e]   = raise_table_hot(e[5:0], rice_up_hot, second_base);
    end
  end

  // Flag the registered state for the stop search
  reg [3:0] suffix_left_is;
  reg [4:0] rice_below;
  reg [3:0] rice_is;
  reg [3:0] length_is[0:3];
  integer f, g;
  always @(*) begin
    rice_below[0] = 1'b0;
    for (f = 0; f < 4; f = f + 1) begin
      suffix_left_is[f] = (suffix_left == f[5:0] + 6'd1);
      rice_is[f] = (rice == f[3:0]);
      rice_below[f+1] = rice_is[f];
      for (g = 0; g < 4; g = g + 1) begin
        length_is[f][g] = (length_at[f] == g[5:0]);
      end
    end
  end

  // Find where each pattern of the four bins stops, without counters, so
  // that only flags of the registered state remain once the bins are fixed.
  // A stop is an error, the end of the last code, or the end of the second
  // code of the cycle.
  reg [3:0] stop_hot[0:15];
  reg [3:0] done_hot[0:15];
  reg [3:0] first_end_hot[0:15];
  reg [3:0] first_raise_hot[0:15];
  reg [3:0] second_end_hot[0:15];
  reg [3:0] second_error_hot[0:15];
  reg [3:0] first_ends;
  reg [3:0] first_raises;
  reg [3:0] suffix_value;
  reg signs_done;
  reg no_error;
  reg code_ends;
  reg rice_hit;
  reg [1:0] ones;
  integer q, s, i, m, r, first_zero, second_zero;
  always @(*) begin
    signs_done = 1'b0;
    no_error = 1'b0;
    code_ends = 1'b0;
    rice_hit = 1'b0;
    suffix_value = 4'd0;
    ones = 2'd0;
    first_zero = 4;
    second_zero = 4;
    for (q = 0; q < 16; q = q + 1) begin
      stop_hot[q] = 4'd0;
      done_hot[q] = 4'd0;
      second_end_hot[q] = 4'd0;
      second_error_hot[q] = 4'd0;
      first_ends = 4'd0;
      first_raises = 4'd0;
      for (s = 0; s < 4; s = s + 1) begin
        signs_done = ((s == 0) ? 1'b1 : sign_bins[s-1]) && !sign_bins[s];
        first_zero = 4;
        for (i = 3; i >= s; i = i - 1) begin
          if (((q >> (3 - i)) % 2) == 0) first_zero = i;
        end

        // Stop at the prefix bin that reaches the limit
        for (i = s; i < first_zero; i = i + 1) begin
          code_ends = signs_done && !suffix && limit_before[i-s+1] && !limit_before[i-s];
          stop_hot[q][i] = stop_hot[q][i] || code_ends;
        end

        // End the current code after its prefix zero and suffix
        if (first_zero < 4) begin
          ones = first_zero[1:0] - s[1:0];
          no_error = !limit_before[{1'b0, ones}];
          for (m = 0; first_zero + m < 4; m = m + 1) begin
            code_ends = signs_done && !suffix && no_error && length_is[ones][m];
            suffix_value = (m == 0) ? suffix_low : 4'd0;
            for (i = first_zero + 1; i <= first_zero + m; i = i + 1) begin
              suffix_value = {suffix_value[2:0], ((q >> (3 - i)) % 2) == 1};
            end
            first_ends[first_zero+m] = first_ends[first_zero+m] || code_ends;
            first_raises[first_zero+m] = first_raises[first_zero+m] ||
                (code_ends && raise_at[ones][suffix_value]);
          end
        end

        // End the current code inside its suffix. Above Rice parameter 4 the suffix
        // bits above the last four are checked by suffix_upper.
        for (m = 0; s + m < 4; m = m + 1) begin
          code_ends = signs_done && suffix && suffix_left_is[m];
          suffix_value = suffix_low;
          for (i = s; i <= s + m; i = i + 1) begin
            suffix_value = {suffix_value[2:0], ((q >> (3 - i)) % 2) == 1};
          end
          first_ends[s+m] = first_ends[s+m] || code_ends;
          first_raises[s+m] = first_raises[s+m] ||
              (code_ends && suffix_upper && raise_at[0][suffix_value]);
        end
      end

      first_end_hot[q]   = first_ends;
      first_raise_hot[q] = first_raises;

      // Stop a next code at Rice parameter 14 at its second prefix one
      for (i = 0; i + 2 < 4; i = i + 1) begin
        rice_hit = first_raises[i] ? rice_hot[13] : rice_hot[14];
        code_ends = first_ends[i] && !first_last && rice_hit &&
            (((q >> (2 - i)) % 2) == 1) && (((q >> (1 - i)) % 2) == 1);
        stop_hot[q][i+2] = stop_hot[q][i+2] || code_ends;
        second_error_hot[q][i+2] = code_ends;
      end

      // Stop at the end of the last code, or at the end of the next one,
      // whose prefix stays short and whose suffix has the raised Rice length
      for (i = 0; i < 4; i = i + 1) begin
        stop_hot[q][i] = stop_hot[q][i] || (first_ends[i] && first_last);
        done_hot[q][i] = done_hot[q][i] || (first_ends[i] && first_last);
        second_zero = 4;
        for (m = 3; m > i; m = m - 1) begin
          if (((q >> (3 - m)) % 2) == 0) second_zero = m;
        end
        for (r = 0; second_zero + r < 4; r = r + 1) begin
          rice_hit = first_raises[i] ? rice_below[r] : rice_is[r];
          code_ends = first_ends[i] && !first_last && rice_hit;
          stop_hot[q][second_zero+r] = stop_hot[q][second_zero+r] || code_ends;
          second_end_hot[q][second_zero+r] = second_end_hot[q][second_zero+r] || code_ends;
          done_hot[q][second_zero+r] = done_hot[q][second_zero+r] || (code_ends && second_last);
        end
      end
    end
  end

  // Walk every pattern of the four bins from registered state. Node 0 is the
  // cycle start, and the children of node j are 2j+1 for bin 0 and 2j+2 for
  // bin 1, so the late bins only select among finished nodes. The code ends
  // and the raise of the first code come from the stop search, so no count
  // or sum of the walk decides a later node.
  reg [4:0] node_signs[0:NODES-1];
  reg node_suffix[0:NODES-1];
  reg [5:0] node_prefix[0:NODES-1];
  reg [5:0] node_suffix_left[0:NODES-1];
  reg [3:0] node_suffix_value[0:NODES-1];
  reg [3:0] node_rice[0:NODES-1];
  reg node_second[0:NODES-1];
  reg node_stopped[0:NODES-1];
  reg node_error[0:NODES-1];
  reg [2:0] node_count[0:NODES-1];
  reg [3:0] node_bits[0:NODES-1];
  reg node_closed[0:NODES-1];
  reg node_first_end[0:NODES-1];
  reg [5:0] node_first_prefix[0:NODES-1];
  reg [2:0] node_first_count[0:NODES-1];
  reg [3:0] node_first_bits[0:NODES-1];
  reg node_second_end[0:NODES-1];
  reg [1:0] node_second_prefix[0:NODES-1];
  reg [3:0] node_second_suffix[0:NODES-1];
  reg [1:0] node_ones_index[0:NODES-1];
  reg [2:0] node_ones[0:NODES-1];
  reg node_first_raise[0:NODES-1];
  reg node_second_raise[0:NODES-1];

  integer j;
  reg bin;
  reg [1:0] depth;
  reg [3:0] node_id;
  reg [3:0] node_pattern;
  reg flat_end;
  reg [5:0] length;
  reg raise;
  reg code_end;
  always @(*) begin
    node_signs[0] = signs;
    node_suffix[0] = suffix;
    node_prefix[0] = prefix;
    node_suffix_left[0] = suffix_left;
    node_suffix_value[0] = suffix_low;
    node_rice[0] = rice;
    node_second[0] = 1'b0;
    node_stopped[0] = 1'b0;
    node_error[0] = 1'b0;
    node_count[0] = 3'd0;
    node_bits[0] = 4'd0;
    node_closed[0] = 1'b0;
    node_first_end[0] = 1'b0;
    node_first_prefix[0] = 6'd0;
    node_first_count[0] = 3'd0;
    node_first_bits[0] = 4'd0;
    node_second_end[0] = 1'b0;
    node_second_prefix[0] = 2'd0;
    node_second_suffix[0] = 4'd0;
    node_ones_index[0] = 2'd0;
    node_ones[0] = 3'd0;
    node_first_raise[0] = 1'b0;
    node_second_raise[0] = 1'b0;
    for (j = 1; j < NODES; j = j + 1) begin
      bin = ((j % 2) == 0);
      depth = (j < 3) ? 2'd0 : (j < 7) ? 2'd1 : (j < 15) ? 2'd2 : 2'd3;

      // Name the node by its bins, padded with zeros, to read the stop search
      node_id = j[3:0] + 4'd1;
      case (depth)
        2'd0: node_pattern = {node_id[0], 3'd0};
        2'd1: node_pattern = {node_id[1:0], 2'd0};
        2'd2: node_pattern = {node_id[2:0], 1'd0};
        default: node_pattern = node_id;
      endcase
      flat_end = node_second[(j-1)/2] ? second_end_hot[node_pattern][depth] :
          first_end_hot[node_pattern][depth];
      node_signs[j] = node_signs[(j-1)/2];
      node_suffix[j] = node_suffix[(j-1)/2];
      node_prefix[j] = node_prefix[(j-1)/2];
      node_suffix_left[j] = node_suffix_left[(j-1)/2];
      node_suffix_value[j] = node_suffix_value[(j-1)/2];
      node_rice[j] = node_rice[(j-1)/2];
      node_second[j] = node_second[(j-1)/2];
      node_stopped[j] = node_stopped[(j-1)/2];
      node_error[j] = node_error[(j-1)/2];
      node_count[j] = node_count[(j-1)/2];
      node_bits[j] = node_bits[(j-1)/2];
      node_closed[j] = node_closed[(j-1)/2];
      node_first_end[j] = node_first_end[(j-1)/2];
      node_first_prefix[j] = node_first_prefix[(j-1)/2];
      node_first_count[j] = node_first_count[(j-1)/2];
      node_first_bits[j] = node_first_bits[(j-1)/2];
      node_second_end[j] = node_second_end[(j-1)/2];
      node_second_prefix[j] = node_second_prefix[(j-1)/2];
      node_second_suffix[j] = node_second_suffix[(j-1)/2];
      node_ones_index[j] = node_ones_index[(j-1)/2];
      node_ones[j] = node_ones[(j-1)/2];
      node_first_raise[j] = node_first_raise[(j-1)/2];
      node_second_raise[j] = node_second_raise[(j-1)/2];
      code_end = 1'b0;
      length = 6'd0;

      // Consume signs, then prefix and suffix bins
      if (!node_stopped[(j-1)/2]) begin
        if (sign_bins[depth]) begin
          node_signs[j] = node_signs[(j-1)/2] - 5'd1;
        end else if (!node_suffix[(j-1)/2]) begin
          if (bin) begin
            node_ones_index[j] = node_ones_index[(j-1)/2] + {1'b0, !node_second[(j-1)/2]};
            node_ones[j] = node_ones[(j-1)/2] + {2'd0, !node_second[(j-1)/2]};
            node_prefix[j] = node_prefix[(j-1)/2] + 6'd1;
            if (node_second[(j-1)/2] ? second_error_hot[node_pattern][depth] :
                limit_before[node_ones[(j-1)/2]+3'd1]) begin
              node_error[j]   = 1'b1;
              node_stopped[j] = 1'b1;
            end
          end else begin
            length = node_second[(j-1)/2] ? {2'd0, node_rice[(j-1)/2]} : length_at[node_ones_index[(j-1)/2]];
            if (flat_end) begin
              code_end = 1'b1;
            end else begin
              node_suffix[j] = 1'b1;
              node_suffix_left[j] = length;
              node_suffix_value[j] = 4'd0;
            end
          end
        end else begin
          node_suffix_value[j] = {node_suffix_value[(j-1)/2][2:0], bin};
          node_count[j] = node_count[(j-1)/2] + 3'd1;
          node_bits[j] = {node_bits[(j-1)/2][2:0], bin};
          node_suffix_left[j] = node_suffix_left[(j-1)/2] - 6'd1;
          code_end = flat_end;
        end
      end

      // Close a code and fold its level into the Rice parameter
      if (!node_second[(j-1)/2]) raise = first_raise_hot[node_pattern][depth];
      else if (node_first_raise[j])
        raise = second_raise_up[node_prefix[j][1:0]][node_suffix_value[j]];
      else raise = second_raise_keep[node_prefix[j][1:0]][node_suffix_value[j]];
      if (code_end) begin
        if (!node_second[(j-1)/2]) begin
          node_first_end[j] = 1'b1;
          node_first_prefix[j] = node_prefix[j];
          node_first_count[j] = node_count[j];
          node_first_bits[j] = node_bits[j];
          node_first_raise[j] = raise;
          if (first_last) node_stopped[j] = 1'b1;
        end else begin
          node_second_end[j] = 1'b1;
          node_second_prefix[j] = node_prefix[j][1:0];
          node_second_suffix[j] = node_suffix_value[j];
          node_second_raise[j] = raise;
          node_stopped[j] = 1'b1;
        end
        if (raise && (node_rice[j] < rice_cap)) node_rice[j] = node_rice[j] + 4'd1;
        node_second[j] = 1'b1;
        node_suffix[j] = 1'b0;
        node_prefix[j] = 6'd0;
        node_suffix_value[j] = 4'd0;
        node_count[j] = 3'd0;
        node_bits[j] = 4'd0;
        node_closed[j] = 1'b1;
      end
    end
  end

  // Decide the use of each pattern from the bin count, so that the late bins
  // drive only the last selection. A group stopped by a prefix error never
  // completes, so the sub-block is not closed by the bins that follow it.
  reg [2:0] pattern_used[0:15];
  reg pattern_done[0:15];
  integer t, u;
  always @(*) begin
    for (t = 0; t < 16; t = t + 1) begin
      pattern_used[t] = s2_byp_n;
      pattern_done[t] = 1'b0;
      if (group_kind == GROUP_COUNT) begin
        pattern_used[t] = count_fit ? count : s2_byp_n;
        pattern_done[t] = count_fit;
      end else if (group_kind == GROUP_REM) begin
        for (u = 3; u >= 0; u = u - 1) begin
          if (stop_hot[t][u] && (u[2:0] < s2_byp_n)) begin
            pattern_used[t] = u[2:0] + 3'd1;
            pattern_done[t] = done_hot[t][u] && !group_error;
          end
        end
      end
    end
  end

  always @(*) begin
    byp_used = pattern_used[s2_byp_bits];
    byp_done = pattern_done[s2_byp_bits];
  end

  // Take the node reached after the valid bins
  reg [4:0] leaf;
  always @(*) begin
    case (s2_byp_n)
      3'd1: leaf = 5'd1 + {4'd0, s2_byp_bits[3]};
      3'd2: leaf = 5'd3 + {3'd0, s2_byp_bits[3:2]};
      3'd3: leaf = 5'd7 + {2'd0, s2_byp_bits[3:1]};
      default: leaf = 5'd15 + {1'd0, s2_byp_bits};
    endcase
  end

  assign leaf_signs = node_signs[leaf];
  assign leaf_suffix = node_suffix[leaf];
  assign leaf_prefix = node_prefix[leaf];
  assign leaf_suffix_left = node_suffix_left[leaf];
  assign leaf_error = node_error[leaf];
  assign leaf_count = node_count[leaf];
  assign leaf_bits = node_bits[leaf];
  assign leaf_closed = node_closed[leaf];
  assign leaf_ones = node_ones[leaf];
  assign first_end = node_first_end[leaf];
  assign first_prefix = node_first_prefix[leaf];
  assign first_count = node_first_count[leaf];
  assign first_bits = node_first_bits[leaf];
  assign first_raise = node_first_raise[leaf];
  assign second_end = node_second_end[leaf];
  assign second_prefix = node_second_prefix[leaf];
  assign second_suffix = node_second_suffix[leaf];
  assign second_raise = node_second_raise[leaf];

endmodule
