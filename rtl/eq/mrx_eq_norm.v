// ============================================================================
// mrx_eq_norm.v : RE normalization, CPE rotation and determinant
// ============================================================================

module mrx_eq_norm #(
    parameter integer NUM_LAYER = 2,
    parameter integer TAG_W     = 16,
    parameter integer SUM_W     = 35,
    parameter integer MINOR_W   = 34,
    parameter integer PAIRS     = 6
) (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire                          in_valid,
    input  wire [             TAG_W-1:0] in_tag,
    input  wire [   SUM_W*NUM_LAYER-1:0] in_power,
    input  wire [   SUM_W*NUM_LAYER-1:0] in_total,
    input  wire [ 2*SUM_W*NUM_LAYER-1:0] in_z,
    input  wire [           2*SUM_W-1:0] in_cross,
    input  wire [   2*MINOR_W*PAIRS-1:0] in_minor,
    input  wire [                  31:0] in_noise,
    input  wire [                  31:0] in_phasor,
    output wire                          out_valid,
    output wire [             TAG_W-1:0] out_tag,
    output wire [      16*NUM_LAYER-1:0] out_power,
    output wire [                  15:0] out_noise,
    output wire [                  15:0] out_noise_mant,
    output wire [                   4:0] out_noise_diff,
    output wire [                  31:0] out_cross,
    output wire [                  31:0] out_det,
    output wire [      32*NUM_LAYER-1:0] out_noise_power,
    output wire [                  31:0] out_noise_sq,
    output wire [      32*NUM_LAYER-1:0] out_z,
    output wire [         NUM_LAYER-1:0] out_absent
);

  localparam integer L = NUM_LAYER;
  localparam integer LZ_W = 6;
  localparam integer SHIFT_W = 5;
  localparam integer NORM_BITS = 15;
  localparam integer STAGES = 8;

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
  // Leading zeros of the totals
  // --------------------------------------------------------------------------
  // The shift follows the larger total, whose bit length is the larger of
  // the two, so each layer's total is counted alone and no wide compare is
  // needed.
  reg [L-1:0] absent_r7, absent_r8, absent_r9;
  reg [SUM_W-1:0] power_r7[0:L-1], power_r8[0:L-1];
  reg signed [SUM_W-1:0] z_i_r7[0:L-1], z_i_r8[0:L-1];
  reg signed [SUM_W-1:0] z_q_r7[0:L-1], z_q_r8[0:L-1];
  reg signed [SUM_W-1:0] cross_i_r7, cross_i_r8;
  reg signed [SUM_W-1:0] cross_q_r7, cross_q_r8;
  reg signed [MINOR_W-1:0] minor_i_r7[0:PAIRS-1], minor_i_r8[0:PAIRS-1];
  reg signed [MINOR_W-1:0] minor_q_r7[0:PAIRS-1], minor_q_r8[0:PAIRS-1];
  reg [31:0] noise_r7, noise_r8;
  reg [31:0] phasor_r7, phasor_r8;
  reg [LZ_W-1:0] total_lz_r7[0:L-1];
  reg [SHIFT_W-1:0] shift_r8;
  reg [SHIFT_W:0] z_shift_r8;
  reg [SHIFT_W-1:0] noise_shift_r8;

  wire [LZ_W-1:0] total_lz[0:L-1];
  /* verilator lint_off UNUSEDSIGNAL */
  wire total_zero[0:L-1];
  /* verilator lint_on UNUSEDSIGNAL */

  genvar layer;
  generate
    for (layer = 0; layer < L; layer = layer + 1) begin : g_total_lzc
      mrx_lzc #(
          .WIDTH  (SUM_W),
          .COUNT_W(LZ_W)
      ) u_total_lzc (
          .value(in_total[SUM_W*layer+:SUM_W]),
          .count(total_lz[layer]),
          .zero (total_zero[layer])
      );
    end
  endgenerate

  always @(posedge clk) begin : p_count
    integer lay, pair;

    for (lay = 0; lay < L; lay = lay + 1) begin
      total_lz_r7[lay] <= total_lz[lay];
      absent_r7[lay]   <= (in_power[SUM_W*lay+:SUM_W] == {SUM_W{1'b0}});
      power_r7[lay]    <= in_power[SUM_W*lay+:SUM_W];
      z_i_r7[lay]      <= in_z[2*SUM_W*lay+:SUM_W];
      z_q_r7[lay]      <= in_z[2*SUM_W*lay+SUM_W+:SUM_W];
    end
    for (pair = 0; pair < PAIRS; pair = pair + 1) begin
      minor_i_r7[pair] <= in_minor[2*MINOR_W*pair+:MINOR_W];
      minor_q_r7[pair] <= in_minor[2*MINOR_W*pair+MINOR_W+:MINOR_W];
    end
    cross_i_r7 <= in_cross[SUM_W-1:0];
    cross_q_r7 <= in_cross[2*SUM_W-1:SUM_W];
    noise_r7   <= in_noise;
    phasor_r7  <= in_phasor;
  end

  // --------------------------------------------------------------------------
  // Normalization shift
  // --------------------------------------------------------------------------
  // The noise power keeps its own 15-bit mantissa for the SINR, because at high
  // SNR the common shift leaves it with only a few bits.
  wire [LZ_W-1:0] noise_lz;
  /* verilator lint_off UNUSEDSIGNAL */
  wire noise_zero;
  wire [LZ_W-1:0] noise_shift_next = (noise_lz >= 6'd17) ? {LZ_W{1'b0}} : (6'd17 - noise_lz);
  /* verilator lint_on UNUSEDSIGNAL */

  mrx_lzc #(
      .WIDTH  (32),
      .COUNT_W(LZ_W)
  ) u_noise_lzc (
      .value(noise_r7),
      .count(noise_lz),
      .zero (noise_zero)
  );

  // Shift so that the total fits in 15 bits: s = max(0, 20 - lz)
  localparam integer LZ_KEEP_INT = SUM_W - NORM_BITS;
  localparam [LZ_W-1:0] LZ_KEEP = LZ_KEEP_INT[LZ_W-1:0];
  localparam [LZ_W-1:0] LZ_KEEP_Z = LZ_KEEP + 6'd2;

  wire [LZ_W-1:0] total_lz_min = (L == 2 && total_lz_r7[L-1] < total_lz_r7[0]) ?
      total_lz_r7[L-1] : total_lz_r7[0];
  wire [LZ_W-1:0] shift_next = (total_lz_min >= LZ_KEEP) ? {LZ_W{1'b0}} : (LZ_KEEP - total_lz_min);
  wire [LZ_W-1:0] z_shift_next = (total_lz_min >= LZ_KEEP) ? 6'd2 : (LZ_KEEP_Z - total_lz_min);
  /* verilator lint_off UNUSEDSIGNAL */
  wire shift_next_unused = shift_next[LZ_W-1];
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin : p_normalize_shift
    integer lay, pair;

    shift_r8       <= shift_next[SHIFT_W-1:0];
    z_shift_r8     <= z_shift_next;
    noise_shift_r8 <= noise_shift_next[SHIFT_W-1:0];
    absent_r8      <= absent_r7;
    for (lay = 0; lay < L; lay = lay + 1) begin
      power_r8[lay] <= power_r7[lay];
      z_i_r8[lay]   <= z_i_r7[lay];
      z_q_r8[lay]   <= z_q_r7[lay];
    end
    for (pair = 0; pair < PAIRS; pair = pair + 1) begin
      minor_i_r8[pair] <= minor_i_r7[pair];
      minor_q_r8[pair] <= minor_q_r7[pair];
    end
    cross_i_r8 <= cross_i_r7;
    cross_q_r8 <= cross_q_r7;
    noise_r8   <= noise_r7;
    phasor_r8  <= phasor_r7;
  end

  // --------------------------------------------------------------------------
  // Normalized terms
  // --------------------------------------------------------------------------
  // A value fits in 16 bits when its bits from 15 up all equal its sign
  function automatic signed [15:0] saturate16;
    input signed [SUM_W-1:0] value;
    begin
      if (&value[SUM_W-1:15] || ~|value[SUM_W-1:15]) saturate16 = value[15:0];
      else if (value[SUM_W-1]) saturate16 = 16'sh8000;
      else saturate16 = 16'sh7fff;
    end
  endfunction

  reg [15:0] power_r9[0:L-1];
  reg [15:0] noise_r9;
  reg [15:0] noise_mant_r9;
  reg [SHIFT_W-1:0] noise_diff_r9;
  reg signed [15:0] cross_i_r9, cross_q_r9;
  reg signed [15:0] minor_i_r9[0:PAIRS-1], minor_q_r9[0:PAIRS-1];
  reg signed [15:0] z_i_r9[0:L-1], z_q_r9[0:L-1];
  reg [31:0] phasor_r9;

  // The bounds of the normalization keep every truncated value in 16 bits
  /* verilator lint_off WIDTHTRUNC */
  always @(posedge clk) begin : p_normalize
    integer lay, pair;

    for (lay = 0; lay < L; lay = lay + 1) begin
      power_r9[lay] <= power_r8[lay] >> shift_r8;
      z_i_r9[lay]   <= saturate16(z_i_r8[lay] >>> z_shift_r8);
      z_q_r9[lay]   <= saturate16(z_q_r8[lay] >>> z_shift_r8);
    end
    for (pair = 0; pair < PAIRS; pair = pair + 1) begin
      minor_i_r9[pair] <= minor_i_r8[pair] >>> shift_r8;
      minor_q_r9[pair] <= minor_q_r8[pair] >>> shift_r8;
    end
    noise_r9 <= noise_r8 >> shift_r8;
    noise_mant_r9 <= noise_r8 >> noise_shift_r8;
    noise_diff_r9 <= shift_r8 - noise_shift_r8;
    cross_i_r9 <= cross_i_r8 >>> shift_r8;
    cross_q_r9 <= cross_q_r8 >>> shift_r8;
    phasor_r9 <= phasor_r8;
    absent_r9 <= absent_r8;
  end
  /* verilator lint_on WIDTHTRUNC */

  // --------------------------------------------------------------------------
  // Squares, noise products and rotation products
  // --------------------------------------------------------------------------
  reg [31:0] minor_sq_i_r10[0:PAIRS-1], minor_sq_q_r10[0:PAIRS-1];
  reg [31:0] noise_power_r10[0:L-1];
  reg [31:0] noise_sq_r10;
  reg signed [31:0] rot_ii_r10[0:L-1], rot_qq_r10[0:L-1], rot_iq_r10[0:L-1], rot_qi_r10[0:L-1];
  reg [15:0] power_r10 [0:L-1];
  reg [15:0] noise_r10;
  reg [15:0] noise_mant_r10, noise_mant_r11, noise_mant_r12, noise_mant_r13, noise_mant_r14;
  reg [SHIFT_W-1:0] noise_diff_r10, noise_diff_r11, noise_diff_r12, noise_diff_r13, noise_diff_r14;
  reg signed [15:0] cross_i_r10, cross_q_r10;
  reg [L-1:0] absent_r10, absent_r11, absent_r12, absent_r13, absent_r14;

  wire signed [15:0] phasor_i = phasor_r9[15:0];
  wire signed [15:0] phasor_q = phasor_r9[31:16];

  // A layer with no channel on any antenna is absent, and the other layer is
  // then solved by the one-layer terms. A unit operand in place of s2' turns
  // u into p' and D into p' + s2', because every term of the absent layer is 0.
  wire [15:0] noise_operand[0:L-1];
  wire [15:0] noise_sq_operand = (|absent_r9) ? 16'd1 : noise_r9;

  generate
    if (L == 2) begin : g_absent_operand
      assign noise_operand[0] = absent_r9[1] ? 16'd1 : noise_r9;
      assign noise_operand[1] = absent_r9[0] ? 16'd1 : noise_r9;
    end else begin : g_one_operand
      assign noise_operand[0] = noise_r9;
    end
  endgenerate

  always @(posedge clk) begin : p_products
    integer lay, pair;

    for (pair = 0; pair < PAIRS; pair = pair + 1) begin
      minor_sq_i_r10[pair] <= minor_i_r9[pair] * minor_i_r9[pair];
      minor_sq_q_r10[pair] <= minor_q_r9[pair] * minor_q_r9[pair];
    end
    for (lay = 0; lay < L; lay = lay + 1) begin
      noise_power_r10[lay] <= noise_operand[lay] * power_r9[lay];
      rot_ii_r10[lay]      <= z_i_r9[lay] * phasor_i;
      rot_qq_r10[lay]      <= z_q_r9[lay] * phasor_q;
      rot_iq_r10[lay]      <= z_i_r9[lay] * phasor_q;
      rot_qi_r10[lay]      <= z_q_r9[lay] * phasor_i;
      power_r10[lay]       <= power_r9[lay];
    end
    noise_sq_r10 <= noise_r9 * noise_sq_operand;
    absent_r10   <= absent_r9;
    noise_r10    <= noise_r9;
    noise_mant_r10 <= noise_mant_r9;
    noise_diff_r10 <= noise_diff_r9;
    cross_i_r10  <= cross_i_r9;
    cross_q_r10  <= cross_q_r9;
  end

  // --------------------------------------------------------------------------
  // Rotation sums and squared minors
  // --------------------------------------------------------------------------
  reg [31:0] minor_sq_r11[0:7];
  reg signed [SUM_W-1:0] rot_i_r11[0:L-1], rot_q_r11[0:L-1];
  reg [31:0] noise_power_r11[0:L-1];
  reg [31:0] noise_sq_r11;
  reg [15:0] power_r11[0:L-1];
  reg [15:0] noise_r11;
  reg signed [15:0] cross_i_r11, cross_q_r11;

  always @(posedge clk) begin : p_rotate
    integer lay, pair;

    for (pair = 0; pair < 8; pair = pair + 1) begin
      if (L == 2 && pair < PAIRS) minor_sq_r11[pair] <= minor_sq_i_r10[pair] + minor_sq_q_r10[pair];
      else minor_sq_r11[pair] <= 32'd0;
    end
    for (lay = 0; lay < L; lay = lay + 1) begin
      rot_i_r11[lay] <= {{(SUM_W - 32) {rot_ii_r10[lay][31]}}, rot_ii_r10[lay]}
          - {{(SUM_W - 32) {rot_qq_r10[lay][31]}}, rot_qq_r10[lay]};
      rot_q_r11[lay] <= {{(SUM_W - 32) {rot_iq_r10[lay][31]}}, rot_iq_r10[lay]}
          + {{(SUM_W - 32) {rot_qi_r10[lay][31]}}, rot_qi_r10[lay]};
      noise_power_r11[lay] <= noise_power_r10[lay];
      power_r11[lay]       <= power_r10[lay];
    end
    noise_sq_r11   <= noise_sq_r10;
    absent_r11     <= absent_r10;
    noise_r11      <= noise_r10;
    noise_mant_r11 <= noise_mant_r10;
    noise_diff_r11 <= noise_diff_r10;
    cross_i_r11    <= cross_i_r10;
    cross_q_r11    <= cross_q_r10;
  end

  // --------------------------------------------------------------------------
  // Determinant adder tree
  // --------------------------------------------------------------------------
  // The rotated z is saturated here, a stage after its sum, while the
  // squared minors enter the tree. Every partial sum of the squared minors is below 2^31, because the sum is
  // at most p'(0) p'(1) < 2^30 plus the truncation of the minors, so the tree
  // adds in 32 bits.
  reg [31:0] det_quad_r12[0:3];
  reg [31:0] det_half_r13[0:1];
  reg [31:0] det_r14;
  reg [15:0] power_r12[0:L-1], power_r13[0:L-1], power_r14[0:L-1];
  reg [15:0] noise_r12, noise_r13, noise_r14;
  reg [31:0] noise_power_r12[0:L-1], noise_power_r13[0:L-1], noise_power_r14[0:L-1];
  reg [31:0] noise_sq_r12, noise_sq_r13, noise_sq_r14;
  reg signed [15:0] cross_i_r12, cross_i_r13, cross_i_r14;
  reg signed [15:0] cross_q_r12, cross_q_r13, cross_q_r14;
  reg signed [15:0] z_i_r12[0:L-1], z_i_r13[0:L-1], z_i_r14[0:L-1];
  reg signed [15:0] z_q_r12[0:L-1], z_q_r13[0:L-1], z_q_r14[0:L-1];

  always @(posedge clk) begin : p_det_tree
    integer lay, pair;

    for (pair = 0; pair < 4; pair = pair + 1)
    det_quad_r12[pair] <= minor_sq_r11[2*pair] + minor_sq_r11[2*pair+1];
    det_half_r13[0] <= det_quad_r12[0] + det_quad_r12[1];
    det_half_r13[1] <= det_quad_r12[2] + det_quad_r12[3];
    det_r14 <= det_half_r13[0] + det_half_r13[1];
    for (lay = 0; lay < L; lay = lay + 1) begin
      power_r12[lay]       <= power_r11[lay];
      power_r13[lay]       <= power_r12[lay];
      power_r14[lay]       <= power_r13[lay];
      noise_power_r12[lay] <= noise_power_r11[lay];
      noise_power_r13[lay] <= noise_power_r12[lay];
      noise_power_r14[lay] <= noise_power_r13[lay];
      z_i_r12[lay]         <= saturate16(rot_i_r11[lay] >>> 14);
      z_i_r13[lay]         <= z_i_r12[lay];
      z_i_r14[lay]         <= z_i_r13[lay];
      z_q_r12[lay]         <= saturate16(rot_q_r11[lay] >>> 14);
      z_q_r13[lay]         <= z_q_r12[lay];
      z_q_r14[lay]         <= z_q_r13[lay];
    end
    noise_r12    <= noise_r11;
    noise_r13    <= noise_r12;
    noise_r14    <= noise_r13;
    noise_mant_r12 <= noise_mant_r11;
    noise_mant_r13 <= noise_mant_r12;
    noise_mant_r14 <= noise_mant_r13;
    noise_diff_r12 <= noise_diff_r11;
    noise_diff_r13 <= noise_diff_r12;
    noise_diff_r14 <= noise_diff_r13;
    noise_sq_r12 <= noise_sq_r11;
    noise_sq_r13 <= noise_sq_r12;
    noise_sq_r14 <= noise_sq_r13;
    absent_r12   <= absent_r11;
    absent_r13   <= absent_r12;
    absent_r14   <= absent_r13;
    cross_i_r12  <= cross_i_r11;
    cross_i_r13  <= cross_i_r12;
    cross_i_r14  <= cross_i_r13;
    cross_q_r12  <= cross_q_r11;
    cross_q_r13  <= cross_q_r12;
    cross_q_r14  <= cross_q_r13;
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  generate
    for (layer = 0; layer < L; layer = layer + 1) begin : g_out
      assign out_power[16*layer+:16]       = power_r14[layer];
      assign out_z[32*layer+:32]           = {z_q_r14[layer], z_i_r14[layer]};
      assign out_noise_power[32*layer+:32] = noise_power_r14[layer];
    end
  endgenerate

  assign out_det = det_r14;
  assign out_noise = noise_r14;
  assign out_noise_mant = noise_mant_r14;
  assign out_noise_diff = noise_diff_r14;
  assign out_noise_sq = noise_sq_r14;
  assign out_cross = {cross_q_r14, cross_i_r14};
  assign out_absent = absent_r14;

endmodule
