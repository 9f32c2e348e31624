// ============================================================================
// mrx_ls_norm.v : sign fold and bit length of CPE sums
// ============================================================================

module mrx_ls_norm #(
    parameter integer     WIDTH  = 37,
    parameter       [5:0] NORM_W = 6'd14
) (
    input  wire [WIDTH-1:0] x,
    input  wire [WIDTH-1:0] y,
    output wire             fold,
    output wire             zero,
    output wire             left,
    output wire [      5:0] shift,
    output wire [WIDTH-1:0] folded_x,
    output wire [WIDTH-1:0] folded_y
);

  // A negative X turns the pair by half a turn, so the CORDIC starts with X >= 0
  wire [WIDTH-1:0] negated_x = -x;
  wire [WIDTH-1:0] negated_y = -y;
  wire [WIDTH-1:0] magnitude_y = y[WIDTH-1] ? negated_y : y;
  wire [      5:0] leading_zeros;

  assign fold = x[WIDTH-1];
  assign folded_x = fold ? negated_x : x;
  assign folded_y = fold ? negated_y : y;

  mrx_lzc #(
      .WIDTH  (WIDTH),
      .COUNT_W(6)
  ) u_lzc (
      .value(folded_x | magnitude_y),
      .count(leading_zeros),
      .zero (zero)
  );

  // Shift that brings the bit length of abs(x) OR abs(y) to NORM_W
  wire [5:0] bit_length = WIDTH[5:0] - leading_zeros;

  assign left  = (bit_length < NORM_W);
  assign shift = (bit_length > NORM_W) ? bit_length - NORM_W : NORM_W - bit_length;

endmodule
