// Residual sig_coeff_flag context
`include "nel_defs.vh"

module nel_res_sigctx (
    input  wire [           2:0] log2_size,
    input  wire                  chroma,
    input  wire                  ts_ctx,
    input  wire [           1:0] scan,
    input  wire                  sb_dc,
    input  wire [           1:0] xp,
    input  wire [           1:0] yp,
    input  wire [           1:0] prev_csbf,
    output wire [`NEL_CTX_W-1:0] ctx
);

  localparam [`NEL_CTX_W-1:0] CHROMA_BASE = 8'd27;

  reg  [4:0] sig_ctx;
  reg  [3:0] map_4x4;
  reg  [1:0] pattern;
  wire [2:0] pos_sum = {1'b0, xp} + {1'b0, yp};

  // Look up ctxIdxMap for 4x4 blocks
  always @(*) begin
    case ({
      yp, xp
    })
      4'd0: map_4x4 = 4'd0;
      4'd1: map_4x4 = 4'd1;
      4'd2: map_4x4 = 4'd4;
      4'd3: map_4x4 = 4'd5;
      4'd4: map_4x4 = 4'd2;
      4'd5: map_4x4 = 4'd3;
      4'd6: map_4x4 = 4'd4;
      4'd7: map_4x4 = 4'd5;
      4'd8: map_4x4 = 4'd6;
      4'd9: map_4x4 = 4'd6;
      4'd10: map_4x4 = 4'd8;
      4'd11: map_4x4 = 4'd8;
      4'd12: map_4x4 = 4'd7;
      4'd13: map_4x4 = 4'd7;
      4'd14: map_4x4 = 4'd8;
      default: map_4x4 = 4'd8;
    endcase
  end

  // Select the neighbour pattern
  always @(*) begin
    case (prev_csbf)
      2'd0: pattern = (pos_sum == 3'd0) ? 2'd2 : (pos_sum < 3'd3) ? 2'd1 : 2'd0;
      2'd1: pattern = (yp == 2'd0) ? 2'd2 : (yp == 2'd1) ? 2'd1 : 2'd0;
      2'd2: pattern = (xp == 2'd0) ? 2'd2 : (xp == 2'd1) ? 2'd1 : 2'd0;
      default: pattern = 2'd2;
    endcase
  end

  // Add the size and position offsets
  always @(*) begin
    if (ts_ctx) begin
      sig_ctx = 5'd0;
    end else if (log2_size == 3'd2) begin
      sig_ctx = {1'b0, map_4x4};
    end else if (sb_dc && (pos_sum == 3'd0)) begin
      sig_ctx = 5'd0;
    end else if (!chroma) begin
      sig_ctx = {3'd0, pattern} + ((!sb_dc) ? 5'd3 : 5'd0) +
          ((log2_size == 3'd3) ? ((scan == 2'd0) ? 5'd9 : 5'd15) : 5'd21);
    end else begin
      sig_ctx = {3'd0, pattern} + ((log2_size == 3'd3) ? 5'd9 : 5'd12);
    end
  end

  // Take the transform-skip context as a base with a zero offset. The block's select is a
  // register, so it joins the first choice of the offset and adds no stage after the
  // position logic.
  wire [`NEL_CTX_W-1:0] base = ts_ctx ? (`NEL_CTX_SIG_TS + {7'd0, chroma}) :
      (`NEL_CTX_SIG + (chroma ? CHROMA_BASE : 8'd0));

  assign ctx = base + {3'd0, sig_ctx};

endmodule
