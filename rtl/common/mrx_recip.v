// ============================================================================
// mrx_recip.v : table-seeded reciprocal with one Newton step
// ============================================================================

module mrx_recip #(
    parameter integer IN_W    = 32,
    parameter integer SHIFT_W = 7
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               in_valid,
    input  wire [   IN_W-1:0] in_value,
    input  wire [   IN_W-1:0] in_floor,
    output wire               out_valid,
    output wire [       15:0] out_mantissa,
    output wire [SHIFT_W-1:0] out_shift,
    output wire [       15:0] out_norm,
    output wire               out_low
);

  localparam integer LZ_W = $clog2(IN_W + 1);
  localparam integer NORM_W = 16;
  localparam integer SEED_W = 10;
  localparam integer INDEX_W = 6;
  localparam integer DELTA_W = 12;
  localparam integer STAGES = 7;
  localparam integer SHIFT_BASE_INT = IN_W + NORM_W - 1;
  localparam [SHIFT_W-1:0] SHIFT_BASE = SHIFT_BASE_INT[SHIFT_W-1:0];

  // --------------------------------------------------------------------------
  // Valid pipeline
  // --------------------------------------------------------------------------
  reg [STAGES-1:0] valid_reg;

  always @(posedge clk) begin
    if (!rst_n) valid_reg <= {STAGES{1'b0}};
    else valid_reg <= {valid_reg[STAGES-2:0], in_valid};
  end

  assign out_valid = valid_reg[STAGES-1];

  // --------------------------------------------------------------------------
  // Leading-zero count and range check
  // --------------------------------------------------------------------------
  wire [LZ_W-1:0] lz_count;
  wire            lz_zero;

  mrx_lzc #(
      .WIDTH  (IN_W),
      .COUNT_W(LZ_W)
  ) u_lzc (
      .value(in_value),
      .count(lz_count),
      .zero (lz_zero)
  );

  reg [IN_W-1:0] value_r0;
  reg [LZ_W-1:0] lz_r0;
  reg            low_r0;

  always @(posedge clk) begin
    value_r0 <= in_value;
    lz_r0    <= lz_count;
    low_r0   <= lz_zero | (in_value < in_floor);
  end

  // --------------------------------------------------------------------------
  // Normalization
  // --------------------------------------------------------------------------
  // Bits below the 16-bit mantissa are dropped, so the result truncates
  /* verilator lint_off UNUSEDSIGNAL */
  wire [   IN_W-1:0] value_shifted = value_r0 << lz_r0;
  /* verilator lint_on UNUSEDSIGNAL */

  reg  [ NORM_W-1:0] norm_r1;
  reg  [SHIFT_W-1:0] shift_r1;
  reg                low_r1;

  always @(posedge clk) begin
    norm_r1  <= value_shifted[IN_W-1-:NORM_W];
    shift_r1 <= SHIFT_BASE - {{(SHIFT_W - LZ_W) {1'b0}}, lz_r0};
    low_r1   <= low_r0;
  end

  // --------------------------------------------------------------------------
  // Seed lookup
  // --------------------------------------------------------------------------
  wire [SEED_W-1:0] seed_rom;

  mrx_recip_seed u_seed (
      .index(norm_r1[NORM_W-2-:INDEX_W]),
      .seed (seed_rom)
  );

  reg [ NORM_W-1:0] norm_r2;
  reg [ SEED_W-1:0] seed_r2;
  reg [SHIFT_W-1:0] shift_r2;
  reg               low_r2;

  always @(posedge clk) begin
    norm_r2  <= norm_r1;
    seed_r2  <= seed_rom;
    shift_r2 <= shift_r1;
    low_r2   <= low_r1;
  end

  // --------------------------------------------------------------------------
  // Newton step, d * x0
  // --------------------------------------------------------------------------
  reg  [      DELTA_W-1:0] product_r3;
  reg  [       NORM_W-1:0] norm_r3;
  reg  [       SEED_W-1:0] seed_r3;
  reg  [      SHIFT_W-1:0] shift_r3;
  reg                      low_r3;

  // Only bits 20:9 of the product feed the next stage
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NORM_W+SEED_W-1:0] product_full = norm_r2 * seed_r2;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    product_r3 <= product_full[SEED_W-1+:DELTA_W];
    norm_r3    <= norm_r2;
    seed_r3    <= seed_r2;
    shift_r3   <= shift_r2;
    low_r3     <= low_r2;
  end

  // --------------------------------------------------------------------------
  // Newton step, 2 - d * x0
  // --------------------------------------------------------------------------
  // The scaled product lies within 2^16 +- 528, so the difference from 2^16 is
  // formed modulo 2^12 from the low product bits alone.
  wire       [DELTA_W-1:0] delta_next = {DELTA_W{1'b0}} - product_r3;

  reg signed [DELTA_W-1:0] delta_r4;
  reg        [ NORM_W-1:0] norm_r4;
  reg        [ SEED_W-1:0] seed_r4;
  reg        [SHIFT_W-1:0] shift_r4;
  reg                      low_r4;

  always @(posedge clk) begin
    delta_r4 <= delta_next;
    norm_r4  <= norm_r3;
    seed_r4  <= seed_r3;
    shift_r4 <= shift_r3;
    low_r4   <= low_r3;
  end

  // --------------------------------------------------------------------------
  // Newton step, x0 * (2 - d * x0)
  // --------------------------------------------------------------------------
  reg signed [SEED_W+DELTA_W:0] correction_r5;
  reg        [      NORM_W-1:0] norm_r5;
  reg        [      SEED_W-1:0] seed_r5;
  reg        [     SHIFT_W-1:0] shift_r5;
  reg                           low_r5;

  always @(posedge clk) begin
    correction_r5 <= $signed({1'b0, seed_r4}) * delta_r4;
    norm_r5       <= norm_r4;
    seed_r5       <= seed_r4;
    shift_r5      <= shift_r4;
    low_r5        <= low_r4;
  end

  // --------------------------------------------------------------------------
  // Rounding to the output mantissa
  // --------------------------------------------------------------------------
  localparam integer SUM_W = SEED_W + NORM_W + 2;

  wire signed [SUM_W-1:0] newton_sum = $signed(
      {2'b00, seed_r5, {NORM_W{1'b0}}}
  ) + {{(SUM_W - SEED_W - DELTA_W - 1) {correction_r5[SEED_W+DELTA_W]}}, correction_r5};
  wire signed [SUM_W-1:0] newton_scaled = newton_sum >>> (SEED_W);

  reg [NORM_W-1:0] mantissa_r6;
  reg [NORM_W-1:0] norm_r6;
  reg [SHIFT_W-1:0] shift_r6;
  reg low_r6;

  always @(posedge clk) begin
    if (newton_scaled > $signed({{(SUM_W - NORM_W) {1'b0}}, {NORM_W{1'b1}}}))
      mantissa_r6 <= {NORM_W{1'b1}};
    else mantissa_r6 <= newton_scaled[NORM_W-1:0];
    norm_r6  <= norm_r5;
    shift_r6 <= shift_r5;
    low_r6   <= low_r5;
  end

  assign out_mantissa = mantissa_r6;
  assign out_shift    = shift_r6;
  assign out_norm     = norm_r6;
  assign out_low      = low_r6;

endmodule
