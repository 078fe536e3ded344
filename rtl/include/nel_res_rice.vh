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
