// ============================================================================
// mrx_ffit_ml_rotate.v : ML phase ramp rotation, four-cycle pipeline
// ============================================================================

module mrx_ffit_ml_rotate (
    input  wire        clk,
    input  wire        enable,
    input  wire        conjugate,
    input  wire [11:0] angle_index,
    input  wire [31:0] data_in,
    output reg  [31:0] data_out
);

  localparam signed [33:0] HALF_ROUND = 34'sd8192;
  localparam integer FRACTION_W = 14;

  // --------------------------------------------------------------------------
  // Phasor lookup
  // --------------------------------------------------------------------------
  wire [ 1:0] quadrant = angle_index[11:10];
  wire [10:0] offset = {1'b0, angle_index[9:0]};
  wire [10:0] complement = 11'd1024 - offset;
  wire [14:0] sine_offset;
  wire [14:0] sine_complement;

  mrx_map_sine_rom u_rom_offset (
      .index(offset),
      .value(sine_offset)
  );

  mrx_map_sine_rom u_rom_complement (
      .index(complement),
      .value(sine_complement)
  );

  reg signed [15:0] cos_reg;
  reg signed [15:0] sin_reg;
  reg signed [15:0] in_i_reg;
  reg signed [15:0] in_q_reg;

  always @(posedge clk) begin
    if (enable) begin
      case (quadrant)
        2'd0: begin
          cos_reg <= $signed({1'b0, sine_complement});
          sin_reg <= conjugate ? -$signed({1'b0, sine_offset}) : $signed({1'b0, sine_offset});
        end
        2'd1: begin
          cos_reg <= -$signed({1'b0, sine_offset});
          sin_reg <= conjugate ? -$signed({1'b0, sine_complement}) : $signed({1'b0, sine_complement});
        end
        2'd2: begin
          cos_reg <= -$signed({1'b0, sine_complement});
          sin_reg <= conjugate ? $signed({1'b0, sine_offset}) : -$signed({1'b0, sine_offset});
        end
        default: begin
          cos_reg <= $signed({1'b0, sine_offset});
          sin_reg <= conjugate ? $signed({1'b0, sine_complement}) : -$signed({1'b0, sine_complement});
        end
      endcase
      in_i_reg <= data_in[15:0];
      in_q_reg <= data_in[31:16];
    end
  end

  // --------------------------------------------------------------------------
  // Products
  // --------------------------------------------------------------------------
  reg signed [31:0] product_ic_reg;
  reg signed [31:0] product_qs_reg;
  reg signed [31:0] product_is_reg;
  reg signed [31:0] product_qc_reg;

  // Operands hold between valid inputs, so the products need no enable
  always @(posedge clk) begin
    product_ic_reg <= in_i_reg * cos_reg;
    product_qs_reg <= in_q_reg * sin_reg;
    product_is_reg <= in_i_reg * sin_reg;
    product_qc_reg <= in_q_reg * cos_reg;
  end

  // --------------------------------------------------------------------------
  // Sums, rounding and saturation
  // --------------------------------------------------------------------------
  reg signed [32:0] sum_i_reg;
  reg signed [32:0] sum_q_reg;

  always @(posedge clk) begin
    sum_i_reg <= $signed({product_ic_reg[31], product_ic_reg}) -
        $signed({product_qs_reg[31], product_qs_reg});
    sum_q_reg <= $signed({product_is_reg[31], product_is_reg}) +
        $signed({product_qc_reg[31], product_qc_reg});
  end

  // Ties round away from zero
  function [15:0] round_saturate;
    input signed [32:0] value;
    reg signed [33:0] biased;
    reg signed [33:0] shifted;
    begin
      biased  = $signed({value[32], value}) + HALF_ROUND - {33'd0, value[32]};
      shifted = biased >>> FRACTION_W;
      if (shifted > 34'sd32767) round_saturate = 16'h7fff;
      else if (shifted < -34'sd32768) round_saturate = 16'h8000;
      else round_saturate = shifted[15:0];
    end
  endfunction

  always @(posedge clk) begin
    data_out <= {round_saturate(sum_q_reg), round_saturate(sum_i_reg)};
  end

endmodule
