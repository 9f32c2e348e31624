// ============================================================================
// mrx_eq_solve.v : unbiased MMSE symbols and SINR from Gram terms
// ============================================================================

module mrx_eq_solve #(
    parameter integer NUM_LAYER = 2,
    parameter integer TAG_W     = 16
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    in_valid,
    input  wire [       TAG_W-1:0] in_tag,
    input  wire [16*NUM_LAYER-1:0] in_power,
    input  wire [            15:0] in_noise,
    input  wire [            15:0] in_noise_mant,
    input  wire [             4:0] in_noise_diff,
    input  wire [            31:0] in_cross,
    input  wire [            31:0] in_det,
    input  wire [32*NUM_LAYER-1:0] in_noise_power,
    input  wire [            31:0] in_noise_sq,
    input  wire [32*NUM_LAYER-1:0] in_z,
    input  wire [   NUM_LAYER-1:0] in_absent,
    input  wire [             3:0] rank_log2,
    output wire                    out_valid,
    output wire [       TAG_W-1:0] out_tag,
    output wire [32*NUM_LAYER-1:0] out_symbol,
    output wire [16*NUM_LAYER-1:0] out_sinr,
    output wire                    out_rank
);

  localparam integer L = NUM_LAYER;
  localparam integer N_W = 34;
  localparam integer SHIFT_W = 7;
  localparam integer STAGES = 13;
  localparam integer RECIP_LAT = 7;
  localparam integer ALIGN = RECIP_LAT - 1;

  // --------------------------------------------------------------------------
  // Valid and tag pipeline
  // --------------------------------------------------------------------------
  reg [STAGES-1:0] valid_reg;
  reg [TAG_W-1:0] tag_reg[0:STAGES-1];

  always @(posedge clk) begin
    if (!rst_n) valid_reg <= {STAGES{1'b0}};
    else valid_reg <= {valid_reg[STAGES-2:0], in_valid};
  end

  always @(posedge clk) begin : p_tag
    integer stage;

    tag_reg[0] <= in_tag;
    for (stage = 1; stage < STAGES; stage = stage + 1) tag_reg[stage] <= tag_reg[stage-1];
  end

  assign out_valid = valid_reg[STAGES-1];
  assign out_tag   = tag_reg[STAGES-1];

  // --------------------------------------------------------------------------
  // Bias terms, determinant and numerators
  // --------------------------------------------------------------------------
  reg [31:0] bias_u_r1[0:L-1];
  reg [31:0] bias_u_r2[0:L-1];
  reg [31:0] bias_v_r2[0:L-1];
  reg [15:0] noise_mant_r1;
  reg [4:0] noise_diff_r1, noise_diff_r2, noise_diff_r3;
  reg [31:0] det_r2;

  always @(posedge clk) begin : p_bias_delay
    integer lay;

    noise_mant_r1 <= in_noise_mant;
    noise_diff_r1 <= in_noise_diff;
    noise_diff_r2 <= noise_diff_r1;
    noise_diff_r3 <= noise_diff_r2;
    for (lay = 0; lay < L; lay = lay + 1) bias_u_r2[lay] <= bias_u_r1[lay];
  end
  wire rank_r3;
  // The numerators leave r3 as a low part of LOW_W bits with its borrow and
  // a high part, joined in the first stage of their delay line, so no stage
  // adds more than LOW_W + 1 bits.
  localparam integer LOW_W = N_W / 2;
  localparam integer HIGH_W = N_W - LOW_W;

  reg [LOW_W:0] num_i_low_r3[0:L-1];
  reg [LOW_W:0] num_q_low_r3[0:L-1];
  reg [HIGH_W-1:0] num_i_high_r3[0:L-1];
  reg [HIGH_W-1:0] num_q_high_r3[0:L-1];

  function automatic [LOW_W:0] low_difference;
    input [LOW_W-1:0] first;
    input [LOW_W-1:0] second;
    begin
      low_difference = {1'b0, first} - {1'b0, second};
    end
  endfunction

  generate
    if (L == 2) begin : g_two_layers
      wire signed [15:0] cross_i = in_cross[15:0];
      wire signed [15:0] cross_q = in_cross[31:16];
      wire signed [15:0] z0_i = in_z[15:0];
      wire signed [15:0] z0_q = in_z[31:16];
      wire signed [15:0] z1_i = in_z[47:32];
      wire signed [15:0] z1_q = in_z[63:48];

      reg signed [31:0] c_z1_ii_r1, c_z1_qq_r1, c_z1_iq_r1, c_z1_qi_r1;
      reg signed [31:0] c_z0_ii_r1, c_z0_qq_r1, c_z0_iq_r1, c_z0_qi_r1;
      reg [15:0] gram0_r1, gram1_r1;
      reg check_r1, check_r2, check_r3;
      reg [31:0] diagonal_r2;
      reg [31:0] threshold_r3;
      reg [31:0] det_r3;
      reg zero_r3;
      reg [31:0] det_part_r1;
      reg signed [15:0] z0_i_r1, z0_q_r1, z1_i_r1, z1_q_r1;

      // Products with the cross term. The diagonal of an absent layer's
      // partner becomes 1, so v and n take their one-layer form.
      always @(posedge clk) begin
        bias_u_r1[0] <= in_det + in_noise_power[31:0];
        bias_u_r1[1] <= in_det + in_noise_power[63:32];
        det_part_r1  <= in_noise_power[63:32] + in_noise_sq;
        gram0_r1     <= in_absent[0] ? 16'd1 : in_power[15:0] + in_noise;
        gram1_r1     <= in_absent[1] ? 16'd1 : in_power[31:16] + in_noise;
        check_r1     <= !(|in_absent);
        c_z1_ii_r1   <= cross_i * z1_i;
        c_z1_qq_r1   <= cross_q * z1_q;
        c_z1_iq_r1   <= cross_i * z1_q;
        c_z1_qi_r1   <= cross_q * z1_i;
        c_z0_ii_r1   <= cross_i * z0_i;
        c_z0_qq_r1   <= cross_q * z0_q;
        c_z0_iq_r1   <= cross_i * z0_q;
        c_z0_qi_r1   <= cross_q * z0_i;
        z0_i_r1      <= z0_i;
        z0_q_r1      <= z0_q;
        z1_i_r1      <= z1_i;
        z1_q_r1      <= z1_q;
      end

      // Products with the diagonal, c*z1 and conj(c)*z0
      reg signed [31:0] g1_z0_i_r2, g1_z0_q_r2, g0_z1_i_r2, g0_z1_q_r2;
      reg signed [32:0] cz1_i_r2, cz1_q_r2, cz0_i_r2, cz0_q_r2;

      always @(posedge clk) begin
        det_r2       <= bias_u_r1[0] + det_part_r1;
        diagonal_r2  <= gram0_r1 * gram1_r1;
        check_r2     <= check_r1;
        bias_v_r2[0] <= noise_mant_r1 * gram1_r1;
        bias_v_r2[1] <= noise_mant_r1 * gram0_r1;
        g1_z0_i_r2   <= $signed({1'b0, gram1_r1}) * z0_i_r1;
        g1_z0_q_r2   <= $signed({1'b0, gram1_r1}) * z0_q_r1;
        g0_z1_i_r2   <= $signed({1'b0, gram0_r1}) * z1_i_r1;
        g0_z1_q_r2   <= $signed({1'b0, gram0_r1}) * z1_q_r1;
        cz1_i_r2     <= c_z1_ii_r1 - c_z1_qq_r1;
        cz1_q_r2     <= c_z1_iq_r1 + c_z1_qi_r1;
        cz0_i_r2     <= c_z0_ii_r1 + c_z0_qq_r1;
        cz0_q_r2     <= c_z0_iq_r1 - c_z0_qi_r1;
      end

      // Rank test: a zero determinant, or with both layers present one below
      // g(0) g(1) 2^-RANK_LOG2, which an estimated channel reaches where an
      // exactly singular one would give zero
      assign rank_r3 = zero_r3 | (check_r3 & (det_r3 < threshold_r3));

      // Numerators adj(G) z
      wire [N_W-1:0] g1_z0_i_wide = {{(N_W - 32) {g1_z0_i_r2[31]}}, g1_z0_i_r2};
      wire [N_W-1:0] g1_z0_q_wide = {{(N_W - 32) {g1_z0_q_r2[31]}}, g1_z0_q_r2};
      wire [N_W-1:0] g0_z1_i_wide = {{(N_W - 32) {g0_z1_i_r2[31]}}, g0_z1_i_r2};
      wire [N_W-1:0] g0_z1_q_wide = {{(N_W - 32) {g0_z1_q_r2[31]}}, g0_z1_q_r2};
      wire [N_W-1:0] cz1_i_wide = {{(N_W - 33) {cz1_i_r2[32]}}, cz1_i_r2};
      wire [N_W-1:0] cz1_q_wide = {{(N_W - 33) {cz1_q_r2[32]}}, cz1_q_r2};
      wire [N_W-1:0] cz0_i_wide = {{(N_W - 33) {cz0_i_r2[32]}}, cz0_i_r2};
      wire [N_W-1:0] cz0_q_wide = {{(N_W - 33) {cz0_q_r2[32]}}, cz0_q_r2};

      always @(posedge clk) begin
        zero_r3          <= (det_r2 == 32'd0);
        det_r3           <= det_r2;
        threshold_r3     <= diagonal_r2 >> rank_log2;
        check_r3         <= check_r2;
        num_i_low_r3[0]  <= low_difference(g1_z0_i_wide[LOW_W-1:0], cz1_i_wide[LOW_W-1:0]);
        num_q_low_r3[0]  <= low_difference(g1_z0_q_wide[LOW_W-1:0], cz1_q_wide[LOW_W-1:0]);
        num_i_low_r3[1]  <= low_difference(g0_z1_i_wide[LOW_W-1:0], cz0_i_wide[LOW_W-1:0]);
        num_q_low_r3[1]  <= low_difference(g0_z1_q_wide[LOW_W-1:0], cz0_q_wide[LOW_W-1:0]);
        num_i_high_r3[0] <= g1_z0_i_wide[N_W-1:LOW_W] - cz1_i_wide[N_W-1:LOW_W];
        num_q_high_r3[0] <= g1_z0_q_wide[N_W-1:LOW_W] - cz1_q_wide[N_W-1:LOW_W];
        num_i_high_r3[1] <= g0_z1_i_wide[N_W-1:LOW_W] - cz0_i_wide[N_W-1:LOW_W];
        num_q_high_r3[1] <= g0_z1_q_wide[N_W-1:LOW_W] - cz0_q_wide[N_W-1:LOW_W];
      end
    end else begin : g_one_layer
      reg signed [15:0] z_i_r1, z_q_r1, z_i_r2, z_q_r2;
      reg [15:0] noise_r1;

      // One layer has no cross term, minors or noise products
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_terms = |{in_cross, in_det, in_noise_power, in_noise_sq, in_absent, rank_log2};
      /* verilator lint_on UNUSEDSIGNAL */
      reg zero_r3;

      assign rank_r3 = zero_r3;

      always @(posedge clk) begin
        bias_u_r1[0]     <= {16'd0, in_power[15:0]};
        noise_r1         <= in_noise;
        z_i_r1           <= in_z[15:0];
        z_q_r1           <= in_z[31:16];
        det_r2           <= bias_u_r1[0] + {16'd0, noise_r1};
        bias_v_r2[0]     <= {16'd0, noise_mant_r1};
        z_i_r2           <= z_i_r1;
        z_q_r2           <= z_q_r1;
        zero_r3          <= (det_r2 == 32'd0);
        num_i_low_r3[0]  <= {1'b0, {(LOW_W - 16) {z_i_r2[15]}}, z_i_r2};
        num_q_low_r3[0]  <= {1'b0, {(LOW_W - 16) {z_q_r2[15]}}, z_q_r2};
        num_i_high_r3[0] <= {HIGH_W{z_i_r2[15]}};
        num_q_high_r3[0] <= {HIGH_W{z_q_r2[15]}};
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Reciprocals of the bias terms
  // --------------------------------------------------------------------------
  wire [15:0] recip_u_mantissa[0:L-1];
  wire [SHIFT_W-1:0] recip_u_shift[0:L-1];
  wire [15:0] recip_u_norm[0:L-1];
  wire recip_u_low[0:L-1];
  wire [15:0] recip_v_mantissa[0:L-1];
  wire [SHIFT_W-1:0] recip_v_shift[0:L-1];
  wire recip_v_low[0:L-1];

  // Valid is tracked by the tag pipeline and v needs no normalized operand
  /* verilator lint_off UNUSEDSIGNAL */
  wire recip_u_valid[0:L-1];
  wire recip_v_valid[0:L-1];
  wire [15:0] recip_v_norm[0:L-1];
  wire ratio_zero[0:L-1];
  /* verilator lint_on UNUSEDSIGNAL */

  genvar layer;
  generate
    for (layer = 0; layer < L; layer = layer + 1) begin : g_recip
      mrx_recip #(
          .IN_W   (32),
          .SHIFT_W(SHIFT_W)
      ) u_recip_u (
          .clk         (clk),
          .rst_n       (rst_n),
          .in_valid    (valid_reg[1]),
          .in_value    (bias_u_r2[layer]),
          .in_floor    (32'd1),
          .out_valid   (recip_u_valid[layer]),
          .out_mantissa(recip_u_mantissa[layer]),
          .out_shift   (recip_u_shift[layer]),
          .out_norm    (recip_u_norm[layer]),
          .out_low     (recip_u_low[layer])
      );

      mrx_recip #(
          .IN_W   (32),
          .SHIFT_W(SHIFT_W)
      ) u_recip_v (
          .clk         (clk),
          .rst_n       (rst_n),
          .in_valid    (valid_reg[1]),
          .in_value    (bias_v_r2[layer]),
          .in_floor    (32'd1),
          .out_valid   (recip_v_valid[layer]),
          .out_mantissa(recip_v_mantissa[layer]),
          .out_shift   (recip_v_shift[layer]),
          .out_norm    (recip_v_norm[layer]),
          .out_low     (recip_v_low[layer])
      );
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Numerator delay to the reciprocal outputs
  // --------------------------------------------------------------------------
  reg signed [N_W-1:0] num_i_delay[0:ALIGN-1][0:L-1];
  reg signed [N_W-1:0] num_q_delay[0:ALIGN-1][0:L-1];
  reg [ALIGN-1:0] rank_delay;
  reg [4:0] noise_diff_delay[0:ALIGN-1];

  // The borrow of the low part is its top bit, a carry of 0 or -1
  function automatic signed [N_W-1:0] join_parts;
    input [HIGH_W-1:0] high;
    input [LOW_W:0] low;
    begin
      join_parts = {high + {HIGH_W{low[LOW_W]}}, low[LOW_W-1:0]};
    end
  endfunction

  always @(posedge clk) begin : p_align
    integer lay, stage;

    rank_delay <= {rank_delay[ALIGN-2:0], rank_r3};
    noise_diff_delay[0] <= noise_diff_r3;
    for (stage = 1; stage < ALIGN; stage = stage + 1)
    noise_diff_delay[stage] <= noise_diff_delay[stage-1];
    for (lay = 0; lay < L; lay = lay + 1) begin
      num_i_delay[0][lay] <= join_parts(num_i_high_r3[lay], num_i_low_r3[lay]);
      num_q_delay[0][lay] <= join_parts(num_q_high_r3[lay], num_q_low_r3[lay]);
      for (stage = 1; stage < ALIGN; stage = stage + 1) begin
        num_i_delay[stage][lay] <= num_i_delay[stage-1][lay];
        num_q_delay[stage][lay] <= num_q_delay[stage-1][lay];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Numerator normalization and SINR product
  // --------------------------------------------------------------------------
  localparam integer WIDE_W = N_W + 32;

  // A value fits in 16 bits when its bits from 15 up all equal its sign
  function automatic signed [15:0] saturate16;
    input signed [WIDE_W-1:0] value;
    begin
      if (&value[WIDE_W-1:15] || ~|value[WIDE_W-1:15]) saturate16 = value[15:0];
      else if (value[WIDE_W-1]) saturate16 = 16'sh8000;
      else saturate16 = 16'sh7fff;
    end
  endfunction

  function automatic signed [WIDE_W-1:0] wide_shift;
    input signed [N_W-1:0] value;
    input [SHIFT_W-1:0] amount;
    reg signed [WIDE_W-1:0] wide;
    begin
      wide = {{(WIDE_W - N_W) {value[N_W-1]}}, value};
      wide_shift = (wide <<< 30) >>> amount;
    end
  endfunction

  reg signed [15:0] num_i_r10[0:L-1], num_q_r10[0:L-1];
  reg [15:0] recip_r10[0:L-1];
  reg [31:0] ratio_r10[0:L-1];
  reg signed [SHIFT_W:0] exp_diff_r10[0:L-1];
  reg u_zero_r10[0:L-1], v_zero_r10[0:L-1];
  reg rank_r10;

  // Shift left by lz_u = 47 - e_u, then right by 17, as one signed shift
  always @(posedge clk) begin : p_normalize
    integer lay;

    rank_r10 <= rank_delay[ALIGN-1];
    for (lay = 0; lay < L; lay = lay + 1) begin
      num_i_r10[lay] <= saturate16(wide_shift(num_i_delay[ALIGN-1][lay], recip_u_shift[lay]));
      num_q_r10[lay] <= saturate16(wide_shift(num_q_delay[ALIGN-1][lay], recip_u_shift[lay]));
      recip_r10[lay] <= recip_u_mantissa[lay];
      ratio_r10[lay] <= recip_u_norm[lay] * recip_v_mantissa[lay];
      exp_diff_r10[lay] <= $signed(
          {1'b0, recip_u_shift[lay]}
      ) - $signed(
          {1'b0, recip_v_shift[lay]}
      ) + $signed(
          {3'b000, noise_diff_delay[ALIGN-1]}
      );
      u_zero_r10[lay] <= recip_u_low[lay];
      v_zero_r10[lay] <= recip_v_low[lay];
    end
  end

  // --------------------------------------------------------------------------
  // Symbol product and SINR exponent
  // --------------------------------------------------------------------------
  reg signed [31:0] sym_i_r11[0:L-1], sym_q_r11[0:L-1];
  reg [31:0] ratio_r11[0:L-1];
  reg [5:0] ratio_lz_r11[0:L-1];
  reg signed [SHIFT_W:0] exp_diff_r11[0:L-1];
  reg u_zero_r11[0:L-1], v_zero_r11[0:L-1];
  reg rank_r11;

  wire [5:0] ratio_lz[0:L-1];

  generate
    for (layer = 0; layer < L; layer = layer + 1) begin : g_ratio_lzc
      mrx_lzc #(
          .WIDTH  (32),
          .COUNT_W(6)
      ) u_ratio_lzc (
          .value(ratio_r10[layer]),
          .count(ratio_lz[layer]),
          .zero (ratio_zero[layer])
      );
    end
  endgenerate

  always @(posedge clk) begin : p_products
    integer lay;

    rank_r11 <= rank_r10;
    for (lay = 0; lay < L; lay = lay + 1) begin
      sym_i_r11[lay]    <= num_i_r10[lay] * $signed({1'b0, recip_r10[lay]});
      sym_q_r11[lay]    <= num_q_r10[lay] * $signed({1'b0, recip_r10[lay]});
      ratio_r11[lay]    <= ratio_r10[lay];
      ratio_lz_r11[lay] <= ratio_lz[lay];
      exp_diff_r11[lay] <= exp_diff_r10[lay];
      u_zero_r11[lay]   <= u_zero_r10[lay];
      v_zero_r11[lay]   <= v_zero_r10[lay];
    end
  end

  // --------------------------------------------------------------------------
  // Symbol rounding and SINR shift amounts
  // --------------------------------------------------------------------------
  function automatic signed [WIDE_W-1:0] widen;
    input signed [31:0] value;
    begin
      widen = {{(WIDE_W - 32) {value[31]}}, value};
    end
  endfunction

  reg signed [15:0] sym_i_r12[0:L-1], sym_q_r12[0:L-1];
  reg [31:0] ratio_r12[0:L-1];
  reg signed [SHIFT_W+1:0] exp_r12[0:L-1];
  reg [4:0] normal_shift_r12[0:L-1];
  reg signed [SHIFT_W+1:0] small_shift_r12[0:L-1];
  reg force_zero_r12[0:L-1], saturate_r12[0:L-1];

  always @(posedge clk) begin : p_exponent
    integer lay;

    for (lay = 0; lay < L; lay = lay + 1) begin
      sym_i_r12[lay] <= (u_zero_r11[lay] | rank_r11) ? 16'sd0 : saturate16(
          widen(sym_i_r11[lay]) >>> 16
      );
      sym_q_r12[lay] <= (u_zero_r11[lay] | rank_r11) ? 16'sd0 : saturate16(
          widen(sym_q_r11[lay]) >>> 16
      );
      ratio_r12[lay] <= ratio_r11[lay];
      exp_r12[lay] <= 1 - $signed({3'b000, ratio_lz_r11[lay]}) + exp_diff_r11[lay];
      normal_shift_r12[lay] <= 5'd20 - ratio_lz_r11[lay][4:0];
      small_shift_r12[lay] <= 19 - exp_diff_r11[lay];
      force_zero_r12[lay] <= rank_r11 | u_zero_r11[lay];
      saturate_r12[lay] <= v_zero_r11[lay];
    end
  end

  // --------------------------------------------------------------------------
  // SINR word
  // --------------------------------------------------------------------------
  function automatic [11:0] small_value;
    input [31:0] value;
    input [4:0] amount;
    /* verilator lint_off UNUSEDSIGNAL */
    reg [31:0] shifted;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      shifted     = value >> amount;
      small_value = shifted[11:0];
    end
  endfunction

  reg [15:0] sinr_r13[0:L-1];
  reg signed [15:0] sym_i_r13[0:L-1], sym_q_r13[0:L-1];
  reg rank_r12, rank_r13;

  always @(posedge clk) begin : p_sinr
    integer lay;

    rank_r12 <= rank_r11;
    rank_r13 <= rank_r12;
    for (lay = 0; lay < L; lay = lay + 1) begin
      sym_i_r13[lay] <= sym_i_r12[lay];
      sym_q_r13[lay] <= sym_q_r12[lay];
      if (force_zero_r12[lay]) sinr_r13[lay] <= 16'd0;
      else if (saturate_r12[lay] || exp_r12[lay] > 15) sinr_r13[lay] <= 16'hffff;
      else if (exp_r12[lay] >= 0)
        sinr_r13[lay] <= {exp_r12[lay][3:0], ratio_r12[lay][normal_shift_r12[lay]+:12]};
      else if (small_shift_r12[lay] >= 32) sinr_r13[lay] <= 16'd0;
      else sinr_r13[lay] <= {4'd0, small_value(ratio_r12[lay], small_shift_r12[lay][4:0])};
    end
  end

  generate
    for (layer = 0; layer < L; layer = layer + 1) begin : g_out
      assign out_symbol[32*layer+:32] = {sym_q_r13[layer], sym_i_r13[layer]};
      assign out_sinr[16*layer+:16]   = sinr_r13[layer];
    end
  endgenerate

  assign out_rank = rank_r13;

endmodule
