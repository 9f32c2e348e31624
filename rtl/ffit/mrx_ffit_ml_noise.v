// ============================================================================
// mrx_ffit_ml_noise.v : residual sums and noise estimate per bank
// ============================================================================

module mrx_ffit_ml_noise (
    input  wire        clk,
    input  wire        rst_n,
    // bank claims, pass ends and releases
    input  wire        claim_valid,
    input  wire        claim_bank,
    input  wire        pass_end,
    input  wire        done_bank,
    input  wire [47:0] pass_residual,
    input  wire [ 1:0] bank_quiet,
    input  wire        release_valid,
    input  wire        release_bank,
    // NOISE_SCALE and NOISE_SHIFT of both table banks
    input  wire [ 1:0] table_banks,
    input  wire [43:0] noise_both,
    // estimates
    output wire [ 1:0] noise_valid,
    output wire [63:0] bank_noise,
    output reg  [31:0] last_noise,
    output wire        busy
);

  // --------------------------------------------------------------------------
  // Residual sums, the carry of the low half enters a cycle later
  // --------------------------------------------------------------------------
  reg [31:0] residual_low_reg [0:1];
  reg [15:0] residual_high_reg[0:1];
  reg        residual_carry_reg;
  reg        residual_carry_bank_reg;
  wire [32:0] low_sum = {1'b0, residual_low_reg[done_bank]} + {1'b0, pass_residual[31:0]};

  always @(posedge clk) begin
    if (!rst_n) begin
      residual_low_reg[0]  <= 32'd0;
      residual_low_reg[1]  <= 32'd0;
      residual_high_reg[0] <= 16'd0;
      residual_high_reg[1] <= 16'd0;
      residual_carry_reg   <= 1'b0;
      residual_carry_bank_reg <= 1'b0;
    end else begin
      residual_carry_reg <= 1'b0;
      if (claim_valid) begin
        residual_low_reg[claim_bank]  <= 32'd0;
        residual_high_reg[claim_bank] <= 16'd0;
      end
      if (pass_end) begin
        residual_low_reg[done_bank]  <= low_sum[31:0];
        residual_high_reg[done_bank] <= residual_high_reg[done_bank] + pass_residual[47:32];
        residual_carry_reg           <= low_sum[32];
        residual_carry_bank_reg      <= done_bank;
      end
      if (residual_carry_reg)
        residual_high_reg[residual_carry_bank_reg] <= residual_high_reg[residual_carry_bank_reg] + 16'd1;
    end
  end

  // --------------------------------------------------------------------------
  // Noise: mantissa of R times NOISE_SCALE, shifted by its exponent less NOISE_SHIFT
  // --------------------------------------------------------------------------
  reg  [1:0] noise_valid_reg;
  reg  [31:0] noise_reg[0:1];
  reg  [4:0] noise_stage_reg;
  reg        noise_bank_reg;
  wire       noise_table_bank = table_banks[noise_bank_reg];
  wire [15:0] noise_scale = noise_table_bank ? noise_both[37:22] : noise_both[15:0];
  wire [ 5:0] noise_shift = noise_table_bank ? noise_both[43:38] : noise_both[21:16];
  wire [47:0] noise_residual = {residual_high_reg[noise_bank_reg], residual_low_reg[noise_bank_reg]};

  wire noise_start = (noise_stage_reg == 5'd0) & (|bank_quiet) & !residual_carry_reg & !pass_end;
  wire [5:0] leading;
  /* verilator lint_off UNUSEDSIGNAL */
  wire leading_zero;
  /* verilator lint_on UNUSEDSIGNAL */

  mrx_lzc #(
      .WIDTH  (48),
      .COUNT_W(6)
  ) u_lzc (
      .value(noise_residual),
      .count(leading),
      .zero (leading_zero)
  );

  reg [5:0] exponent_reg;
  reg [15:0] mantissa_reg;
  reg [31:0] scaled_reg;
  reg signed [7:0] shift_reg;
  wire [63:0] shifted = (shift_reg >= 0) ? {32'd0, scaled_reg} << shift_reg[5:0] :
      {32'd0, scaled_reg} >> (-shift_reg);
  wire [5:0] bit_length = 6'd48 - leading;

  always @(posedge clk) begin
    if (!rst_n) begin
      noise_stage_reg <= 5'd0;
      noise_bank_reg  <= 1'b0;
      noise_valid_reg <= 2'b00;
      last_noise      <= 32'd0;
      noise_reg[0]    <= 32'd0;
      noise_reg[1]    <= 32'd0;
    end else begin
      noise_stage_reg <= {noise_stage_reg[3:0], noise_start};
      if (noise_start) noise_bank_reg <= bank_quiet[0] ? 1'b0 : 1'b1;
      if (noise_stage_reg[0]) exponent_reg <= (bit_length > 6'd16) ? bit_length - 6'd16 : 6'd0;
      if (noise_stage_reg[1]) mantissa_reg <= noise_residual[exponent_reg+:16];
      if (noise_stage_reg[2]) begin
        scaled_reg <= mantissa_reg * noise_scale;
        shift_reg  <= $signed({2'b00, exponent_reg}) - $signed({2'b00, noise_shift});
      end
      if (noise_stage_reg[3]) begin
        noise_reg[noise_bank_reg] <= (shifted[63:32] != 32'd0) ? 32'hffffffff : shifted[31:0];
        last_noise <= (shifted[63:32] != 32'd0) ? 32'hffffffff : shifted[31:0];
      end
      if (noise_stage_reg[4]) noise_valid_reg[noise_bank_reg] <= 1'b1;
      if (release_valid) noise_valid_reg[release_bank] <= 1'b0;
    end
  end

  assign noise_valid = noise_valid_reg;
  assign bank_noise  = {noise_reg[1], noise_reg[0]};
  assign busy        = (noise_stage_reg != 5'd0) | residual_carry_reg;

endmodule
