// ============================================================================
// mrx_lzc_product_harness.v : leading-zero count of registered products
// ============================================================================

module mrx_lzc_product_harness #(
    parameter integer LANES     = 2,
    parameter integer OPERAND_W = 16
) (
    input  wire                         clk,
    input  wire [  OPERAND_W*LANES-1:0] in_a,
    input  wire [  OPERAND_W*LANES-1:0] in_b,
    output wire [2*OPERAND_W*LANES-1:0] out_product,
    output wire [          6*LANES-1:0] out_count,
    output wire [                  5:0] out_plain_count
);

  localparam integer PRODUCT_W = 2 * OPERAND_W;

  // --------------------------------------------------------------------------
  // Array lanes
  // --------------------------------------------------------------------------
  reg  [OPERAND_W-1:0] operand_a_reg[0:LANES-1];
  reg  [OPERAND_W-1:0] operand_b_reg[0:LANES-1];
  reg  [PRODUCT_W-1:0] product_reg  [0:LANES-1];
  reg  [          5:0] count_reg    [0:LANES-1];
  wire [          5:0] count        [0:LANES-1];
  /* verilator lint_off UNUSEDSIGNAL */
  wire                 zero         [0:LANES-1];
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin : p_array
    integer index;

    for (index = 0; index < LANES; index = index + 1) begin
      operand_a_reg[index] <= in_a[OPERAND_W*index+:OPERAND_W];
      operand_b_reg[index] <= in_b[OPERAND_W*index+:OPERAND_W];
      product_reg[index]   <= operand_a_reg[index] * operand_b_reg[index];
      count_reg[index]     <= count[index];
    end
  end

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      mrx_lzc #(
          .WIDTH  (PRODUCT_W),
          .COUNT_W(6)
      ) u_lzc (
          .value(product_reg[lane]),
          .count(count[lane]),
          .zero (zero[lane])
      );

      assign out_product[PRODUCT_W*lane+:PRODUCT_W] = product_reg[lane];
      assign out_count[6*lane+:6]                   = count_reg[lane];
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Plain-register lane
  // --------------------------------------------------------------------------
  reg  [OPERAND_W-1:0] plain_a_reg;
  reg  [OPERAND_W-1:0] plain_b_reg;
  reg  [PRODUCT_W-1:0] plain_product_reg;
  reg  [          5:0] plain_count_reg;
  wire [          5:0] plain_count;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                 plain_zero;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin : p_plain
    plain_a_reg       <= in_a[OPERAND_W-1:0];
    plain_b_reg       <= in_b[OPERAND_W-1:0];
    plain_product_reg <= plain_a_reg * plain_b_reg;
    plain_count_reg   <= plain_count;
  end

  mrx_lzc #(
      .WIDTH  (PRODUCT_W),
      .COUNT_W(6)
  ) u_plain_lzc (
      .value(plain_product_reg),
      .count(plain_count),
      .zero (plain_zero)
  );

  assign out_plain_count = plain_count_reg;

endmodule
