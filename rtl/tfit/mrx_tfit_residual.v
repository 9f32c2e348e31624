// ============================================================================
// mrx_tfit_residual.v : fit residual and cluster noise estimate
// ============================================================================

`include "mrx_defs.vh"

module mrx_tfit_residual #(
    parameter integer FFT_LOG2_MAX = 12
) (
    input  wire                    clk,
    input  wire                    rst_n,
    // one stream per clock from the finisher
    input  wire                    stream_valid,
    input  wire                    stream_first,
    input  wire                    stream_last,
    input  wire                    stream_first_ant,
    input  wire                    stream_last_ant,
    input  wire                    stream_residual,
    input  wire                    stream_written,
    input  wire [             1:0] stream_ant,
    input  wire [            31:0] stream_value,
    input  wire                    job_end,
    input  wire [             1:0] job_end_ant,
    input  wire [            17:0] stream_scale,
    input  wire [             8:0] stream_cluster,
    input  wire [FFT_LOG2_MAX-4:0] stream_ordinal,
    input  wire [            43:0] sum_a_i,
    input  wire [            43:0] sum_a_q,
    input  wire [            43:0] sum_b_i,
    input  wire [            43:0] sum_b_q,
    input  wire [            27:0] sum_wa,
    input  wire [            27:0] sum_wb,
    input  wire [            36:0] sum_sq,
    input  wire [            25:0] sum_tp_i,
    input  wire [            25:0] sum_tp_q,
    input  wire [            20:0] sum_p_i,
    input  wire [            20:0] sum_p_q,
    input  wire [            31:0] sum_reference,
    // job
    input  wire                    run_mode_fit,
    input  wire [            23:0] run_noise_floor,
    input  wire                    run_slot,
    output wire [             5:0] recip_count_index,
    input  wire [            19:0] recip_count,
    // cluster words
    output reg                     cluster_wr_en,
    output reg  [FFT_LOG2_MAX-3:0] cluster_wr_addr,
    output reg  [            40:0] cluster_wr_data,
    // antenna SNR to mrx_ctl
    output wire                    tfit_snr_valid,
    output wire [             1:0] tfit_snr_ant,
    output wire [            31:0] tfit_snr_signal,
    output wire [            31:0] tfit_snr_resid,
    output wire                    busy
);

  localparam integer CLUSTER_W = FFT_LOG2_MAX - 3;

  function automatic signed [23:0] round_coefficient(input signed [44:0] sum);
    reg signed [45:0] rounded;
    begin
      rounded = ($signed({sum[44], sum}) + 46'sd2048) >>> 12;
      if (rounded > 46'sd8388607) round_coefficient = 24'sh7fffff;
      else if (rounded < -46'sd8388608) round_coefficient = 24'sh800000;
      else round_coefficient = rounded[23:0];
    end
  endfunction

  // --------------------------------------------------------------------------
  // Residual
  // --------------------------------------------------------------------------
  // Coefficients of the centred pilots, A - c*sum(wa) and B - c*sum(wb)
  wire signed [43:0] shift_a_i;
  wire signed [43:0] shift_a_q;
  wire signed [43:0] shift_b_i;
  wire signed [43:0] shift_b_q;
  wire [31:0] f0_reference = sum_reference;

  mrx_mul_split #(
      .A_W(28),
      .B_W(16)
  ) u_shift_a_i (
      .clk    (clk),
      .enable (1'b1),
      .a      (sum_wa),
      .b      (f0_reference[15:0]),
      .product(shift_a_i)
  );

  mrx_mul_split #(
      .A_W(28),
      .B_W(16)
  ) u_shift_a_q (
      .clk    (clk),
      .enable (1'b1),
      .a      (sum_wa),
      .b      (f0_reference[31:16]),
      .product(shift_a_q)
  );

  mrx_mul_split #(
      .A_W(28),
      .B_W(16)
  ) u_shift_b_i (
      .clk    (clk),
      .enable (1'b1),
      .a      (sum_wb),
      .b      (f0_reference[15:0]),
      .product(shift_b_i)
  );

  mrx_mul_split #(
      .A_W(28),
      .B_W(16)
  ) u_shift_b_q (
      .clk    (clk),
      .enable (1'b1),
      .a      (sum_wb),
      .b      (f0_reference[31:16]),
      .product(shift_b_q)
  );

  reg signed [43:0] f1_a_i_reg;
  reg signed [43:0] f1_a_q_reg;
  reg signed [43:0] f1_b_i_reg;
  reg signed [43:0] f1_b_q_reg;
  reg signed [43:0] f2_a_i;
  reg signed [43:0] f2_a_q;
  reg signed [43:0] f2_b_i;
  reg signed [43:0] f2_b_q;
  reg        [36:0] sq_reg     [1:8];
  reg        [25:0] tp_i_reg   [1:4];
  reg        [25:0] tp_q_reg   [1:4];
  reg        [20:0] p_i_reg    [1:4];
  reg        [20:0] p_q_reg    [1:4];
  reg signed [44:0] f3_a_i_reg;
  reg signed [44:0] f3_a_q_reg;
  reg signed [44:0] f3_b_i_reg;
  reg signed [44:0] f3_b_q_reg;
  reg signed [23:0] f4_a_i_reg;
  reg signed [23:0] f4_a_q_reg;
  reg signed [23:0] f4_b_i_reg;
  reg signed [23:0] f4_b_q_reg;
  integer           delay;

  always @(posedge clk) begin
    f1_a_i_reg  <= sum_a_i;
    f1_a_q_reg  <= sum_a_q;
    f1_b_i_reg  <= sum_b_i;
    f1_b_q_reg  <= sum_b_q;
    f2_a_i      <= f1_a_i_reg;
    f2_a_q      <= f1_a_q_reg;
    f2_b_i      <= f1_b_i_reg;
    f2_b_q      <= f1_b_q_reg;
    sq_reg[1]   <= sum_sq;
    tp_i_reg[1] <= sum_tp_i;
    tp_q_reg[1] <= sum_tp_q;
    p_i_reg[1]  <= sum_p_i;
    p_q_reg[1]  <= sum_p_q;
    for (delay = 2; delay <= 4; delay = delay + 1) begin
      tp_i_reg[delay] <= tp_i_reg[delay-1];
      tp_q_reg[delay] <= tp_q_reg[delay-1];
      p_i_reg[delay]  <= p_i_reg[delay-1];
      p_q_reg[delay]  <= p_q_reg[delay-1];
    end
    for (delay = 2; delay <= 8; delay = delay + 1) sq_reg[delay] <= sq_reg[delay-1];
    f3_a_i_reg <= $signed({f2_a_i[43], f2_a_i}) - $signed({shift_a_i[43], shift_a_i});
    f3_a_q_reg <= $signed({f2_a_q[43], f2_a_q}) - $signed({shift_a_q[43], shift_a_q});
    f3_b_i_reg <= $signed({f2_b_i[43], f2_b_i}) - $signed({shift_b_i[43], shift_b_i});
    f3_b_q_reg <= $signed({f2_b_q[43], f2_b_q}) - $signed({shift_b_q[43], shift_b_q});
    f4_a_i_reg <= round_coefficient(f3_a_i_reg);
    f4_a_q_reg <= round_coefficient(f3_a_q_reg);
    f4_b_i_reg <= round_coefficient(f3_b_i_reg);
    f4_b_q_reg <= round_coefficient(f3_b_q_reg);
  end

  wire signed [49:0] cross_a_i;
  wire signed [49:0] cross_a_q;
  wire signed [44:0] cross_b_i;
  wire signed [44:0] cross_b_q;

  mrx_mul_split #(
      .A_W(24),
      .B_W(26)
  ) u_cross_a_i (
      .clk    (clk),
      .enable (1'b1),
      .a      (f4_a_i_reg),
      .b      (tp_i_reg[4]),
      .product(cross_a_i)
  );

  mrx_mul_split #(
      .A_W(24),
      .B_W(26)
  ) u_cross_a_q (
      .clk    (clk),
      .enable (1'b1),
      .a      (f4_a_q_reg),
      .b      (tp_q_reg[4]),
      .product(cross_a_q)
  );

  mrx_mul_split #(
      .A_W(24),
      .B_W(21)
  ) u_cross_b_i (
      .clk    (clk),
      .enable (1'b1),
      .a      (f4_b_i_reg),
      .b      (p_i_reg[4]),
      .product(cross_b_i)
  );

  mrx_mul_split #(
      .A_W(24),
      .B_W(21)
  ) u_cross_b_q (
      .clk    (clk),
      .enable (1'b1),
      .a      (f4_b_q_reg),
      .b      (p_q_reg[4]),
      .product(cross_b_q)
  );

  // Metadata travelling with the residual, meta_reg[k] is k stages after F0
  localparam integer META_W = 2 + 1 + 1 + 1 + 1 + 1 + 1 + 18 + 9 + CLUSTER_W;
  localparam integer META_STAGES = 15;
  reg     [META_W-1:0] meta_reg    [1:META_STAGES];
  integer              delay_stage;

  `define META_ANT(m) m[META_W-1-:2]
  `define META_VALID(m) m[META_W-3]
  `define META_FIRST(m) m[META_W-4]
  `define META_LAST(m) m[META_W-5]
  `define META_RESIDUAL(m) m[META_W-6]
  `define META_FIRST_ANT(m) m[META_W-7]
  `define META_LAST_ANT(m) m[META_W-8]
  `define META_SCALE(m) m[META_W-9-:18]
  `define META_CLUSTER(m) m[CLUSTER_W+8-:9]
  `define META_ORDINAL(m) m[CLUSTER_W-1:0]

  wire [META_W-1:0] meta_now = {
    stream_ant,
    stream_valid,
    stream_first,
    stream_last,
    stream_residual,
    stream_first_ant,
    stream_last_ant,
    stream_scale,
    stream_cluster,
    stream_ordinal
  };

  always @(posedge clk) begin
    if (!rst_n) begin
      for (delay_stage = 1; delay_stage <= META_STAGES; delay_stage = delay_stage + 1)
      meta_reg[delay_stage] <= {META_W{1'b0}};
    end else begin
      meta_reg[1] <= meta_now;
      for (delay_stage = 2; delay_stage <= META_STAGES; delay_stage = delay_stage + 1)
      meta_reg[delay_stage] <= meta_reg[delay_stage-1];
    end
  end

  // Products line up with meta_reg[6]. The sum of the four cross products
  // and the subtraction from the square sum are carried in a low part of
  // LOW_W bits and a high part, so no stage adds more than 28 bits, and the
  // two parts are joined once before the clamp.
  localparam integer WIDE_W = 54;
  localparam integer LOW_W = 26;
  localparam integer HIGH_W = WIDE_W - LOW_W;

  wire [WIDE_W-1:0] term_a_i = {{(WIDE_W - 50) {cross_a_i[49]}}, cross_a_i};
  wire [WIDE_W-1:0] term_a_q = {{(WIDE_W - 50) {cross_a_q[49]}}, cross_a_q};
  wire [WIDE_W-1:0] term_b_i = {{(WIDE_W - 45) {cross_b_i[44]}}, cross_b_i};
  wire [WIDE_W-1:0] term_b_q = {{(WIDE_W - 45) {cross_b_q[44]}}, cross_b_q};
  wire [WIDE_W-1:0] square_term = {11'd0, sq_reg[8], 6'd0};

  reg  [   LOW_W:0] pair_a_low_reg;
  reg  [   LOW_W:0] pair_b_low_reg;
  reg  [HIGH_W-1:0] pair_a_high_reg;
  reg  [HIGH_W-1:0] pair_b_high_reg;
  reg  [ LOW_W+1:0] cross_low_reg;
  reg  [HIGH_W-1:0] cross_high_reg;
  reg  [ LOW_W+2:0] diff_low_reg;
  reg  [HIGH_W-1:0] diff_high_reg;
  reg  [      41:0] residual_reg;

  always @(posedge clk) begin
    pair_a_low_reg  <= {1'b0, term_a_i[LOW_W-1:0]} + {1'b0, term_a_q[LOW_W-1:0]};
    pair_b_low_reg  <= {1'b0, term_b_i[LOW_W-1:0]} + {1'b0, term_b_q[LOW_W-1:0]};
    pair_a_high_reg <= term_a_i[WIDE_W-1:LOW_W] + term_a_q[WIDE_W-1:LOW_W];
    pair_b_high_reg <= term_b_i[WIDE_W-1:LOW_W] + term_b_q[WIDE_W-1:LOW_W];
    cross_low_reg   <= {1'b0, pair_a_low_reg} + {1'b0, pair_b_low_reg};
    cross_high_reg  <= pair_a_high_reg + pair_b_high_reg;
    diff_low_reg    <= {3'd0, square_term[LOW_W-1:0]} - {1'b0, cross_low_reg};
    diff_high_reg   <= square_term[WIDE_W-1:LOW_W] - cross_high_reg;
  end

  // Join the parts: the low part is a small signed carry into the high part
  wire [HIGH_W-1:0] joined_high = diff_high_reg + {{(HIGH_W - 3) {diff_low_reg[LOW_W+2]}},
      diff_low_reg[LOW_W+2:LOW_W]};
  wire [WIDE_W-1:0] residual_full = {joined_high, diff_low_reg[LOW_W-1:0]};

  always @(posedge clk) begin
    if (residual_full[WIDE_W-1]) residual_reg <= 42'd0;
    else if (residual_full[WIDE_W-2:42] != 11'd0) residual_reg <= {42{1'b1}};
    else residual_reg <= residual_full[41:0];
  end

  // Scaled residual, meta_reg[10] lines up with residual_reg
  /* verilator lint_off UNUSEDSIGNAL */
  // Products keep a sign bit that is always clear, and rounding drops low bits
  wire signed [61:0] scaled_product;
  wire [META_W-1:0] meta_scale = meta_reg[10];
  /* verilator lint_on UNUSEDSIGNAL */

  mrx_mul_split #(
      .A_W(19),
      .B_W(43)
  ) u_scale (
      .clk    (clk),
      .enable (1'b1),
      .a      ({1'b0, `META_SCALE(meta_scale)}),
      .b      ({1'b0, residual_reg}),
      .product(scaled_product)
  );

  // meta_reg[12] lines up with scaled_product
  wire [META_W-1:0] meta_scaled = meta_reg[12];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [      60:0] scaled_sum = scaled_product[60:0] + 61'd8192;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [      46:0] scaled_rounded = scaled_sum[60:14];
  reg  [      45:0] scaled_reg;
  reg  [      42:0] cluster_sum_reg;
  reg  [       5:0] cluster_count_reg;

  always @(posedge clk) begin
    if (!`META_RESIDUAL(meta_scaled)) scaled_reg <= 46'd0;
    else if (scaled_rounded[46]) scaled_reg <= {46{1'b1}};
    else scaled_reg <= scaled_rounded[45:0];
  end

  // meta_reg[13] lines up with scaled_reg
  wire [META_W-1:0] meta_sum = meta_reg[13];
  wire [46:0] cluster_sum_next = (
  `META_FIRST(meta_sum)
  ? 47'd0 : {4'd0, cluster_sum_reg}) + {1'b0, scaled_reg};
  wire [5:0] cluster_count_next = (
  `META_FIRST(meta_sum)
  ? 6'd0 : cluster_count_reg) + {5'd0,
  `META_RESIDUAL(meta_sum)
  };

  always @(posedge clk) begin
    if (`META_VALID(meta_sum)) begin
      cluster_sum_reg   <= (cluster_sum_next[46:43] != 4'd0) ? {43{1'b1}} : cluster_sum_next[42:0];
      cluster_count_reg <= cluster_count_next;
    end
  end
  // --------------------------------------------------------------------------
  // Cluster noise across antennas
  // --------------------------------------------------------------------------
  // Word: last estimate, partial sum, partial count
  localparam integer PART_W = 32 + 43 + 6;
  wire [   META_W-1:0] meta_close = meta_reg[14];
  // The read is issued three stages ahead of meta_close, the read latency of the wrapper
  wire                 partial_read = `META_VALID(meta_reg[11]) & `META_LAST(meta_reg[11]);
  // Cluster indices of a build fit in CLUSTER_W bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire [          8:0] meta_partial_word = `META_CLUSTER(meta_reg[11]);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CLUSTER_W-1:0] meta_partial_cluster = meta_partial_word[CLUSTER_W-1:0];
  wire [   PART_W-1:0] partial_rdata;
  reg                  partial_wr_en;
  reg  [CLUSTER_W-1:0] partial_wr_addr;
  reg  [   PART_W-1:0] partial_wr_data;

  mrx_ram_1r1w #(
      .DATA_W(PART_W),
      .DEPTH (1 << CLUSTER_W),
      .ADDR_W(CLUSTER_W)
  ) u_partial (
      .clk      (clk),
      .wr_enable(partial_wr_en),
      .wr_addr  (partial_wr_addr),
      .wr_data  (partial_wr_data),
      .rd_enable(partial_read),
      .rd_addr  (meta_partial_cluster),
      .rd_data  (partial_rdata)
  );

  // meta_close lines up with cluster_sum_reg and partial_rdata
  wire close_now = `META_VALID(meta_close) & `META_LAST(meta_close);
  wire close_first_ant = `META_FIRST_ANT(meta_close);
  wire [43:0] total_sum = (close_first_ant ? 44'd0 : {1'b0, partial_rdata[48:6]}) +
      {1'b0, cluster_sum_reg};
  wire [ 6:0] total_count = (close_first_ant ? 7'd0 : {1'b0, partial_rdata[5:0]}) +
      {1'b0, cluster_count_reg};

  reg n0_valid_reg;
  reg n0_last_ant_reg;
  reg [42:0] n0_sum_reg;
  reg [5:0] n0_count_reg;
  reg [31:0] n0_last_reg;
  reg [8:0] n0_cluster_reg;
  reg [CLUSTER_W-1:0] n0_ordinal_reg;

  always @(posedge clk) begin
    if (!rst_n) n0_valid_reg <= 1'b0;
    else n0_valid_reg <= close_now;
    if (close_now) begin
      n0_sum_reg      <= total_sum[43] ? {43{1'b1}} : total_sum[42:0];
      n0_count_reg    <= total_count[6] ? 6'd63 : total_count[5:0];
      n0_last_reg     <= partial_rdata[PART_W-1-:32];
      n0_cluster_reg  <= `META_CLUSTER(meta_close);
      n0_last_ant_reg <= `META_LAST_ANT(meta_close);
      n0_ordinal_reg  <= `META_ORDINAL(meta_close);
    end
  end

  assign recip_count_index = 6'd32 + n0_count_reg - 6'd1;

  // Reciprocal lookup, for the last antenna only. An earlier antenna's
  // cluster ends with its partial write at n0.
  wire n0_final = n0_valid_reg & n0_last_ant_reg;
  reg n1_valid_reg;
  reg [19:0] n1_recip_reg;
  reg [42:0] n1_sum_reg;
  reg [5:0] n1_count_reg;
  reg [31:0] n1_last_reg;
  reg [8:0] n1_cluster_reg;
  reg [CLUSTER_W-1:0] n1_ordinal_reg;

  always @(posedge clk) begin
    if (!rst_n) n1_valid_reg <= 1'b0;
    else n1_valid_reg <= n0_final;
    if (n0_final) begin
      n1_recip_reg    <= recip_count;
      n1_sum_reg      <= n0_sum_reg;
      n1_count_reg    <= n0_count_reg;
      n1_last_reg     <= n0_last_reg;
      n1_cluster_reg  <= n0_cluster_reg;
      n1_ordinal_reg  <= n0_ordinal_reg;
    end
  end

  // Noise multiply, operands held between clusters
  // Four 20 x 11 bit partial products and two adder stages form the product,
  // because one 21 x 22 bit multiply does not fit a stage. The rounding
  // constant is added in the low pair sum.
  localparam [42:0] NOISE_ROUND = 43'd8388608;

  reg [30:0] noise_part0_reg;
  reg [30:0] noise_part1_reg;
  reg [30:0] noise_part2_reg;
  reg [29:0] noise_part3_reg;
  reg [42:0] noise_low_reg;
  reg [40:0] noise_high_reg;

  always @(posedge clk) begin
    noise_part0_reg <= n1_recip_reg * n1_sum_reg[10:0];
    noise_part1_reg <= n1_recip_reg * n1_sum_reg[21:11];
    noise_part2_reg <= n1_recip_reg * n1_sum_reg[32:22];
    noise_part3_reg <= n1_recip_reg * n1_sum_reg[42:33];
  end

  always @(posedge clk) begin
    noise_low_reg  <= {12'd0, noise_part0_reg} + {1'b0, noise_part1_reg, 11'd0} + NOISE_ROUND;
    noise_high_reg <= {10'd0, noise_part2_reg} + {noise_part3_reg, 11'd0};
  end

  reg n2_valid_reg;
  reg n3_valid_reg;
  reg [5:0] n2_count_reg;
  reg [5:0] n3_count_reg;
  reg [31:0] n2_last_reg;
  reg [31:0] n3_last_reg;
  reg [8:0] n2_cluster_reg;
  reg [8:0] n3_cluster_reg;
  reg [CLUSTER_W-1:0] n2_ordinal_reg;
  reg [CLUSTER_W-1:0] n3_ordinal_reg;

  // Rounded estimate, pair sums line up with n3
  /* verilator lint_off UNUSEDSIGNAL */
  wire [63:0] noise_sum = {noise_high_reg, 22'd0} + {21'd0, noise_low_reg};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [39:0] noise_rounded = noise_sum[63:24];
  wire [31:0] noise_fitted = (noise_rounded[39:32] != 8'd0) ? 32'hffff_ffff : noise_rounded[31:0];
  wire [31:0] noise_floor = {8'd0, run_noise_floor};
  // A cluster without a residual keeps its last estimate, from any earlier
  // segment or frame, and takes the floor only before its first estimate.
  reg [(1<<CLUSTER_W)-1:0] estimate_known_reg;
  wire [CLUSTER_W-1:0] n3_index = n3_cluster_reg[CLUSTER_W-1:0];
  wire n3_fitted = run_mode_fit & (n3_count_reg != 6'd0);
  wire n3_known = estimate_known_reg[n3_index];
  wire [31:0] noise_kept = n3_known ? n3_last_reg : noise_floor;
  wire [31:0] noise_final = !run_mode_fit ? noise_floor : n3_fitted ? noise_fitted : noise_kept;
  wire [31:0] noise_stored = run_mode_fit ? noise_final : n3_last_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      n2_valid_reg <= 1'b0;
      n3_valid_reg <= 1'b0;
    end else begin
      n2_valid_reg <= n1_valid_reg;
      n3_valid_reg <= n2_valid_reg;
    end
    n2_count_reg   <= n1_count_reg;
    n3_count_reg   <= n2_count_reg;
    n2_last_reg    <= n1_last_reg;
    n3_last_reg    <= n2_last_reg;
    n2_cluster_reg <= n1_cluster_reg;
    n3_cluster_reg <= n2_cluster_reg;
    n2_ordinal_reg <= n1_ordinal_reg;
    n3_ordinal_reg <= n2_ordinal_reg;
  end

  // Writes: partial for earlier antennas, estimate for the last one, which
  // alone enters n1. The two never coincide, because every cluster of an
  // earlier antenna is ahead of the last antenna's clusters in the pipeline.
  wire final_write = n3_valid_reg;
  wire partial_write = n0_valid_reg & !n0_last_ant_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      partial_wr_en <= 1'b0;
      cluster_wr_en <= 1'b0;
    end else begin
      partial_wr_en <= final_write | partial_write;
      cluster_wr_en <= final_write;
    end
    partial_wr_addr <= final_write ? n3_index : n0_cluster_reg[CLUSTER_W-1:0];
    partial_wr_data <= final_write ? {noise_stored, 49'd0} : {n0_last_reg, n0_sum_reg, n0_count_reg};
    cluster_wr_addr <= {run_slot, n3_ordinal_reg};
  end

  always @(posedge clk) begin
    if (!rst_n) estimate_known_reg <= {(1 << CLUSTER_W) {1'b0}};
    else if (final_write & n3_fitted) estimate_known_reg[n3_index] <= 1'b1;
    cluster_wr_data <= {n3_cluster_reg, noise_final};
  end

  // --------------------------------------------------------------------------
  // Antenna SNR
  // --------------------------------------------------------------------------
  // Residual in squared LSBs, lined up with meta_reg[11]
  reg [31:0] residual_lsb_reg;

  always @(posedge clk) begin
    residual_lsb_reg <= (residual_reg[41:38] != 4'd0) ? 32'hffff_ffff : residual_reg[37:6];
  end

  wire [META_W-1:0] meta_resid = meta_reg[11];
  wire              snr_busy;

  mrx_tfit_snr u_snr (
      .clk            (clk),
      .rst_n          (rst_n),
      .stream_valid   (stream_valid),
      .stream_written (stream_written),
      .stream_ant     (stream_ant),
      .stream_value   (stream_value),
      .resid_add      (`META_VALID(meta_resid) & `META_RESIDUAL(meta_resid)),
      .resid_ant      (`META_ANT(meta_resid)),
      .resid_lsb      (residual_lsb_reg),
      .job_end        (job_end),
      .job_end_ant    (job_end_ant),
      .tfit_snr_valid (tfit_snr_valid),
      .tfit_snr_ant   (tfit_snr_ant),
      .tfit_snr_signal(tfit_snr_signal),
      .tfit_snr_resid (tfit_snr_resid),
      .busy           (snr_busy)
  );

  assign busy = (|{meta_reg[1][META_W-3], meta_reg[2][META_W-3], meta_reg[3][META_W-3],
                   meta_reg[4][META_W-3], meta_reg[5][META_W-3], meta_reg[6][META_W-3],
                   meta_reg[7][META_W-3], meta_reg[8][META_W-3], meta_reg[9][META_W-3],
                   meta_reg[10][META_W-3], meta_reg[11][META_W-3], meta_reg[12][META_W-3],
                   meta_reg[13][META_W-3], meta_reg[14][META_W-3], meta_reg[15][META_W-3]}) |
      n0_valid_reg | n1_valid_reg | n2_valid_reg | n3_valid_reg | partial_wr_en |
      cluster_wr_en | snr_busy;

  `undef META_ANT
  `undef META_VALID
  `undef META_FIRST
  `undef META_LAST
  `undef META_RESIDUAL
  `undef META_FIRST_ANT
  `undef META_LAST_ANT
  `undef META_SCALE
  `undef META_CLUSTER
  `undef META_ORDINAL

endmodule
