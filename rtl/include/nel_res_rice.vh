// Rice parameter tables of coeff_abs_level_remaining
// Included inside the residual bypass modules that prepare or walk remaining-level codes.

  // Suffix length of a code for its prefix ones and Rice parameter
  function [5:0] suffix_length_of;
    input [5:0] code_prefix;
    input [3:0] code_rice;
    suffix_length_of = (code_prefix <= 6'd3) ? {2'd0, code_rice} :
        code_prefix - 6'd3 + {2'd0, code_rice};
  endfunction

  // Flag whether a code that ends with suffix bits v in its last four raises the Rice
  // parameter r. Up to r of 4 the four bits hold the whole suffix. Above it only two
  // prefix ones with a suffix of all ones in the bits above the four can raise it,
  // and the walk checks those upper bits apart.
  function raise_bit;
    input [5:0] code_prefix;
    input integer r;
    input [1:0] code_base;
    input integer v;
    integer low;
    begin
      low = v + {30'd0, code_base};
      if (code_prefix >= 6'd3) raise_bit = 1'b1;
      else if (r <= 4) raise_bit = (low + ({30'd0, code_prefix[1:0]} << r)) > (3 << r);
      else raise_bit = (code_prefix == 6'd2) && (low > 16);
    end
  endfunction

  // Flag the suffix values whose level raises the Rice parameter, which is
  // one-hot, so the tables built from registers need no shift by a binary count
  function [15:0] raise_table_hot;
    input [5:0] code_prefix;
    input [RICE_VALUES-1:0] code_rice;
    input [1:0] code_base;
    integer v, r;
    begin
      for (v = 0; v < 16; v = v + 1) begin
        raise_table_hot[v] = (code_prefix >= 6'd3);
        for (r = 0; r < RICE_VALUES; r = r + 1) begin
          raise_table_hot[v] = raise_table_hot[v] ||
              (code_rice[r] && raise_bit(code_prefix, r, code_base, v));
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

  // Prefix ones from which a finished code can give a level above level_max,
  // one 6-bit entry per Rice parameter and never above ones_max. The largest
  // value is (ones + 1) x 2^rice - 1 below four ones, and 2^(ones - 2 + rice)
  // + 2^(rice + 1) - 1 from four on, and the largest base level is 3.
  function [6*RICE_VALUES-1:0] risky_ones_table;
    input integer level_max;
    input integer ones_max;
    integer r, n;
    reg [63:0] largest;
    reg found;
    begin
      risky_ones_table = {6 * RICE_VALUES{1'b0}};
      for (r = 0; r < RICE_VALUES; r = r + 1) begin
        found = 1'b0;
        for (n = 0; n <= ones_max; n = n + 1) begin
          if (n < 4) largest = ({32'd0, n + 1} << r) - 64'd1;
          else largest = (64'd1 << (n - 2 + r)) + (64'd2 << r) - 64'd1;
          if (!found && ((n == ones_max) || (largest + 64'd3 > {32'd0, level_max}))) begin
            risky_ones_table[6*r+:6] = n[5:0];
            found = 1'b1;
          end
        end
      end
    end
  endfunction
