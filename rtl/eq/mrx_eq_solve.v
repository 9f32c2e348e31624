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
    input  wire [             4:0] in_noise_diff,
    input  wire [            31:0] in_cross,
    input  wire [32*NUM_LAYER-1:0] in_bias_u,
    input  wire [32*NUM_LAYER-1:0] in_bias_v,
    input  wire [            31:0] in_det_part,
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
  localparam integer STAGES = 9;
  localparam integer RECIP_LAT = 7;
  localparam integer ALIGN = RECIP_LAT - 3;

  // --------------------------------------------------------------------------
  // Valid and tag pipeline
  // --------------------------------------------------------------------------
  // The stage valids are observed by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [STAGES-1:0] valid_line;
  /* verilator lint_on UNUSEDSIGNAL */

  mrx_delay_line #(
      .TAG_W (TAG_W),
      .STAGES(STAGES)
  ) u_valid_line (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (in_valid),
      .in_tag     (in_tag),
      .stage_valid(valid_line),
      .out_valid  (out_valid),
      .out_tag    (out_tag)
  );

  // --------------------------------------------------------------------------
  // Determinant and numerators
  // --------------------------------------------------------------------------
  // D = u(0) + s2' p'(1) + s2'^2 with two layers and u(0) + s2' with one, the
  // second term coming from mrx_eq_norm as one operand
  reg [4:0] cross_noise_diff_reg, diag_noise_diff_reg, num_noise_diff_reg;
  reg [31:0] cross_det_reg, diag_det_reg;

  always @(posedge clk) begin : p_det
    cross_det_reg        <= in_bias_u[31:0] + in_det_part;
    diag_det_reg         <= cross_det_reg;
    cross_noise_diff_reg <= in_noise_diff;
    diag_noise_diff_reg  <= cross_noise_diff_reg;
    num_noise_diff_reg   <= diag_noise_diff_reg;
  end
  wire num_rank;
  // The numerators leave the num stage as a low part of LOW_W bits with its borrow and
  // a high part, joined in the first stage of their delay line, so no stage
  // adds more than LOW_W + 1 bits.
  localparam integer LOW_W = N_W / 2;
  localparam integer HIGH_W = N_W - LOW_W;

  reg [LOW_W:0] num_i_low_reg[0:L-1];
  reg [LOW_W:0] num_q_low_reg[0:L-1];
  reg [HIGH_W-1:0] num_i_high_reg[0:L-1];
  reg [HIGH_W-1:0] num_q_high_reg[0:L-1];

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

      reg signed [31:0] cross_c_z1_ii_reg, cross_c_z1_qq_reg, cross_c_z1_iq_reg, cross_c_z1_qi_reg;
      reg signed [31:0] cross_c_z0_ii_reg, cross_c_z0_qq_reg, cross_c_z0_iq_reg, cross_c_z0_qi_reg;
      reg [15:0] cross_gram0_reg, cross_gram1_reg;
      reg cross_check_reg, diag_check_reg, num_check_reg;
      reg [31:0] diag_diagonal_reg;
      reg [31:0] num_threshold_reg;
      reg [31:0] num_det_reg;
      reg num_zero_reg;
      reg signed [15:0] cross_z0_i_reg, cross_z0_q_reg, cross_z1_i_reg, cross_z1_q_reg;

      // Products with the cross term. The diagonal of an absent layer's
      // partner becomes 1, so n takes its one-layer form.
      always @(posedge clk) begin
        cross_gram0_reg   <= in_absent[0] ? 16'd1 : in_power[15:0] + in_noise;
        cross_gram1_reg   <= in_absent[1] ? 16'd1 : in_power[31:16] + in_noise;
        cross_check_reg   <= !(|in_absent);
        cross_c_z1_ii_reg <= cross_i * z1_i;
        cross_c_z1_qq_reg <= cross_q * z1_q;
        cross_c_z1_iq_reg <= cross_i * z1_q;
        cross_c_z1_qi_reg <= cross_q * z1_i;
        cross_c_z0_ii_reg <= cross_i * z0_i;
        cross_c_z0_qq_reg <= cross_q * z0_q;
        cross_c_z0_iq_reg <= cross_i * z0_q;
        cross_c_z0_qi_reg <= cross_q * z0_i;
        cross_z0_i_reg    <= z0_i;
        cross_z0_q_reg    <= z0_q;
        cross_z1_i_reg    <= z1_i;
        cross_z1_q_reg    <= z1_q;
      end

      // Products with the diagonal, c*z1 and conj(c)*z0
      reg signed [31:0] diag_g1_z0_i_reg, diag_g1_z0_q_reg, diag_g0_z1_i_reg, diag_g0_z1_q_reg;
      reg signed [32:0] diag_cz1_i_reg, diag_cz1_q_reg, diag_cz0_i_reg, diag_cz0_q_reg;

      always @(posedge clk) begin
        diag_diagonal_reg <= cross_gram0_reg * cross_gram1_reg;
        diag_check_reg    <= cross_check_reg;
        diag_g1_z0_i_reg  <= $signed({1'b0, cross_gram1_reg}) * cross_z0_i_reg;
        diag_g1_z0_q_reg  <= $signed({1'b0, cross_gram1_reg}) * cross_z0_q_reg;
        diag_g0_z1_i_reg  <= $signed({1'b0, cross_gram0_reg}) * cross_z1_i_reg;
        diag_g0_z1_q_reg  <= $signed({1'b0, cross_gram0_reg}) * cross_z1_q_reg;
        diag_cz1_i_reg    <= cross_c_z1_ii_reg - cross_c_z1_qq_reg;
        diag_cz1_q_reg    <= cross_c_z1_iq_reg + cross_c_z1_qi_reg;
        diag_cz0_i_reg    <= cross_c_z0_ii_reg + cross_c_z0_qq_reg;
        diag_cz0_q_reg    <= cross_c_z0_iq_reg - cross_c_z0_qi_reg;
      end

      // Rank test: a zero determinant, or with both layers present one below
      // g(0) g(1) 2^-RANK_LOG2, which an estimated channel reaches where an
      // exactly singular one would give zero
      assign num_rank = num_zero_reg | (num_check_reg & (num_det_reg < num_threshold_reg));

      // Numerators adj(G) z
      wire [N_W-1:0] g1_z0_i_wide = {{(N_W - 32) {diag_g1_z0_i_reg[31]}}, diag_g1_z0_i_reg};
      wire [N_W-1:0] g1_z0_q_wide = {{(N_W - 32) {diag_g1_z0_q_reg[31]}}, diag_g1_z0_q_reg};
      wire [N_W-1:0] g0_z1_i_wide = {{(N_W - 32) {diag_g0_z1_i_reg[31]}}, diag_g0_z1_i_reg};
      wire [N_W-1:0] g0_z1_q_wide = {{(N_W - 32) {diag_g0_z1_q_reg[31]}}, diag_g0_z1_q_reg};
      wire [N_W-1:0] cz1_i_wide = {{(N_W - 33) {diag_cz1_i_reg[32]}}, diag_cz1_i_reg};
      wire [N_W-1:0] cz1_q_wide = {{(N_W - 33) {diag_cz1_q_reg[32]}}, diag_cz1_q_reg};
      wire [N_W-1:0] cz0_i_wide = {{(N_W - 33) {diag_cz0_i_reg[32]}}, diag_cz0_i_reg};
      wire [N_W-1:0] cz0_q_wide = {{(N_W - 33) {diag_cz0_q_reg[32]}}, diag_cz0_q_reg};

      always @(posedge clk) begin
        num_zero_reg      <= (diag_det_reg == 32'd0);
        num_det_reg       <= diag_det_reg;
        num_threshold_reg <= diag_diagonal_reg >> rank_log2;
        num_check_reg     <= diag_check_reg;
        num_i_low_reg[0]  <= low_difference(g1_z0_i_wide[LOW_W-1:0], cz1_i_wide[LOW_W-1:0]);
        num_q_low_reg[0]  <= low_difference(g1_z0_q_wide[LOW_W-1:0], cz1_q_wide[LOW_W-1:0]);
        num_i_low_reg[1]  <= low_difference(g0_z1_i_wide[LOW_W-1:0], cz0_i_wide[LOW_W-1:0]);
        num_q_low_reg[1]  <= low_difference(g0_z1_q_wide[LOW_W-1:0], cz0_q_wide[LOW_W-1:0]);
        num_i_high_reg[0] <= g1_z0_i_wide[N_W-1:LOW_W] - cz1_i_wide[N_W-1:LOW_W];
        num_q_high_reg[0] <= g1_z0_q_wide[N_W-1:LOW_W] - cz1_q_wide[N_W-1:LOW_W];
        num_i_high_reg[1] <= g0_z1_i_wide[N_W-1:LOW_W] - cz0_i_wide[N_W-1:LOW_W];
        num_q_high_reg[1] <= g0_z1_q_wide[N_W-1:LOW_W] - cz0_q_wide[N_W-1:LOW_W];
      end
    end else begin : g_one_layer
      reg signed [15:0] cross_z_i_reg, cross_z_q_reg, diag_z_i_reg, diag_z_q_reg;

      // One layer has no cross term or diagonal products
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_terms = |{in_cross, in_absent, in_power, in_noise, rank_log2};
      /* verilator lint_on UNUSEDSIGNAL */
      reg  num_zero_reg;

      assign num_rank = num_zero_reg;

      always @(posedge clk) begin
        cross_z_i_reg     <= in_z[15:0];
        cross_z_q_reg     <= in_z[31:16];
        diag_z_i_reg      <= cross_z_i_reg;
        diag_z_q_reg      <= cross_z_q_reg;
        num_zero_reg      <= (diag_det_reg == 32'd0);
        num_i_low_reg[0]  <= {1'b0, {(LOW_W - 16) {diag_z_i_reg[15]}}, diag_z_i_reg};
        num_q_low_reg[0]  <= {1'b0, {(LOW_W - 16) {diag_z_q_reg[15]}}, diag_z_q_reg};
        num_i_high_reg[0] <= {HIGH_W{diag_z_i_reg[15]}};
        num_q_high_reg[0] <= {HIGH_W{diag_z_q_reg[15]}};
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
          .in_valid    (in_valid),
          .in_value    (in_bias_u[32*layer+:32]),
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
          .in_valid    (in_valid),
          .in_value    (in_bias_v[32*layer+:32]),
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

    rank_delay <= {rank_delay[ALIGN-2:0], num_rank};
    noise_diff_delay[0] <= num_noise_diff_reg;
    for (stage = 1; stage < ALIGN; stage = stage + 1)
    noise_diff_delay[stage] <= noise_diff_delay[stage-1];
    for (lay = 0; lay < L; lay = lay + 1) begin
      num_i_delay[0][lay] <= join_parts(num_i_high_reg[lay], num_i_low_reg[lay]);
      num_q_delay[0][lay] <= join_parts(num_q_high_reg[lay], num_q_low_reg[lay]);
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

  reg signed [15:0] scale_num_i_reg[0:L-1], scale_num_q_reg[0:L-1];
  reg [15:0] scale_recip_reg[0:L-1];
  reg [31:0] scale_ratio_reg[0:L-1];
  reg signed [SHIFT_W:0] scale_exp_diff_reg[0:L-1];
  reg scale_u_zero_reg[0:L-1], scale_v_zero_reg[0:L-1];
  reg scale_rank_reg;

  // Shift left by lz_u = 47 - e_u, then right by 17, as one signed shift
  always @(posedge clk) begin : p_normalize
    integer lay;

    scale_rank_reg <= rank_delay[ALIGN-1];
    for (lay = 0; lay < L; lay = lay + 1) begin
      scale_num_i_reg[lay] <= saturate16(wide_shift(num_i_delay[ALIGN-1][lay], recip_u_shift[lay]));
      scale_num_q_reg[lay] <= saturate16(wide_shift(num_q_delay[ALIGN-1][lay], recip_u_shift[lay]));
      scale_recip_reg[lay] <= recip_u_mantissa[lay];
      scale_ratio_reg[lay] <= recip_u_norm[lay] * recip_v_mantissa[lay];
      scale_exp_diff_reg[lay] <= $signed(
          {1'b0, recip_u_shift[lay]}
      ) - $signed(
          {1'b0, recip_v_shift[lay]}
      ) + $signed(
          {3'b000, noise_diff_delay[ALIGN-1]}
      );
      scale_u_zero_reg[lay] <= recip_u_low[lay];
      scale_v_zero_reg[lay] <= recip_v_low[lay];
    end
  end

  // --------------------------------------------------------------------------
  // Symbol product and SINR exponent
  // --------------------------------------------------------------------------
  reg signed [31:0] sym_i_reg[0:L-1], sym_q_reg[0:L-1];
  reg [31:0] sym_ratio_reg[0:L-1];
  reg [5:0] sym_ratio_lz_reg[0:L-1];
  reg signed [SHIFT_W:0] sym_exp_diff_reg[0:L-1];
  reg sym_u_zero_reg[0:L-1], sym_v_zero_reg[0:L-1];
  reg sym_rank_reg;

  wire [5:0] ratio_lz[0:L-1];

  generate
    for (layer = 0; layer < L; layer = layer + 1) begin : g_ratio_lzc
      mrx_lzc #(
          .WIDTH  (32),
          .COUNT_W(6)
      ) u_ratio_lzc (
          .value(scale_ratio_reg[layer]),
          .count(ratio_lz[layer]),
          .zero (ratio_zero[layer])
      );
    end
  endgenerate

  always @(posedge clk) begin : p_products
    integer lay;

    sym_rank_reg <= scale_rank_reg;
    for (lay = 0; lay < L; lay = lay + 1) begin
      sym_i_reg[lay]    <= scale_num_i_reg[lay] * $signed({1'b0, scale_recip_reg[lay]});
      sym_q_reg[lay]    <= scale_num_q_reg[lay] * $signed({1'b0, scale_recip_reg[lay]});
      sym_ratio_reg[lay]    <= scale_ratio_reg[lay];
      sym_ratio_lz_reg[lay] <= ratio_lz[lay];
      sym_exp_diff_reg[lay] <= scale_exp_diff_reg[lay];
      sym_u_zero_reg[lay]   <= scale_u_zero_reg[lay];
      sym_v_zero_reg[lay]   <= scale_v_zero_reg[lay];
    end
  end

  // --------------------------------------------------------------------------
  // Symbol rounding and SINR word
  // --------------------------------------------------------------------------
  function automatic signed [WIDE_W-1:0] widen;
    input signed [31:0] value;
    begin
      widen = {{(WIDE_W - 32) {value[31]}}, value};
    end
  endfunction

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

  // Exponent E0 = b + k - 30 with b = 31 - lz, and the two shifts of F
  wire signed [SHIFT_W+1:0] sinr_exp[0:L-1];
  wire [4:0] normal_shift[0:L-1];
  wire signed [SHIFT_W+1:0] small_shift[0:L-1];
  wire force_zero[0:L-1];

  generate
    for (layer = 0; layer < L; layer = layer + 1) begin : g_exponent
      assign sinr_exp[layer] = 1 - $signed(
          {3'b000, sym_ratio_lz_reg[layer]}
      ) + sym_exp_diff_reg[layer];
      assign normal_shift[layer] = 5'd20 - sym_ratio_lz_reg[layer][4:0];
      assign small_shift[layer] = 19 - sym_exp_diff_reg[layer];
      assign force_zero[layer] = sym_rank_reg | sym_u_zero_reg[layer];
    end
  endgenerate

  // The rounded symbols and SINR words leave without a register of their
  // own. mrx_eq loads them into its output register or output FIFO.
  reg [15:0] final_sinr[0:L-1];
  reg signed [15:0] final_sym_i[0:L-1], final_sym_q[0:L-1];

  always @(*) begin : p_sinr
    integer lay;

    for (lay = 0; lay < L; lay = lay + 1) begin
      final_sym_i[lay] = force_zero[lay] ? 16'sd0 : saturate16(widen(sym_i_reg[lay]) >>> 16);
      final_sym_q[lay] = force_zero[lay] ? 16'sd0 : saturate16(widen(sym_q_reg[lay]) >>> 16);
      if (force_zero[lay]) final_sinr[lay] = 16'd0;
      else if (sym_v_zero_reg[lay] || sinr_exp[lay] > 15) final_sinr[lay] = 16'hffff;
      else if (sinr_exp[lay] >= 0)
        final_sinr[lay] = {sinr_exp[lay][3:0], sym_ratio_reg[lay][normal_shift[lay]+:12]};
      else if (small_shift[lay] >= 32) final_sinr[lay] = 16'd0;
      else final_sinr[lay] = {4'd0, small_value(sym_ratio_reg[lay], small_shift[lay][4:0])};
    end
  end

  generate
    for (layer = 0; layer < L; layer = layer + 1) begin : g_out
      assign out_symbol[32*layer+:32] = {final_sym_q[layer], final_sym_i[layer]};
      assign out_sinr[16*layer+:16]   = final_sinr[layer];
    end
  endgenerate

  assign out_rank = sym_rank_reg;

endmodule
