// ============================================================================
// mrx_mul_split.v : signed multiply split over two stages
// ============================================================================

module mrx_mul_split #(
    parameter integer A_W = 24,
    parameter integer B_W = 16
) (
    input  wire                      clk,
    input  wire                      enable,
    input  wire signed [    A_W-1:0] a,
    input  wire signed [    B_W-1:0] b,
    output reg signed  [A_W+B_W-1:0] product
);

  localparam integer LO_W = B_W / 2;
  localparam integer HI_W = B_W - LO_W;

  wire signed [HI_W-1:0] b_high = b[B_W-1:LO_W];
  wire signed [LO_W:0] b_low = {1'b0, b[LO_W-1:0]};

  reg signed [A_W+HI_W-1:0] high_reg;
  reg signed [A_W+LO_W:0] low_reg;

  // Partial products
  always @(posedge clk) begin
    if (enable) begin
      high_reg <= a * b_high;
      low_reg  <= a * b_low;
    end
  end

  // Recombine
  always @(posedge clk) begin
    if (enable) begin
      product <= $signed({high_reg, {LO_W{1'b0}}}) +
          $signed({{(HI_W - 1) {low_reg[A_W+LO_W]}}, low_reg});
    end
  end

endmodule
