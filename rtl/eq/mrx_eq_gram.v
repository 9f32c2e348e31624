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
    input  wire [                    31:0] in_noise,
    input  wire [                    23:0] in_floor,
    input  wire                            in_y_valid,
    input  wire [32*NUM_ANT*NUM_LAYER-1:0] in_y_h,
    input  wire [          32*NUM_ANT-1:0] in_y,
    input  wire [                    31:0] in_y_phasor,
    output wire                            out_valid,
    output wire [               TAG_W-1:0] out_tag,
    output wire [     SUM_W*NUM_LAYER-1:0] out_power,
    output wire [     SUM_W*NUM_LAYER-1:0] out_total,
    output wire [             2*SUM_W-1:0] out_cross,
    output wire [     2*MINOR_W*PAIRS-1:0] out_minor,
    output wire [                    31:0] out_noise,
    output wire                            out_z_valid,
    output wire [   2*SUM_W*NUM_LAYER-1:0] out_z,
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
  // Valid and tag pipelines
  // --------------------------------------------------------------------------
  // The channel terms start from the beat itself, and z starts once y has
  // returned from the data RE buffer. The phasor travels with y.
  // The stage valids are observed by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [STAGES-1:0] valid_line;
  wire [STAGES-1:0] z_valid_line;
  /* verilator lint_on UNUSEDSIGNAL */

  mrx_delay_line #(
      .TAG_W (32),
      .STAGES(STAGES)
  ) u_z_valid_line (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (in_y_valid),
      .in_tag     (in_y_phasor),
      .stage_valid(z_valid_line),
      .out_valid  (out_z_valid),
      .out_tag    (out_phasor)
  );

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
  // Input register, held for both phases
  // --------------------------------------------------------------------------
  // Beats arrive at most every second clock, so the per-antenna products are
  // formed for half of the antennas in each of two phases.
  reg [32*A*L-1:0] in_h_reg;
  reg [      31:0] in_noise_reg;
  reg [      23:0] in_floor_reg;
  reg              phase_reg;
  reg [32*A*L-1:0] in_y_h_reg;
  reg [  32*A-1:0] in_y_reg;
  reg              z_phase_reg;

  always @(posedge clk) begin
    if (in_valid) begin
      in_h_reg     <= in_h;
      in_noise_reg <= in_noise;
      in_floor_reg <= in_floor;
    end
    if (in_y_valid) begin
      in_y_h_reg <= in_y_h;
      in_y_reg   <= in_y;
    end
  end

  // The phase stays on the second half between beats, so the multiplier
  // operands hold and every later stage repeats the last RE.
  always @(posedge clk) begin
    if (!rst_n) begin
      phase_reg   <= 1'b1;
      z_phase_reg <= 1'b1;
    end else begin
      phase_reg   <= !in_valid;
      z_phase_reg <= !in_y_valid;
    end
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
      wire [31:0] y_first = in_y_reg[32*slot+:32];
      wire [31:0] y_second = in_y_reg[32*(slot+SLOTS)+:32];
      wire signed [15:0] y_i = z_phase_reg ? y_second[15:0] : y_first[15:0];
      wire signed [15:0] y_q = z_phase_reg ? y_second[31:16] : y_first[31:16];
      for (layer = 0; layer < L; layer = layer + 1) begin : g_layer
        wire [31:0] h_first = in_h_reg[32*(slot*L+layer)+:32];
        wire [31:0] h_second = in_h_reg[32*((slot+SLOTS)*L+layer)+:32];
        wire signed [15:0] h_i = phase_reg ? h_second[15:0] : h_first[15:0];
        wire signed [15:0] h_q = phase_reg ? h_second[31:16] : h_first[31:16];
        wire [31:0] zh_first = in_y_h_reg[32*(slot*L+layer)+:32];
        wire [31:0] zh_second = in_y_h_reg[32*((slot+SLOTS)*L+layer)+:32];
        wire signed [15:0] zh_i = z_phase_reg ? zh_second[15:0] : zh_first[15:0];
        wire signed [15:0] zh_q = z_phase_reg ? zh_second[31:16] : zh_first[31:16];

        // Products
        reg signed [PROD_W-1:0]
            product_ii_reg,
            product_qq_reg,
            product_iy_reg,
            product_qyq_reg,
            product_iyq_reg,
            product_qyi_reg;

        always @(posedge clk) begin
          product_ii_reg  <= h_i * h_i;
          product_qq_reg  <= h_q * h_q;
          product_iy_reg  <= zh_i * y_i;
          product_qyq_reg <= zh_q * y_q;
          product_iyq_reg <= zh_i * y_q;
          product_qyi_reg <= zh_q * y_i;
        end

        // Sums, z = conj(h) * y
        reg [ANT_P_W-1:0] antenna_power_reg;
        reg signed [PROD_W:0] antenna_z_i_reg, antenna_z_q_reg;

        always @(posedge clk) begin
          antenna_power_reg <= product_ii_reg + product_qq_reg;
          antenna_z_i_reg   <= product_iy_reg + product_qyq_reg;
          antenna_z_q_reg   <= product_iyq_reg - product_qyi_reg;
        end

        assign slot_power[slot*L+layer] = {{(SUM_W - ANT_P_W) {1'b0}}, antenna_power_reg};
        assign slot_z_i[slot*L+layer] = {
          {(SUM_W - PROD_W - 1) {antenna_z_i_reg[PROD_W]}}, antenna_z_i_reg
        };
        assign slot_z_q[slot*L+layer] = {
          {(SUM_W - PROD_W - 1) {antenna_z_q_reg[PROD_W]}}, antenna_z_q_reg
        };
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Slot sums and phase accumulation
  // --------------------------------------------------------------------------
  // The sums of an RE are taken once, on its second phase, so every later
  // stage and its multipliers change once per RE.
  reg product_phase_reg, antenna_phase_reg, slot_phase_reg;
  reg z_product_phase_reg, z_antenna_phase_reg, z_slot_phase_reg;

  always @(posedge clk) begin
    product_phase_reg   <= phase_reg;
    antenna_phase_reg   <= product_phase_reg;
    slot_phase_reg      <= antenna_phase_reg;
    z_product_phase_reg <= z_phase_reg;
    z_antenna_phase_reg <= z_product_phase_reg;
    z_slot_phase_reg    <= z_antenna_phase_reg;
  end

  // Every sum wider than 32 bits is carried as a low part of LOW_W bits with
  // its carries and a high part, and joined one stage later, so no stage adds more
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

  reg [31:0] product_noise_reg, antenna_noise_reg, slot_noise_reg, accum_noise_reg, join_noise_reg;

  reg [LOW_W:0] slot_power_low_reg[0:L-1], hold_power_low_reg[0:L-1];
  reg [HIGH_W-1:0]
      slot_power_high_reg[0:L-1], hold_power_high_reg[0:L-1], accum_power_high_reg[0:L-1];
  reg [LOW_W+1:0] accum_power_low_reg[0:L-1], hold_total_low_reg[0:L-1];
  reg [HIGH_W-1:0] hold_total_high_reg[0:L-1], accum_total_high_reg[0:L-1];
  reg [LOW_W+2:0] accum_total_low_reg[0:L-1];
  reg [LOW_W:0] slot_z_i_low_reg[0:L-1], hold_z_i_low_reg[0:L-1];
  reg [LOW_W:0] slot_z_q_low_reg[0:L-1], hold_z_q_low_reg[0:L-1];
  reg [HIGH_W-1:0] slot_z_i_high_reg[0:L-1], hold_z_i_high_reg[0:L-1], accum_z_i_high_reg[0:L-1];
  reg [HIGH_W-1:0] slot_z_q_high_reg[0:L-1], hold_z_q_high_reg[0:L-1], accum_z_q_high_reg[0:L-1];
  reg [LOW_W+1:0] accum_z_i_low_reg[0:L-1], accum_z_q_low_reg[0:L-1];

  wire [ LOW_W-1:0] slot_noise_low = slot_noise_reg[LOW_W-1:0];
  wire [HIGH_W-1:0] slot_noise_high = {{(HIGH_W - NOISE_HIGH_W) {1'b0}}, slot_noise_reg[31:LOW_W]};

  always @(posedge clk) begin : p_slot_sum
    integer lay;

    for (lay = 0; lay < L; lay = lay + 1) begin
      slot_power_low_reg[lay] <= low_add(
          slot_power[lay][LOW_W-1:0],
          (SLOTS > 1) ? slot_power[(SLOTS-1)*L+lay][LOW_W-1:0] : {LOW_W{1'b0}}
      );
      slot_power_high_reg[lay] <= slot_power[lay][SUM_W-1:LOW_W] +
          ((SLOTS > 1) ? slot_power[(SLOTS-1)*L+lay][SUM_W-1:LOW_W] : {HIGH_W{1'b0}});
      slot_z_i_low_reg[lay] <= low_add(
          slot_z_i[lay][LOW_W-1:0],
          (SLOTS > 1) ? slot_z_i[(SLOTS-1)*L+lay][LOW_W-1:0] : {LOW_W{1'b0}}
      );
      slot_z_q_low_reg[lay] <= low_add(
          slot_z_q[lay][LOW_W-1:0],
          (SLOTS > 1) ? slot_z_q[(SLOTS-1)*L+lay][LOW_W-1:0] : {LOW_W{1'b0}}
      );
      slot_z_i_high_reg[lay] <= slot_z_i[lay][SUM_W-1:LOW_W] +
          ((SLOTS > 1) ? slot_z_i[(SLOTS-1)*L+lay][SUM_W-1:LOW_W] : {HIGH_W{1'b0}});
      slot_z_q_high_reg[lay] <= slot_z_q[lay][SUM_W-1:LOW_W] +
          ((SLOTS > 1) ? slot_z_q[(SLOTS-1)*L+lay][SUM_W-1:LOW_W] : {HIGH_W{1'b0}});
    end
  end

  always @(posedge clk) begin : p_accumulate
    integer lay;

    for (lay = 0; lay < L; lay = lay + 1) begin
      if (!slot_phase_reg) begin
        hold_power_low_reg[lay]  <= slot_power_low_reg[lay];
        hold_power_high_reg[lay] <= slot_power_high_reg[lay];
        hold_total_low_reg[lay]  <= {1'b0, slot_power_low_reg[lay]} + {2'b00, slot_noise_low};
        hold_total_high_reg[lay] <= slot_power_high_reg[lay] + slot_noise_high;
      end
      if (!z_slot_phase_reg) begin
        hold_z_i_low_reg[lay]  <= slot_z_i_low_reg[lay];
        hold_z_q_low_reg[lay]  <= slot_z_q_low_reg[lay];
        hold_z_i_high_reg[lay] <= slot_z_i_high_reg[lay];
        hold_z_q_high_reg[lay] <= slot_z_q_high_reg[lay];
      end
      if (slot_phase_reg) begin
        accum_power_low_reg[lay] <= {1'b0, hold_power_low_reg[lay]} + {1'b0, slot_power_low_reg[lay]};
        accum_power_high_reg[lay] <= hold_power_high_reg[lay] + slot_power_high_reg[lay];
        accum_total_low_reg[lay] <= {1'b0, hold_total_low_reg[lay]} + {2'b00, slot_power_low_reg[lay]};
        accum_total_high_reg[lay] <= hold_total_high_reg[lay] + slot_power_high_reg[lay];
      end
      if (z_slot_phase_reg) begin
        accum_z_i_low_reg[lay]  <= {1'b0, hold_z_i_low_reg[lay]} + {1'b0, slot_z_i_low_reg[lay]};
        accum_z_q_low_reg[lay]  <= {1'b0, hold_z_q_low_reg[lay]} + {1'b0, slot_z_q_low_reg[lay]};
        accum_z_i_high_reg[lay] <= hold_z_i_high_reg[lay] + slot_z_i_high_reg[lay];
        accum_z_q_high_reg[lay] <= hold_z_q_high_reg[lay] + slot_z_q_high_reg[lay];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Cross term and minors (two layers)
  // --------------------------------------------------------------------------
  wire [       LOW_W+1:0] accum_cross_i_low;
  wire [       LOW_W+1:0] accum_cross_q_low;
  wire [      HIGH_W-1:0] accum_cross_i_high;
  wire [      HIGH_W-1:0] accum_cross_q_high;
  wire [         LOW_W:0] accum_minor_i_low  [0:PAIRS-1];
  wire [         LOW_W:0] accum_minor_q_low  [0:PAIRS-1];
  wire [MINOR_HIGH_W-1:0] accum_minor_i_high [0:PAIRS-1];
  wire [MINOR_HIGH_W-1:0] accum_minor_q_high [0:PAIRS-1];

  generate
    if (L == 2) begin : g_two_layers
      wire signed [SUM_W-1:0] slot_c_i[0:SLOTS-1];
      wire signed [SUM_W-1:0] slot_c_q[0:SLOTS-1];

      for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_cross
        wire [63:0] h_first = in_h_reg[64*slot+:64];
        wire [63:0] h_second = in_h_reg[64*(slot+SLOTS)+:64];
        wire [63:0] h_pair = phase_reg ? h_second : h_first;
        wire signed [15:0] h0_i = h_pair[15:0];
        wire signed [15:0] h0_q = h_pair[31:16];
        wire signed [15:0] h1_i = h_pair[47:32];
        wire signed [15:0] h1_q = h_pair[63:48];

        // c = conj(h0) * h1
        reg signed [PROD_W-1:0] product_ii_reg, product_qq_reg, product_iq_reg, product_qi_reg;
        reg signed [PROD_W:0] antenna_c_i_reg, antenna_c_q_reg;

        always @(posedge clk) begin
          product_ii_reg  <= h0_i * h1_i;
          product_qq_reg  <= h0_q * h1_q;
          product_iq_reg  <= h0_i * h1_q;
          product_qi_reg  <= h0_q * h1_i;
          antenna_c_i_reg <= product_ii_reg + product_qq_reg;
          antenna_c_q_reg <= product_iq_reg - product_qi_reg;
        end

        assign slot_c_i[slot] = {{(SUM_W - PROD_W - 1) {antenna_c_i_reg[PROD_W]}}, antenna_c_i_reg};
        assign slot_c_q[slot] = {{(SUM_W - PROD_W - 1) {antenna_c_q_reg[PROD_W]}}, antenna_c_q_reg};
      end

      reg [LOW_W:0] slot_c_i_low_reg, slot_c_q_low_reg, hold_c_i_low_reg, hold_c_q_low_reg;
      reg [HIGH_W-1:0] slot_c_i_high_reg, slot_c_q_high_reg, hold_c_i_high_reg, hold_c_q_high_reg;
      reg [LOW_W+1:0] accum_c_i_low_reg, accum_c_q_low_reg;
      reg [HIGH_W-1:0] accum_c_i_high_reg, accum_c_q_high_reg;

      always @(posedge clk) begin
        slot_c_i_low_reg <= low_add(
            slot_c_i[0][LOW_W-1:0], (SLOTS > 1) ? slot_c_i[SLOTS-1][LOW_W-1:0] : {LOW_W{1'b0}}
        );
        slot_c_q_low_reg <= low_add(
            slot_c_q[0][LOW_W-1:0], (SLOTS > 1) ? slot_c_q[SLOTS-1][LOW_W-1:0] : {LOW_W{1'b0}}
        );
        slot_c_i_high_reg <= slot_c_i[0][SUM_W-1:LOW_W] +
            ((SLOTS > 1) ? slot_c_i[SLOTS-1][SUM_W-1:LOW_W] : {HIGH_W{1'b0}});
        slot_c_q_high_reg <= slot_c_q[0][SUM_W-1:LOW_W] +
            ((SLOTS > 1) ? slot_c_q[SLOTS-1][SUM_W-1:LOW_W] : {HIGH_W{1'b0}});
        if (!slot_phase_reg) begin
          hold_c_i_low_reg  <= slot_c_i_low_reg;
          hold_c_q_low_reg  <= slot_c_q_low_reg;
          hold_c_i_high_reg <= slot_c_i_high_reg;
          hold_c_q_high_reg <= slot_c_q_high_reg;
        end
        if (slot_phase_reg) begin
          accum_c_i_low_reg  <= {1'b0, hold_c_i_low_reg} + {1'b0, slot_c_i_low_reg};
          accum_c_q_low_reg  <= {1'b0, hold_c_q_low_reg} + {1'b0, slot_c_q_low_reg};
          accum_c_i_high_reg <= hold_c_i_high_reg + slot_c_i_high_reg;
          accum_c_q_high_reg <= hold_c_q_high_reg + slot_c_q_high_reg;
        end
      end

      assign accum_cross_i_low  = accum_c_i_low_reg;
      assign accum_cross_q_low  = accum_c_q_low_reg;
      assign accum_cross_i_high = accum_c_i_high_reg;
      assign accum_cross_q_high = accum_c_q_high_reg;

      // Minors h(a,0) h(b,1) - h(a,1) h(b,0), half of the pairs per phase
      genvar pair_slot;
      for (pair_slot = 0; pair_slot < PAIR_SLOTS; pair_slot = pair_slot + 1) begin : g_minor
        localparam integer PAIR0 = pair_slot;
        localparam integer PAIR1 = (pair_slot + PAIR_SLOTS < PAIRS) ? pair_slot + PAIR_SLOTS : pair_slot;
        localparam integer FIRST0 = pair_first(PAIR0);
        localparam integer SECOND0 = pair_second(PAIR0);
        localparam integer FIRST1 = pair_first(PAIR1);
        localparam integer SECOND1 = pair_second(PAIR1);

        wire [63:0] a_both = phase_reg ? in_h_reg[64*FIRST1+:64] : in_h_reg[64*FIRST0+:64];
        wire [63:0] b_both = phase_reg ? in_h_reg[64*SECOND1+:64] : in_h_reg[64*SECOND0+:64];
        wire signed [15:0] a0_i = a_both[15:0];
        wire signed [15:0] a0_q = a_both[31:16];
        wire signed [15:0] a1_i = a_both[47:32];
        wire signed [15:0] a1_q = a_both[63:48];
        wire signed [15:0] b0_i = b_both[15:0];
        wire signed [15:0] b0_q = b_both[31:16];
        wire signed [15:0] b1_i = b_both[47:32];
        wire signed [15:0] b1_q = b_both[63:48];

        reg signed [PROD_W-1:0]
            product_p_ii_reg, product_p_qq_reg, product_p_iq_reg, product_p_qi_reg;
        reg signed [PROD_W-1:0]
            product_q_ii_reg, product_q_qq_reg, product_q_iq_reg, product_q_qi_reg;
        reg signed [PROD_W:0] antenna_p_i_reg, antenna_p_q_reg, antenna_q_i_reg, antenna_q_q_reg;
        reg [LOW_W:0] slot_m_i_low_reg, slot_m_q_low_reg, hold_m_i_low_reg, hold_m_q_low_reg;
        reg [LOW_W:0]
            accum_m0_i_low_reg, accum_m0_q_low_reg, accum_m1_i_low_reg, accum_m1_q_low_reg;
        reg [MINOR_HIGH_W-1:0]
            slot_m_i_high_reg, slot_m_q_high_reg, hold_m_i_high_reg, hold_m_q_high_reg;
        reg [MINOR_HIGH_W-1:0]
            accum_m0_i_high_reg, accum_m0_q_high_reg, accum_m1_i_high_reg, accum_m1_q_high_reg;
        wire [MINOR_W-1:0] p_i_wide = {antenna_p_i_reg[PROD_W], antenna_p_i_reg};
        wire [MINOR_W-1:0] p_q_wide = {antenna_p_q_reg[PROD_W], antenna_p_q_reg};
        wire [MINOR_W-1:0] q_i_wide = {antenna_q_i_reg[PROD_W], antenna_q_i_reg};
        wire [MINOR_W-1:0] q_q_wide = {antenna_q_q_reg[PROD_W], antenna_q_q_reg};

        always @(posedge clk) begin
          product_p_ii_reg  <= a0_i * b1_i;
          product_p_qq_reg  <= a0_q * b1_q;
          product_p_iq_reg  <= a0_i * b1_q;
          product_p_qi_reg  <= a0_q * b1_i;
          product_q_ii_reg  <= a1_i * b0_i;
          product_q_qq_reg  <= a1_q * b0_q;
          product_q_iq_reg  <= a1_i * b0_q;
          product_q_qi_reg  <= a1_q * b0_i;
          antenna_p_i_reg   <= product_p_ii_reg - product_p_qq_reg;
          antenna_p_q_reg   <= product_p_iq_reg + product_p_qi_reg;
          antenna_q_i_reg   <= product_q_ii_reg - product_q_qq_reg;
          antenna_q_q_reg   <= product_q_iq_reg + product_q_qi_reg;
          slot_m_i_low_reg  <= {1'b0, p_i_wide[LOW_W-1:0]} - {1'b0, q_i_wide[LOW_W-1:0]};
          slot_m_q_low_reg  <= {1'b0, p_q_wide[LOW_W-1:0]} - {1'b0, q_q_wide[LOW_W-1:0]};
          slot_m_i_high_reg <= p_i_wide[MINOR_W-1:LOW_W] - q_i_wide[MINOR_W-1:LOW_W];
          slot_m_q_high_reg <= p_q_wide[MINOR_W-1:LOW_W] - q_q_wide[MINOR_W-1:LOW_W];
          if (!slot_phase_reg) begin
            hold_m_i_low_reg  <= slot_m_i_low_reg;
            hold_m_q_low_reg  <= slot_m_q_low_reg;
            hold_m_i_high_reg <= slot_m_i_high_reg;
            hold_m_q_high_reg <= slot_m_q_high_reg;
          end
          if (slot_phase_reg) begin
            accum_m0_i_low_reg  <= hold_m_i_low_reg;
            accum_m0_q_low_reg  <= hold_m_q_low_reg;
            accum_m0_i_high_reg <= hold_m_i_high_reg;
            accum_m0_q_high_reg <= hold_m_q_high_reg;
            accum_m1_i_low_reg  <= slot_m_i_low_reg;
            accum_m1_q_low_reg  <= slot_m_q_low_reg;
            accum_m1_i_high_reg <= slot_m_i_high_reg;
            accum_m1_q_high_reg <= slot_m_q_high_reg;
          end
        end

        assign accum_minor_i_low[PAIR0]  = accum_m0_i_low_reg;
        assign accum_minor_q_low[PAIR0]  = accum_m0_q_low_reg;
        assign accum_minor_i_high[PAIR0] = accum_m0_i_high_reg;
        assign accum_minor_q_high[PAIR0] = accum_m0_q_high_reg;
        if (PAIR1 != PAIR0) begin : g_second_phase
          assign accum_minor_i_low[PAIR1]  = accum_m1_i_low_reg;
          assign accum_minor_q_low[PAIR1]  = accum_m1_q_low_reg;
          assign accum_minor_i_high[PAIR1] = accum_m1_i_high_reg;
          assign accum_minor_q_high[PAIR1] = accum_m1_q_high_reg;
        end else begin : g_no_second_phase
          // A two-antenna build has a single pair, formed in the first phase
          /* verilator lint_off UNUSEDSIGNAL */
          wire unused_second = |{accum_m1_i_low_reg, accum_m1_q_low_reg, accum_m1_i_high_reg, accum_m1_q_high_reg};
          /* verilator lint_on UNUSEDSIGNAL */
        end
      end
    end else begin : g_one_layer
      assign accum_cross_i_low     = {(LOW_W + 2) {1'b0}};
      assign accum_cross_q_low     = {(LOW_W + 2) {1'b0}};
      assign accum_cross_i_high    = {HIGH_W{1'b0}};
      assign accum_cross_q_high    = {HIGH_W{1'b0}};
      assign accum_minor_i_low[0]  = {(LOW_W + 1) {1'b0}};
      assign accum_minor_q_low[0]  = {(LOW_W + 1) {1'b0}};
      assign accum_minor_i_high[0] = {MINOR_HIGH_W{1'b0}};
      assign accum_minor_q_high[0] = {MINOR_HIGH_W{1'b0}};
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Noise delay
  // --------------------------------------------------------------------------
  // The noise power is the larger of the estimate and the floor
  wire [31:0] floor_wide = {8'd0, in_floor_reg};

  always @(posedge clk) begin
    product_noise_reg <= (in_noise_reg > floor_wide) ? in_noise_reg : floor_wide;
    antenna_noise_reg <= product_noise_reg;
    slot_noise_reg    <= antenna_noise_reg;
    join_noise_reg    <= accum_noise_reg;
    if (slot_phase_reg) accum_noise_reg <= slot_noise_reg;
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

  reg [SUM_W-1:0] join_power_reg[0:L-1], join_total_reg[0:L-1];
  reg [SUM_W-1:0] join_z_i_reg[0:L-1], join_z_q_reg[0:L-1];
  reg [SUM_W-1:0] join_cross_i_reg, join_cross_q_reg;
  reg [MINOR_W-1:0] join_minor_i_reg[0:PAIRS-1], join_minor_q_reg[0:PAIRS-1];

  always @(posedge clk) begin : p_join
    integer lay, pair;

    for (lay = 0; lay < L; lay = lay + 1) begin
      join_power_reg[lay] <= join_sum(accum_power_high_reg[lay], accum_power_low_reg[lay]);
      join_total_reg[lay] <= join_total(accum_total_high_reg[lay], accum_total_low_reg[lay]);
      join_z_i_reg[lay]   <= join_sum(accum_z_i_high_reg[lay], accum_z_i_low_reg[lay]);
      join_z_q_reg[lay]   <= join_sum(accum_z_q_high_reg[lay], accum_z_q_low_reg[lay]);
    end
    for (pair = 0; pair < PAIRS; pair = pair + 1) begin
      join_minor_i_reg[pair] <= join_difference(accum_minor_i_high[pair], accum_minor_i_low[pair]);
      join_minor_q_reg[pair] <= join_difference(accum_minor_q_high[pair], accum_minor_q_low[pair]);
    end
    join_cross_i_reg <= join_sum(accum_cross_i_high, accum_cross_i_low);
    join_cross_q_reg <= join_sum(accum_cross_q_high, accum_cross_q_low);
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  generate
    for (layer = 0; layer < L; layer = layer + 1) begin : g_out
      assign out_power[SUM_W*layer+:SUM_W] = join_power_reg[layer];
      assign out_total[SUM_W*layer+:SUM_W] = join_total_reg[layer];
      assign out_z[2*SUM_W*layer+:2*SUM_W] = {join_z_q_reg[layer], join_z_i_reg[layer]};
    end
    for (slot = 0; slot < PAIRS; slot = slot + 1) begin : g_out_minor
      assign out_minor[2*MINOR_W*slot+:2*MINOR_W] = {
        join_minor_q_reg[slot], join_minor_i_reg[slot]
      };
    end
  endgenerate

  assign out_cross = {join_cross_q_reg, join_cross_i_reg};
  assign out_noise = join_noise_reg;

endmodule
