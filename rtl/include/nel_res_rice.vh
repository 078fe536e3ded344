// Rice parameter tables of coeff_abs_level_remaining
// Included inside the residual bypass modules that prepare or walk remaining-level codes.

  // Suffix length of a code for its prefix ones and Rice parameter
  function [5:0] suffix_length_of;
    input [5:0] code_prefix;
    input [2:0] code_rice;
    suffix_length_of = (code_prefix <= 6'd3) ? {3'd0, code_rice} :
        code_prefix - 6'd3 + {3'd0, code_rice};
  endfunction

  // Flag the suffix values whose level raises the Rice parameter
  function [15:0] raise_table;
    input [5:0] code_prefix;
    input [2:0] code_rice;
    input [1:0] code_base;
    integer v;
    begin
      for (v = 0; v < 16; v = v + 1) begin
        raise_table[v] = (code_prefix >= 6'd3) ||
            (({3'd0, v[3:0]} + {5'd0, code_base} + ({5'd0, code_prefix[1:0]} << code_rice)) >
            ({4'd0, 3'd3} << code_rice));
      end
    end
  endfunction

  // Same as raise_table, with the Rice parameter one-hot, so the tables built
  // from registers need no shift by a binary count
  function [15:0] raise_table_hot;
    input [5:0] code_prefix;
    input [RICE_VALUES-1:0] code_rice;
    input [1:0] code_base;
    integer v, r;
    begin
      for (v = 0; v < 16; v = v + 1) begin
        raise_table_hot[v] = (code_prefix >= 6'd3);
        for (r = 0; r < RICE_VALUES; r = r + 1) begin
          raise_table_hot[v] = raise_table_hot[v] || (code_rice[r] &&
              (({3'd0, v[3:0]} + {5'd0, code_base} + ({5'd0, code_prefix[1:0]} << r)) >
              ({4'd0, 3'd3} << r)));
        end
      end
    end
  endfunction

  // Prefix ones at which the smallest value of a code plus the smallest base
  // level of 1 passes level_max, one 6-bit entry per Rice parameter. From four
  // ones on, the suffix has ones - 3 + rice bits, so the value is at least
  // 2^(ones - 3 + rice) + 2^(rice + 1).
  function [6*RICE_VALUES-1:0] limit_ones_table;
    input integer level_max;
    integer r, n;
    reg [63:0] ones;
    reg [63:0] smallest;
    reg found;
    begin
      limit_ones_table = {6 * RICE_VALUES{1'b0}};
      for (r = 0; r < RICE_VALUES; r = r + 1) begin
        found = 1'b0;
        for (n = 1; n < 40; n = n + 1) begin
          ones = {32'd0, n};
          if (n < 4) smallest = ones << r;
          else smallest = (64'd1 << (n - 3 + r)) + (64'd2 << r);
          if (!found && (smallest >= {32'd0, level_max})) begin
            limit_ones_table[6*r+:6] = n[5:0];
            found = 1'b1;
          end
        end
      end
    end
  endfunction
