// ============================================================================
// mrx_eq_gram.v : Gram, correlation and minor sums of one RE
// ============================================================================

module mrx_eq_gram #(
    parameter integer NUM_ANT   = 4,
    parameter integer NUM_LAYER = 2,
    parameter integer TAG_W     = 16,
    parameter integer SUM_W     = 35,
    parameter integer MINOR_W   = 34,
    parameter integer PAIRS     = 6
) (
    input  wire                            clk,
    input  wire                            rst_n,
    input  wire                            in_valid,
    input  wire [               TAG_W-1:0] in_tag,
    input  wire [32*NUM_ANT*NUM_LAYER-1:0] in_h,
    input  wire [          32*NUM_ANT-1:0] in_y,
    input  wire [                    31:0] in_noise,
    input  wire [                    31:0] in_phasor,
    output wire                            out_valid,
    output wire [               TAG_W-1:0] out_tag,
    output wire [     SUM_W*NUM_LAYER-1:0] out_power,
    output wire [     SUM_W*NUM_LAYER-1:0] out_total,
    output wire [   2*SUM_W*NUM_LAYER-1:0] out_z,
    output wire [             2*SUM_W-1:0] out_cross,
    output wire [     2*MINOR_W*PAIRS-1:0] out_minor,
    output wire [                    31:0] out_noise,
    output wire [                    31:0] out_phasor
);

  localparam integer A = NUM_ANT;
  localparam integer L = NUM_LAYER;
  localparam integer SLOTS = A / 2;
  localparam integer PAIR_SLOTS = (PAIRS + 1) / 2;
  localparam integer PROD_W = 32;
  localparam integer ANT_P_W = 32;
  localparam integer STAGES = 7;

  // Antennas of pair index k, in the order (0,1), (0,2), ..., (A-2,A-1)
  function automatic integer pair_first;
    input integer index;
    integer first, second, count;
    begin
      pair_first = 0;
      count = 0;
      for (first = 0; first < A; first = first + 1)
      for (second = first + 1; second < A; second = second + 1) begin
        if (count == index) pair_first = first;
        count = count + 1;
      end
    end
  endfunction

  function automatic integer pair_second;
    input integer index;
    integer first, second, count;
    begin
      pair_second = 1;
      count = 0;
      for (first = 0; first < A; first = first + 1)
      for (second = first + 1; second < A; second = second + 1) begin
        if (count == index) pair_second = second;
        count = count + 1;
      end
    end
  endfunction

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
  // Input register, held for both phases
  // --------------------------------------------------------------------------
  // Beats arrive at most every second clock, so the per-antenna products are
  // formed for half of the antennas in each of two phases.
  reg [32*A*L-1:0] h_r1;
  reg [  32*A-1:0] y_r1;
  reg [      31:0] noise_r1;
  reg [      31:0] phasor_r1;
  reg              phase_reg;

  always @(posedge clk) begin
    if (in_valid) begin
      h_r1      <= in_h;
      y_r1      <= in_y;
      noise_r1  <= in_noise;
      phasor_r1 <= in_phasor;
    end
  end

  // The phase stays on the second half between beats, so the multiplier
  // operands hold and every later stage repeats the last RE.
  always @(posedge clk) begin
    if (!rst_n) phase_reg <= 1'b1;
    else phase_reg <= !in_valid;
  end

  // --------------------------------------------------------------------------
  // Per-antenna products and sums
  // --------------------------------------------------------------------------
  wire [SUM_W-1:0] slot_power[0:SLOTS*L-1];
  wire signed [SUM_W-1:0] slot_z_i[0:SLOTS*L-1];
  wire signed [SUM_W-1:0] slot_z_q[0:SLOTS*L-1];

  genvar slot, layer;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      wire [31:0] y_first = y_r1[32*slot+:32];
      wire [31:0] y_second = y_r1[32*(slot+SLOTS)+:32];
      wire signed [15:0] y_i = phase_reg ? y_second[15:0] : y_first[15:0];
      wire signed [15:0] y_q = phase_reg ? y_second[31:16] : y_first[31:16];
      for (layer = 0; layer < L; layer = layer + 1) begin : g_layer
        wire [31:0] h_first = h_r1[32*(slot*L+layer)+:32];
        wire [31:0] h_second = h_r1[32*((slot+SLOTS)*L+layer)+:32];
        wire signed [15:0] h_i = phase_reg ? h_second[15:0] : h_first[15:0];
        wire signed [15:0] h_q = phase_reg ? h_second[31:16] : h_first[31:16];

        // Products
        reg signed [PROD_W-1:0] ii_r2, qq_r2, iy_r2, qyq_r2, iyq_r2, qyi_r2;

        always @(posedge clk) begin
          ii_r2  <= h_i * h_i;
          qq_r2  <= h_q * h_q;
          iy_r2  <= h_i * y_i;
          qyq_r2 <= h_q * y_q;
          iyq_r2 <= h_i * y_q;
          qyi_r2 <= h_q * y_i;
        end

        // Sums, z = conj(h) * y
        reg [ANT_P_W-1:0] power_r3;
        reg signed [PROD_W:0] z_i_r3, z_q_r3;

        always @(posedge clk) begin
          power_r3 <= ii_r2 + qq_r2;
          z_i_r3   <= iy_r2 + qyq_r2;
          z_q_r3   <= iyq_r2 - qyi_r2;
        end

        assign slot_power[slot*L+layer] = {{(SUM_W - ANT_P_W) {1'b0}}, power_r3};
        assign slot_z_i[slot*L+layer]   = {{(SUM_W - PROD_W - 1) {z_i_r3[PROD_W]}}, z_i_r3};
        assign slot_z_q[slot*L+layer]   = {{(SUM_W - PROD_W - 1) {z_q_r3[PROD_W]}}, z_q_r3};
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Slot sums and phase accumulation
  // --------------------------------------------------------------------------
  // The sums of an RE are taken once, on its second phase, so every later
  // stage and its multipliers change once per RE.
  reg phase_r2, phase_r3, phase_r4;

  always @(posedge clk) begin
    phase_r2 <= phase_reg;
    phase_r3 <= phase_r2;
    phase_r4 <= phase_r3;
  end

  // Every sum wider than 32 bits is carried as a low part of LOW_W bits with
  // its carries and a high part, and joined in r6, so no stage adds more
  // than 32 bits. The noise power enters the total in the first phase.
  localparam integer LOW_W = 17;
  localparam integer HIGH_W = SUM_W - LOW_W;
  localparam integer MINOR_HIGH_W = MINOR_W - LOW_W;
  localparam integer NOISE_HIGH_W = 32 - LOW_W;

  function automatic [LOW_W:0] low_add;
    input [LOW_W-1:0] first;
    input [LOW_W-1:0] second;
    begin
      low_add = {1'b0, first} + {1'b0, second};
    end
  endfunction

  function automatic [SUM_W-1:0] join_sum;
    input [HIGH_W-1:0] high;
    input [LOW_W+1:0] low;
    begin
      join_sum = {high + {{(HIGH_W - 2) {1'b0}}, low[LOW_W+1:LOW_W]}, low[LOW_W-1:0]};
    end
  endfunction

  function automatic [SUM_W-1:0] join_total;
    input [HIGH_W-1:0] high;
    input [LOW_W+2:0] low;
    begin
      join_total = {high + {{(HIGH_W - 3) {1'b0}}, low[LOW_W+2:LOW_W]}, low[LOW_W-1:0]};
    end
  endfunction

  reg [31:0] noise_r2, noise_r3, noise_r4, noise_r5, noise_r6;
  reg [31:0] phasor_r2, phasor_r3, phasor_r4, phasor_r5, phasor_r6;

  reg [LOW_W:0] power_low_r4[0:L-1], power_low_hold[0:L-1];
  reg [HIGH_W-1:0] power_high_r4[0:L-1], power_high_hold[0:L-1], power_high_r5[0:L-1];
  reg [LOW_W+1:0] power_low_r5[0:L-1], total_low_hold[0:L-1];
  reg [HIGH_W-1:0] total_high_hold[0:L-1], total_high_r5[0:L-1];
  reg [LOW_W+2:0] total_low_r5[0:L-1];
  reg [LOW_W:0] z_i_low_r4[0:L-1], z_i_low_hold[0:L-1];
  reg [LOW_W:0] z_q_low_r4[0:L-1], z_q_low_hold[0:L-1];
  reg [HIGH_W-1:0] z_i_high_r4[0:L-1], z_i_high_hold[0:L-1], z_i_high_r5[0:L-1];
  reg [HIGH_W-1:0] z_q_high_r4[0:L-1], z_q_high_hold[0:L-1], z_q_high_r5[0:L-1];
  reg [LOW_W+1:0] z_i_low_r5[0:L-1], z_q_low_r5[0:L-1];

  wire [LOW_W-1:0] noise_low_r4 = noise_r4[LOW_W-1:0];
  wire [HIGH_W-1:0] noise_high_r4 = {{(HIGH_W - NOISE_HIGH_W) {1'b0}}, noise_r4[31:LOW_W]};

  always @(posedge clk) begin : p_slot_sum
    integer lay;

    for (lay = 0; lay < L; lay = lay + 1) begin
      power_low_r4[lay] <= low_add(
          slot_power[lay][LOW_W-1:0],
          (SLOTS > 1) ? slot_power[(SLOTS-1)*L+lay][LOW_W-1:0] : {LOW_W{1'b0}}
      );
      power_high_r4[lay] <= slot_power[lay][SUM_W-1:LOW_W] +
          ((SLOTS > 1) ? slot_power[(SLOTS-1)*L+lay][SUM_W-1:LOW_W] : {HIGH_W{1'b0}});
      z_i_low_r4[lay] <= low_add(
          slot_z_i[lay][LOW_W-1:0],
          (SLOTS > 1) ? slot_z_i[(SLOTS-1)*L+lay][LOW_W-1:0] : {LOW_W{1'b0}}
      );
      z_q_low_r4[lay] <= low_add(
          slot_z_q[lay][LOW_W-1:0],
          (SLOTS > 1) ? slot_z_q[(SLOTS-1)*L+lay][LOW_W-1:0] : {LOW_W{1'b0}}
      );
      z_i_high_r4[lay] <= slot_z_i[lay][SUM_W-1:LOW_W] +
          ((SLOTS > 1) ? slot_z_i[(SLOTS-1)*L+lay][SUM_W-1:LOW_W] : {HIGH_W{1'b0}});
      z_q_high_r4[lay] <= slot_z_q[lay][SUM_W-1:LOW_W] +
          ((SLOTS > 1) ? slot_z_q[(SLOTS-1)*L+lay][SUM_W-1:LOW_W] : {HIGH_W{1'b0}});
    end
  end

  always @(posedge clk) begin : p_accumulate
    integer lay;

    for (lay = 0; lay < L; lay = lay + 1) begin
      if (!phase_r4) begin
        power_low_hold[lay] <= power_low_r4[lay];
        power_high_hold[lay] <= power_high_r4[lay];
        total_low_hold[lay] <= {1'b0, power_low_r4[lay]} + {2'b00, noise_low_r4};
        total_high_hold[lay] <= power_high_r4[lay] + noise_high_r4;
        z_i_low_hold[lay] <= z_i_low_r4[lay];
        z_q_low_hold[lay] <= z_q_low_r4[lay];
        z_i_high_hold[lay] <= z_i_high_r4[lay];
        z_q_high_hold[lay] <= z_q_high_r4[lay];
      end
      if (phase_r4) begin
        power_low_r5[lay] <= {1'b0, power_low_hold[lay]} + {1'b0, power_low_r4[lay]};
        power_high_r5[lay] <= power_high_hold[lay] + power_high_r4[lay];
        total_low_r5[lay] <= {1'b0, total_low_hold[lay]} + {2'b00, power_low_r4[lay]};
        total_high_r5[lay] <= total_high_hold[lay] + power_high_r4[lay];
        z_i_low_r5[lay] <= {1'b0, z_i_low_hold[lay]} + {1'b0, z_i_low_r4[lay]};
        z_q_low_r5[lay] <= {1'b0, z_q_low_hold[lay]} + {1'b0, z_q_low_r4[lay]};
        z_i_high_r5[lay] <= z_i_high_hold[lay] + z_i_high_r4[lay];
        z_q_high_r5[lay] <= z_q_high_hold[lay] + z_q_high_r4[lay];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Cross term and minors (two layers)
  // --------------------------------------------------------------------------
  wire [       LOW_W+1:0] cross_i_low_r5;
  wire [       LOW_W+1:0] cross_q_low_r5;
  wire [      HIGH_W-1:0] cross_i_high_r5;
  wire [      HIGH_W-1:0] cross_q_high_r5;
  wire [         LOW_W:0] minor_i_low_r5  [0:PAIRS-1];
  wire [         LOW_W:0] minor_q_low_r5  [0:PAIRS-1];
  wire [MINOR_HIGH_W-1:0] minor_i_high_r5 [0:PAIRS-1];
  wire [MINOR_HIGH_W-1:0] minor_q_high_r5 [0:PAIRS-1];

  generate
    if (L == 2) begin : g_two_layers
      wire signed [SUM_W-1:0] slot_c_i[0:SLOTS-1];
      wire signed [SUM_W-1:0] slot_c_q[0:SLOTS-1];

      for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_cross
        wire [63:0] h_first = h_r1[64*slot+:64];
        wire [63:0] h_second = h_r1[64*(slot+SLOTS)+:64];
        wire [63:0] h_pair = phase_reg ? h_second : h_first;
        wire signed [15:0] h0_i = h_pair[15:0];
        wire signed [15:0] h0_q = h_pair[31:16];
        wire signed [15:0] h1_i = h_pair[47:32];
        wire signed [15:0] h1_q = h_pair[63:48];

        // c = conj(h0) * h1
        reg signed [PROD_W-1:0] ii_r2, qq_r2, iq_r2, qi_r2;
        reg signed [PROD_W:0] c_i_r3, c_q_r3;

        always @(posedge clk) begin
          ii_r2  <= h0_i * h1_i;
          qq_r2  <= h0_q * h1_q;
          iq_r2  <= h0_i * h1_q;
          qi_r2  <= h0_q * h1_i;
          c_i_r3 <= ii_r2 + qq_r2;
          c_q_r3 <= iq_r2 - qi_r2;
        end

        assign slot_c_i[slot] = {{(SUM_W - PROD_W - 1) {c_i_r3[PROD_W]}}, c_i_r3};
        assign slot_c_q[slot] = {{(SUM_W - PROD_W - 1) {c_q_r3[PROD_W]}}, c_q_r3};
      end

      reg [LOW_W:0] c_i_low_r4, c_q_low_r4, c_i_low_hold, c_q_low_hold;
      reg [HIGH_W-1:0] c_i_high_r4, c_q_high_r4, c_i_high_hold, c_q_high_hold;
      reg [LOW_W+1:0] c_i_low_r5, c_q_low_r5;
      reg [HIGH_W-1:0] c_i_high_r5, c_q_high_r5;

      always @(posedge clk) begin
        c_i_low_r4 <= low_add(
            slot_c_i[0][LOW_W-1:0], (SLOTS > 1) ? slot_c_i[SLOTS-1][LOW_W-1:0] : {LOW_W{1'b0}}
        );
        c_q_low_r4 <= low_add(
            slot_c_q[0][LOW_W-1:0], (SLOTS > 1) ? slot_c_q[SLOTS-1][LOW_W-1:0] : {LOW_W{1'b0}}
        );
        c_i_high_r4 <= slot_c_i[0][SUM_W-1:LOW_W] +
            ((SLOTS > 1) ? slot_c_i[SLOTS-1][SUM_W-1:LOW_W] : {HIGH_W{1'b0}});
        c_q_high_r4 <= slot_c_q[0][SUM_W-1:LOW_W] +
            ((SLOTS > 1) ? slot_c_q[SLOTS-1][SUM_W-1:LOW_W] : {HIGH_W{1'b0}});
        if (!phase_r4) begin
          c_i_low_hold  <= c_i_low_r4;
          c_q_low_hold  <= c_q_low_r4;
          c_i_high_hold <= c_i_high_r4;
          c_q_high_hold <= c_q_high_r4;
        end
        if (phase_r4) begin
          c_i_low_r5  <= {1'b0, c_i_low_hold} + {1'b0, c_i_low_r4};
          c_q_low_r5  <= {1'b0, c_q_low_hold} + {1'b0, c_q_low_r4};
          c_i_high_r5 <= c_i_high_hold + c_i_high_r4;
          c_q_high_r5 <= c_q_high_hold + c_q_high_r4;
        end
      end

      assign cross_i_low_r5  = c_i_low_r5;
      assign cross_q_low_r5  = c_q_low_r5;
      assign cross_i_high_r5 = c_i_high_r5;
      assign cross_q_high_r5 = c_q_high_r5;

      // Minors h(a,0) h(b,1) - h(a,1) h(b,0), half of the pairs per phase
      genvar pair_slot;
      for (pair_slot = 0; pair_slot < PAIR_SLOTS; pair_slot = pair_slot + 1) begin : g_minor
        localparam integer PAIR0 = pair_slot;
        localparam integer PAIR1 = (pair_slot + PAIR_SLOTS < PAIRS) ? pair_slot + PAIR_SLOTS : pair_slot;
        localparam integer FIRST0 = pair_first(PAIR0);
        localparam integer SECOND0 = pair_second(PAIR0);
        localparam integer FIRST1 = pair_first(PAIR1);
        localparam integer SECOND1 = pair_second(PAIR1);

        wire [63:0] a_both = phase_reg ? h_r1[64*FIRST1+:64] : h_r1[64*FIRST0+:64];
        wire [63:0] b_both = phase_reg ? h_r1[64*SECOND1+:64] : h_r1[64*SECOND0+:64];
        wire signed [15:0] a0_i = a_both[15:0];
        wire signed [15:0] a0_q = a_both[31:16];
        wire signed [15:0] a1_i = a_both[47:32];
        wire signed [15:0] a1_q = a_both[63:48];
        wire signed [15:0] b0_i = b_both[15:0];
        wire signed [15:0] b0_q = b_both[31:16];
        wire signed [15:0] b1_i = b_both[47:32];
        wire signed [15:0] b1_q = b_both[63:48];

        reg signed [PROD_W-1:0] p_ii_r2, p_qq_r2, p_iq_r2, p_qi_r2;
        reg signed [PROD_W-1:0] q_ii_r2, q_qq_r2, q_iq_r2, q_qi_r2;
        reg signed [PROD_W:0] p_i_r3, p_q_r3, q_i_r3, q_q_r3;
        reg [LOW_W:0] m_i_low_r4, m_q_low_r4, m_i_low_hold, m_q_low_hold;
        reg [LOW_W:0] m0_i_low_r5, m0_q_low_r5, m1_i_low_r5, m1_q_low_r5;
        reg [MINOR_HIGH_W-1:0] m_i_high_r4, m_q_high_r4, m_i_high_hold, m_q_high_hold;
        reg [MINOR_HIGH_W-1:0] m0_i_high_r5, m0_q_high_r5, m1_i_high_r5, m1_q_high_r5;
        wire [MINOR_W-1:0] p_i_wide = {p_i_r3[PROD_W], p_i_r3};
        wire [MINOR_W-1:0] p_q_wide = {p_q_r3[PROD_W], p_q_r3};
        wire [MINOR_W-1:0] q_i_wide = {q_i_r3[PROD_W], q_i_r3};
        wire [MINOR_W-1:0] q_q_wide = {q_q_r3[PROD_W], q_q_r3};

        always @(posedge clk) begin
          p_ii_r2 <= a0_i * b1_i;
          p_qq_r2 <= a0_q * b1_q;
          p_iq_r2 <= a0_i * b1_q;
          p_qi_r2 <= a0_q * b1_i;
          q_ii_r2 <= a1_i * b0_i;
          q_qq_r2 <= a1_q * b0_q;
          q_iq_r2 <= a1_i * b0_q;
          q_qi_r2 <= a1_q * b0_i;
          p_i_r3 <= p_ii_r2 - p_qq_r2;
          p_q_r3 <= p_iq_r2 + p_qi_r2;
          q_i_r3 <= q_ii_r2 - q_qq_r2;
          q_q_r3 <= q_iq_r2 + q_qi_r2;
          m_i_low_r4 <= {1'b0, p_i_wide[LOW_W-1:0]} - {1'b0, q_i_wide[LOW_W-1:0]};
          m_q_low_r4 <= {1'b0, p_q_wide[LOW_W-1:0]} - {1'b0, q_q_wide[LOW_W-1:0]};
          m_i_high_r4 <= p_i_wide[MINOR_W-1:LOW_W] - q_i_wide[MINOR_W-1:LOW_W];
          m_q_high_r4 <= p_q_wide[MINOR_W-1:LOW_W] - q_q_wide[MINOR_W-1:LOW_W];
          if (!phase_r4) begin
            m_i_low_hold  <= m_i_low_r4;
            m_q_low_hold  <= m_q_low_r4;
            m_i_high_hold <= m_i_high_r4;
            m_q_high_hold <= m_q_high_r4;
          end
          if (phase_r4) begin
            m0_i_low_r5  <= m_i_low_hold;
            m0_q_low_r5  <= m_q_low_hold;
            m0_i_high_r5 <= m_i_high_hold;
            m0_q_high_r5 <= m_q_high_hold;
            m1_i_low_r5  <= m_i_low_r4;
            m1_q_low_r5  <= m_q_low_r4;
            m1_i_high_r5 <= m_i_high_r4;
            m1_q_high_r5 <= m_q_high_r4;
          end
        end

        assign minor_i_low_r5[PAIR0]  = m0_i_low_r5;
        assign minor_q_low_r5[PAIR0]  = m0_q_low_r5;
        assign minor_i_high_r5[PAIR0] = m0_i_high_r5;
        assign minor_q_high_r5[PAIR0] = m0_q_high_r5;
        if (PAIR1 != PAIR0) begin : g_second_phase
          assign minor_i_low_r5[PAIR1]  = m1_i_low_r5;
          assign minor_q_low_r5[PAIR1]  = m1_q_low_r5;
          assign minor_i_high_r5[PAIR1] = m1_i_high_r5;
          assign minor_q_high_r5[PAIR1] = m1_q_high_r5;
        end else begin : g_no_second_phase
          // A two-antenna build has a single pair, formed in the first phase
          /* verilator lint_off UNUSEDSIGNAL */
          wire unused_second = |{m1_i_low_r5, m1_q_low_r5, m1_i_high_r5, m1_q_high_r5};
          /* verilator lint_on UNUSEDSIGNAL */
        end
      end
    end else begin : g_one_layer
      assign cross_i_low_r5     = {(LOW_W + 2) {1'b0}};
      assign cross_q_low_r5     = {(LOW_W + 2) {1'b0}};
      assign cross_i_high_r5    = {HIGH_W{1'b0}};
      assign cross_q_high_r5    = {HIGH_W{1'b0}};
      assign minor_i_low_r5[0]  = {(LOW_W + 1) {1'b0}};
      assign minor_q_low_r5[0]  = {(LOW_W + 1) {1'b0}};
      assign minor_i_high_r5[0] = {MINOR_HIGH_W{1'b0}};
      assign minor_q_high_r5[0] = {MINOR_HIGH_W{1'b0}};
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Noise and phasor delay
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    noise_r2  <= noise_r1;
    noise_r3  <= noise_r2;
    noise_r4  <= noise_r3;
    noise_r6  <= noise_r5;
    phasor_r2 <= phasor_r1;
    phasor_r3 <= phasor_r2;
    phasor_r4 <= phasor_r3;
    phasor_r6 <= phasor_r5;
    if (phase_r4) begin
      noise_r5  <= noise_r4;
      phasor_r5 <= phasor_r4;
    end
  end

  // --------------------------------------------------------------------------
  // Joined sums
  // --------------------------------------------------------------------------
  // The borrow of a low difference is its top bit, a carry of 0 or -1
  function automatic [MINOR_W-1:0] join_difference;
    input [MINOR_HIGH_W-1:0] high;
    input [LOW_W:0] low;
    begin
      join_difference = {high + {MINOR_HIGH_W{low[LOW_W]}}, low[LOW_W-1:0]};
    end
  endfunction

  reg [SUM_W-1:0] power_r6[0:L-1], total_r6[0:L-1];
  reg [SUM_W-1:0] z_i_r6[0:L-1], z_q_r6[0:L-1];
  reg [SUM_W-1:0] cross_i_r6, cross_q_r6;
  reg [MINOR_W-1:0] minor_i_r6[0:PAIRS-1], minor_q_r6[0:PAIRS-1];

  always @(posedge clk) begin : p_join
    integer lay, pair;

    for (lay = 0; lay < L; lay = lay + 1) begin
      power_r6[lay] <= join_sum(power_high_r5[lay], power_low_r5[lay]);
      total_r6[lay] <= join_total(total_high_r5[lay], total_low_r5[lay]);
      z_i_r6[lay]   <= join_sum(z_i_high_r5[lay], z_i_low_r5[lay]);
      z_q_r6[lay]   <= join_sum(z_q_high_r5[lay], z_q_low_r5[lay]);
    end
    for (pair = 0; pair < PAIRS; pair = pair + 1) begin
      minor_i_r6[pair] <= join_difference(minor_i_high_r5[pair], minor_i_low_r5[pair]);
      minor_q_r6[pair] <= join_difference(minor_q_high_r5[pair], minor_q_low_r5[pair]);
    end
    cross_i_r6 <= join_sum(cross_i_high_r5, cross_i_low_r5);
    cross_q_r6 <= join_sum(cross_q_high_r5, cross_q_low_r5);
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  generate
    for (layer = 0; layer < L; layer = layer + 1) begin : g_out
      assign out_power[SUM_W*layer+:SUM_W] = power_r6[layer];
      assign out_total[SUM_W*layer+:SUM_W] = total_r6[layer];
      assign out_z[2*SUM_W*layer+:2*SUM_W] = {z_q_r6[layer], z_i_r6[layer]};
    end
    for (slot = 0; slot < PAIRS; slot = slot + 1) begin : g_out_minor
      assign out_minor[2*MINOR_W*slot+:2*MINOR_W] = {minor_q_r6[slot], minor_i_r6[slot]};
    end
  endgenerate

  assign out_cross  = {cross_q_r6, cross_i_r6};
  assign out_noise  = noise_r6;
  assign out_phasor = phasor_r6;

endmodule
