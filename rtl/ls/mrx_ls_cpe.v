// ============================================================================
// mrx_ls_cpe.v : common phase error of every data symbol
// ============================================================================

module mrx_ls_cpe (
    input  wire        clk,
    input  wire        rst_n,
    // data symbols admitted by mrx_map
    input  wire        symbol_valid,
    input  wire [ 3:0] symbol_mask,
    input  wire        symbol_linear,
    input  wire        symbol_ml,
    input  wire [ 2:0] symbol_window,
    output wire [ 8:0] symbol_level,
    // fitted lines from mrx_tfit
    input  wire        beat_valid,
    input  wire [ 1:0] beat_ant,
    input  wire [31:0] beat_fit,
    input  wire [31:0] beat_raw,
    input  wire        beat_last,
    input  wire        beat_empty,
    // sums of ML data symbols from mrx_ffit
    input  wire        ml_valid,
    input  wire [36:0] ml_x,
    input  wire [36:0] ml_y,
    // CPE to mrx_eq
    output wire        cpe_valid,
    input  wire        cpe_ready,
    output wire [15:0] cpe_angle,
    output wire [31:0] cpe_phasor,
    output wire        busy,
    output wire        orphan_beat,
    output wire        queue_overflow
);

  localparam integer ACC_W = 37;
  localparam integer TERM_W = 25;
  localparam integer TERM_SHIFT = 8;
  localparam [5:0] NORM_W = 6'd14;
  localparam integer STAGES = 16;
  localparam integer SYMBOL_DEPTH = 256;
  localparam integer OUT_DEPTH = 8;

  // Sums of the two tests
  localparam integer WINDOW_W = 3;
  localparam integer POWER_TERM_W = 24;
  localparam integer ERROR_TERM_W = 25;
  localparam integer HALF_W = 24;
  localparam integer RESIDUAL_W = 26;
  localparam integer SQUARE_W = 49;
  localparam integer LOWER_POWER_W = 35;
  localparam integer LOWER_ERROR_W = 37;
  localparam integer HIGH_POWER_W = 34;
  localparam integer QUALITY_W = 59;
  localparam integer COUNT_W = 12;
  localparam integer HIGH_COUNT_W = 11;
  localparam integer CROSS_TERM_W = COUNT_W + POWER_TERM_W;
  localparam integer SHARE_W = LOWER_POWER_W + 3;
  localparam integer CROSS_W = CROSS_TERM_W + 3;
  localparam integer POWER_SHIFT = 4;
  localparam integer SPLIT_W = SHARE_W + POWER_SHIFT + 1;
  localparam integer SIGNAL_SHIFT = 3;
  localparam integer PART_W = 17;
  localparam integer POWER_SQUARE_W = 2 * HIGH_POWER_W;
  localparam integer PRECISION_SHIFT = 12;
  localparam integer PRECISION_COUNT = 4;
  localparam integer PRECISION_W = QUALITY_W + PRECISION_SHIFT + 1;

  // Beat flags
  localparam integer FLAG_OPEN = 0;
  localparam integer FLAG_SUM = 1;
  localparam integer FLAG_LOWER = 2;
  localparam integer FLAG_LOWER_END = 3;
  localparam integer FLAG_WINDOW = 4;
  localparam integer FLAG_HIGH = 5;
  localparam integer FLAG_HIGH_FIRST = 6;
  localparam integer FLAG_WINDOW_END = 7;
  localparam integer FLAG_LAST = 8;
  localparam integer FLAG_FORM = 9;
  localparam integer FLAG_LINEAR = 10;
  localparam integer FLAG_ML = 11;
  localparam integer FLAG_ENOUGH = 12;
  localparam integer FLAGS_W = 13;

  // --------------------------------------------------------------------------
  // Symbol queue
  // --------------------------------------------------------------------------
  localparam integer ENTRY_W = 4 + 2 + WINDOW_W;
  localparam integer INDEX_W = 8;

  wire head_valid;
  wire [ENTRY_W-1:0] head_data;
  wire symbol_ready;
  wire retire;
  wire symbol_busy;

  mrx_ls_queue #(
      .DATA_W     (ENTRY_W),
      .DEPTH      (SYMBOL_DEPTH),
      .ADDR_W     (INDEX_W),
      .SINGLE_PORT(0)
  ) u_symbols (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(symbol_valid),
      .s_ready(symbol_ready),
      .s_data ({symbol_window, symbol_ml, symbol_linear, symbol_mask}),
      .m_valid(head_valid),
      .m_ready(retire),
      .m_data (head_data),
      .level  (symbol_level),
      .busy   (symbol_busy)
  );

  assign queue_overflow = symbol_valid & ~symbol_ready;

  // Bit 0 of the mask only selects the default
  /* verilator lint_off UNUSEDSIGNAL */
  function [1:0] highest;
    input [3:0] mask;
    begin
      if (mask[3]) highest = 2'd3;
      else if (mask[2]) highest = 2'd2;
      else if (mask[1]) highest = 2'd1;
      else highest = 2'd0;
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  wire        [         3:0] head_mask = head_data[3:0];
  wire                       head_linear = head_data[4];
  wire                       head_ml = head_data[5];
  wire        [WINDOW_W-1:0] head_window = head_data[ENTRY_W-1-:WINDOW_W];
  wire        [         1:0] last_ant = highest(head_mask);
  wire        [         3:0] rest_mask = head_mask & ~(4'd1 << last_ant);
  wire        [         1:0] lower_top = highest(rest_mask);
  wire                       single = (rest_mask == 4'd0);

  // --------------------------------------------------------------------------
  // Beat decode
  // --------------------------------------------------------------------------
  reg                        b0_valid_reg;
  reg         [         1:0] b0_ant_reg;
  reg         [        31:0] b0_fit_reg;
  reg         [        31:0] b0_raw_reg;
  reg signed  [        16:0] b0_diff_i_reg;
  reg signed  [        16:0] b0_diff_q_reg;
  reg                        b0_last_reg;
  reg                        b0_empty_reg;

  wire signed [        16:0] port_raw_i = {beat_raw[15], beat_raw[15:0]};
  wire signed [        16:0] port_raw_q = {beat_raw[31], beat_raw[31:16]};
  wire signed [        16:0] port_fit_i = {beat_fit[15], beat_fit[15:0]};
  wire signed [        16:0] port_fit_q = {beat_fit[31], beat_fit[31:16]};

  always @(posedge clk) begin
    if (!rst_n) b0_valid_reg <= 1'b0;
    else b0_valid_reg <= beat_valid;
  end

  always @(posedge clk) begin
    if (beat_valid) begin
      b0_ant_reg    <= beat_ant;
      b0_fit_reg    <= beat_fit;
      b0_raw_reg    <= beat_raw;
      b0_diff_i_reg <= port_raw_i - port_fit_i;
      b0_diff_q_reg <= port_raw_q - port_fit_q;
      b0_last_reg   <= beat_last | beat_empty;
      b0_empty_reg  <= beat_empty;
    end
  end

  // Progress of the head symbol
  reg open_reg;
  reg zero_symbol_reg;
  reg [HIGH_COUNT_W-1:0] high_count_reg;

  wire b0_known = b0_valid_reg & head_valid;
  wire b0_highest = (b0_ant_reg == last_ant);
  wire b0_nonempty = ~b0_empty_reg;
  wire b0_open = ~open_reg;
  wire [HIGH_COUNT_W-1:0] b0_window_wide = {{(HIGH_COUNT_W - WINDOW_W) {1'b0}}, head_window};
  wire [HIGH_COUNT_W-1:0] b0_index = high_count_reg + 1'b1;

  // A FIT_MODE 1 or 2 symbol, or one whose first beat is empty, is formed at
  // that beat, and none of its beats are summed
  wire b0_zero = b0_open & (head_linear | head_ml | b0_empty_reg);
  wire b0_rule = ~zero_symbol_reg & ~b0_zero & ~single;
  wire b0_window = b0_highest & (high_count_reg < b0_window_wide);

  // The first test is made at the t-th beat of the highest antenna, or at its
  // last beat when that comes first or t is 0
  wire b0_window_end = b0_highest & ((b0_index == b0_window_wide) |
      (b0_last_reg & ((high_count_reg < b0_window_wide) | (head_window == {WINDOW_W{1'b0}}))));
  wire [FLAGS_W-1:0] b0_flags;

  assign retire = b0_known & b0_highest & b0_last_reg;
  assign orphan_beat = b0_valid_reg & ~head_valid;

  assign b0_flags[FLAG_OPEN] = b0_open;
  assign b0_flags[FLAG_SUM] = ~zero_symbol_reg & ~b0_zero & b0_nonempty & (single | ~b0_highest | b0_window);
  assign b0_flags[FLAG_LOWER] = b0_rule & b0_nonempty & ~b0_highest;
  assign b0_flags[FLAG_LOWER_END] = b0_rule & ~b0_highest & b0_last_reg & (b0_ant_reg == lower_top);
  assign b0_flags[FLAG_WINDOW] = b0_rule & b0_nonempty & b0_window;
  assign b0_flags[FLAG_HIGH] = b0_rule & b0_nonempty & b0_highest;
  assign b0_flags[FLAG_HIGH_FIRST] = b0_highest & (high_count_reg == {HIGH_COUNT_W{1'b0}});
  assign b0_flags[FLAG_WINDOW_END] = b0_rule & b0_window_end;
  assign b0_flags[FLAG_LAST] = b0_rule & b0_highest & b0_last_reg;
  assign b0_flags[FLAG_FORM] = b0_zero | (~zero_symbol_reg & single & b0_last_reg);
  assign b0_flags[FLAG_LINEAR] = head_linear;
  assign b0_flags[FLAG_ML] = head_ml;
  assign b0_flags[FLAG_ENOUGH] = (b0_index >= PRECISION_COUNT[HIGH_COUNT_W-1:0]);

  always @(posedge clk) begin
    if (!rst_n) begin
      open_reg        <= 1'b0;
      zero_symbol_reg <= 1'b0;
      high_count_reg  <= {HIGH_COUNT_W{1'b0}};
    end else if (retire) begin
      open_reg        <= 1'b0;
      zero_symbol_reg <= 1'b0;
      high_count_reg  <= {HIGH_COUNT_W{1'b0}};
    end else if (b0_known) begin
      open_reg <= 1'b1;
      if (b0_zero) zero_symbol_reg <= 1'b1;
      if (b0_highest) high_count_reg <= b0_index;
    end
  end

  // --------------------------------------------------------------------------
  // Products
  // --------------------------------------------------------------------------
  wire signed [       15:0] raw_i = b0_raw_reg[15:0];
  wire signed [       15:0] raw_q = b0_raw_reg[31:16];
  wire signed [       15:0] fit_i = b0_fit_reg[15:0];
  wire signed [       15:0] fit_q = b0_fit_reg[31:16];

  // A square of a 17-bit difference is below 2^32
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [       33:0] square_di = b0_diff_i_reg * b0_diff_i_reg;
  wire signed [       33:0] square_dq = b0_diff_q_reg * b0_diff_q_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  reg                       p_valid_reg;
  reg         [FLAGS_W-1:0] p_flags_reg;
  reg signed  [       31:0] product_ii_reg;
  reg signed  [       31:0] product_qq_reg;
  reg signed  [       31:0] product_qi_reg;
  reg signed  [       31:0] product_iq_reg;
  reg signed  [       31:0] square_fi_reg;
  reg signed  [       31:0] square_fq_reg;
  reg         [       31:0] square_di_reg;
  reg         [       31:0] square_dq_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      p_valid_reg <= 1'b0;
      p_flags_reg <= {FLAGS_W{1'b0}};
    end else begin
      p_valid_reg <= b0_known;
      p_flags_reg <= b0_known ? b0_flags : {FLAGS_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    product_ii_reg <= raw_i * fit_i;
    product_qq_reg <= raw_q * fit_q;
    product_qi_reg <= raw_q * fit_i;
    product_iq_reg <= raw_i * fit_q;
    square_fi_reg  <= fit_i * fit_i;
    square_fq_reg  <= fit_q * fit_q;
    square_di_reg  <= square_di[31:0];
    square_dq_reg  <= square_dq[31:0];
  end

  // --------------------------------------------------------------------------
  // Terms
  // --------------------------------------------------------------------------
  reg                            t_valid_reg;
  reg         [     FLAGS_W-1:0] t_flags_reg;
  reg signed  [      TERM_W-1:0] term_x_reg;
  reg signed  [      TERM_W-1:0] term_y_reg;
  reg         [POWER_TERM_W-1:0] term_p_reg;
  reg         [ERROR_TERM_W-1:0] term_e_reg;
  reg                            round_x_reg;
  reg                            round_y_reg;
  reg                            round_p_reg;
  reg                            round_e_reg;

  // Bit 7 rounds the term, the fraction bits below it are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [            32:0] full_x = {product_ii_reg[31], product_ii_reg} + {product_qq_reg[31], product_qq_reg};
  wire signed [            32:0] full_y = {product_qi_reg[31], product_qi_reg} - {product_iq_reg[31], product_iq_reg};
  wire        [            31:0] full_p = square_fi_reg + square_fq_reg;
  wire        [            32:0] full_e = {1'b0, square_di_reg} + {1'b0, square_dq_reg};
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (!rst_n) begin
      t_valid_reg <= 1'b0;
      t_flags_reg <= {FLAGS_W{1'b0}};
    end else begin
      t_valid_reg <= p_valid_reg;
      t_flags_reg <= p_flags_reg;
    end
  end

  always @(posedge clk) begin
    term_x_reg  <= full_x[32:TERM_SHIFT];
    term_y_reg  <= full_y[32:TERM_SHIFT];
    term_p_reg  <= full_p[31:TERM_SHIFT];
    term_e_reg  <= full_e[32:TERM_SHIFT];
    round_x_reg <= full_x[TERM_SHIFT-1];
    round_y_reg <= full_y[TERM_SHIFT-1];
    round_p_reg <= full_p[TERM_SHIFT-1];
    round_e_reg <= full_e[TERM_SHIFT-1];
  end

  // x and p are also formed whole beside the terms, each from the high parts
  // of its two products and the carry of their low bytes, so that u = x - p
  // is one sum of four parts and ready with the terms
  wire signed [HALF_W-1:0] high_ii = product_ii_reg[31:TERM_SHIFT];
  wire signed [HALF_W-1:0] high_qq = product_qq_reg[31:TERM_SHIFT];
  wire [HALF_W-1:0] high_fi = square_fi_reg[31:TERM_SHIFT];
  wire [HALF_W-1:0] high_fq = square_fq_reg[31:TERM_SHIFT];
  // Only the carries of the low bytes count
  /* verilator lint_off UNUSEDSIGNAL */
  wire [9:0] low_x = {2'b00, product_ii_reg[TERM_SHIFT-1:0]} + {2'b00, product_qq_reg[TERM_SHIFT-1:0]} + 10'd128;
  wire [9:0] low_p = {2'b00, square_fi_reg[TERM_SHIFT-1:0]} + {2'b00, square_fq_reg[TERM_SHIFT-1:0]} + 10'd128;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [RESIDUAL_W-1:0] whole_u = {{2{high_ii[HALF_W-1]}}, high_ii} + {{2{high_qq[HALF_W-1]}}, high_qq} -
      {2'b00, high_fi} - {2'b00, high_fq} + {24'd0, low_x[9:8]} - {24'd0, low_p[9:8]};
  wire [POWER_TERM_W-1:0] whole_p = high_fi + high_fq + {{(POWER_TERM_W - 2) {1'b0}}, low_p[9:8]};

  // Operands of the multipliers of the tests, which load only with a beat
  // that each multiplier works on
  wire window_load = p_valid_reg & p_flags_reg[FLAG_WINDOW];
  wire high_load = p_valid_reg & p_flags_reg[FLAG_HIGH];
  reg [POWER_TERM_W-1:0] window_p_reg;
  reg [POWER_TERM_W-1:0] high_p_reg;
  reg [RESIDUAL_W-1:0] residual_reg;

  always @(posedge clk) begin
    if (window_load) window_p_reg <= whole_p;
    if (high_load) begin
      high_p_reg   <= whole_p;
      residual_reg <= whole_u;
    end
  end

  // --------------------------------------------------------------------------
  // Sums
  // --------------------------------------------------------------------------
  wire t_open = t_flags_reg[FLAG_OPEN];
  wire t_high_first = t_flags_reg[FLAG_HIGH_FIRST];
  wire t_sum = t_valid_reg & t_flags_reg[FLAG_SUM];
  wire t_lower = t_valid_reg & t_flags_reg[FLAG_LOWER];
  wire t_window = t_valid_reg & t_flags_reg[FLAG_WINDOW];
  wire t_high = t_valid_reg & t_flags_reg[FLAG_HIGH];
  wire t_clear = t_valid_reg & t_open;

  wire [ACC_W-1:0] all_x;
  wire [ACC_W-1:0] all_y;
  wire [ACC_W-1:0] high_x;
  wire [ACC_W-1:0] high_y;
  wire [LOWER_POWER_W-1:0] lower_power;
  wire [LOWER_ERROR_W-1:0] lower_error;
  wire [COUNT_W-1:0] lower_count_next;
  /* verilator lint_off UNUSEDSIGNAL */
  // Each sum is read either as it is summed or from its register
  wire [ACC_W-1:0] all_x_next;
  wire [ACC_W-1:0] all_y_next;
  wire [ACC_W-1:0] high_x_next;
  wire [ACC_W-1:0] high_y_next;
  wire [LOWER_POWER_W-1:0] lower_power_next;
  wire [LOWER_ERROR_W-1:0] lower_error_next;
  wire [COUNT_W-1:0] lower_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Every antenna, up to the t-th beat of the highest, or the one antenna
  mrx_ls_acc #(
      .WIDTH (ACC_W),
      .TERM_W(TERM_W),
      .SIGNED(1)
  ) u_all_x (
      .clk     (clk),
      .load    (t_sum | t_clear),
      .clear   (t_open),
      .add     (t_sum),
      .term    (term_x_reg),
      .carry   (round_x_reg),
      .sum_next(all_x_next),
      .sum     (all_x)
  );

  mrx_ls_acc #(
      .WIDTH (ACC_W),
      .TERM_W(TERM_W),
      .SIGNED(1)
  ) u_all_y (
      .clk     (clk),
      .load    (t_sum | t_clear),
      .clear   (t_open),
      .add     (t_sum),
      .term    (term_y_reg),
      .carry   (round_y_reg),
      .sum_next(all_y_next),
      .sum     (all_y)
  );

  // The highest antenna, cleared at the symbol's first beat for an empty one
  mrx_ls_acc #(
      .WIDTH (ACC_W),
      .TERM_W(TERM_W),
      .SIGNED(1)
  ) u_high_x (
      .clk     (clk),
      .load    (t_high | t_clear),
      .clear   (t_open | t_high_first),
      .add     (t_high),
      .term    (term_x_reg),
      .carry   (round_x_reg),
      .sum_next(high_x_next),
      .sum     (high_x)
  );

  mrx_ls_acc #(
      .WIDTH (ACC_W),
      .TERM_W(TERM_W),
      .SIGNED(1)
  ) u_high_y (
      .clk     (clk),
      .load    (t_high | t_clear),
      .clear   (t_open | t_high_first),
      .add     (t_high),
      .term    (term_y_reg),
      .carry   (round_y_reg),
      .sum_next(high_y_next),
      .sum     (high_y)
  );

  // Fit power, residual and count of the lower antennas
  mrx_ls_acc #(
      .WIDTH (LOWER_POWER_W),
      .TERM_W(POWER_TERM_W)
  ) u_lower_power (
      .clk     (clk),
      .load    (t_lower | t_clear),
      .clear   (t_open),
      .add     (t_lower),
      .term    (term_p_reg),
      .carry   (round_p_reg),
      .sum_next(lower_power_next),
      .sum     (lower_power)
  );

  mrx_ls_acc #(
      .WIDTH (LOWER_ERROR_W),
      .TERM_W(ERROR_TERM_W)
  ) u_lower_error (
      .clk     (clk),
      .load    (t_lower | t_clear),
      .clear   (t_open),
      .add     (t_lower),
      .term    (term_e_reg),
      .carry   (round_e_reg),
      .sum_next(lower_error_next),
      .sum     (lower_error)
  );

  mrx_ls_acc #(
      .WIDTH (COUNT_W),
      .TERM_W(1)
  ) u_lower_count (
      .clk     (clk),
      .load    (t_lower | t_clear),
      .clear   (t_open),
      .add     (t_lower),
      .term    (1'b1),
      .carry   (1'b0),
      .sum_next(lower_count_next),
      .sum     (lower_count)
  );

  // --------------------------------------------------------------------------
  // Products of the tests
  // --------------------------------------------------------------------------
  // 16 * n_H * P_L >= n_L * P_H over the first t beats of the highest antenna
  // is kept as two running sums, share = n_H * P_L and cross = n_L * P_H.
  // Those beats follow the last lower beat, so n_L and P_L are final before
  // the first of them reaches the multiplier.
  reg  [COUNT_W-1:0] count_operand_reg;
  wire               count_load = t_valid_reg & t_flags_reg[FLAG_LOWER_END];

  always @(posedge clk) begin
    if (count_load) count_operand_reg <= lower_count_next;
  end

  reg [CROSS_TERM_W-1:0] cross_term_reg;
  reg [     CROSS_W-1:0] cross_reg;
  reg [     SHARE_W-1:0] share_reg;

  always @(posedge clk) begin
    if (t_window) begin
      cross_term_reg <= count_operand_reg * window_p_reg;
      cross_reg <= t_high_first ? {CROSS_W{1'b0}} : cross_reg + {{(CROSS_W - CROSS_TERM_W) {1'b0}}, cross_term_reg};
      share_reg <= (t_high_first ? {SHARE_W{1'b0}} : share_reg) + {{(SHARE_W - LOWER_POWER_W) {1'b0}}, lower_power};
    end
  end

  // P_H * P_H grows by p * (2 * P_H + p) at each beat, from P_H before the
  // beat. P_H is split so that each product stays within 24 x 17 bits.
  reg  [HIGH_POWER_W-1:0] power_operand_reg;
  wire                    power_load = t_high | t_clear;

  always @(posedge clk) begin
    if (power_load) begin
      power_operand_reg <= t_high ? power_operand_reg + {{(HIGH_POWER_W - POWER_TERM_W) {1'b0}}, high_p_reg} :
          {HIGH_POWER_W{1'b0}};
    end
  end

  reg        [POWER_TERM_W+PART_W-1:0] power_low_reg;
  reg        [POWER_TERM_W+PART_W-1:0] power_high_reg;
  reg        [     2*POWER_TERM_W-1:0] power_own_reg;
  reg signed [       2*RESIDUAL_W-1:0] residual_square_reg;

  always @(posedge clk) begin
    if (t_high) begin
      power_low_reg       <= high_p_reg * power_operand_reg[PART_W-1:0];
      power_high_reg      <= high_p_reg * power_operand_reg[HIGH_POWER_W-1:PART_W];
      power_own_reg       <= high_p_reg * high_p_reg;
      residual_square_reg <= $signed(residual_reg) * $signed(residual_reg);
    end
  end

  // --------------------------------------------------------------------------
  // Sums of the tests
  // --------------------------------------------------------------------------
  reg               s_valid_reg;
  reg [FLAGS_W-1:0] s_flags_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s_valid_reg <= 1'b0;
      s_flags_reg <= {FLAGS_W{1'b0}};
    end else begin
      s_valid_reg <= t_valid_reg;
      s_flags_reg <= t_flags_reg;
    end
  end

  wire s_high = s_valid_reg & s_flags_reg[FLAG_HIGH];
  wire s_high_first = s_flags_reg[FLAG_HIGH_FIRST];

  // Q_H of the exact squares
  wire [QUALITY_W-1:0] quality;
  /* verilator lint_off UNUSEDSIGNAL */
  // Read from its register only, and u * u stays below 2^49
  wire [QUALITY_W-1:0] quality_next;
  wire [2*RESIDUAL_W-1:0] residual_square = residual_square_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  mrx_ls_acc #(
      .WIDTH (QUALITY_W),
      .TERM_W(SQUARE_W)
  ) u_high_quality (
      .clk     (clk),
      .load    (s_high),
      .clear   (s_high_first),
      .add     (1'b1),
      .term    (residual_square[SQUARE_W-1:0]),
      .carry   (1'b0),
      .sum_next(quality_next),
      .sum     (quality)
  );

  localparam integer PART_SUM_W = POWER_TERM_W + PART_W + 1;

  reg [POWER_SQUARE_W-1:0] power_square_reg;

  always @(posedge clk) begin
    if (s_high) begin
      power_square_reg <= (s_high_first ? {POWER_SQUARE_W{1'b0}} : power_square_reg) +
          {{(POWER_SQUARE_W - PART_SUM_W - PART_W) {1'b0}}, power_high_reg, {(PART_W + 1) {1'b0}}} +
          {{(POWER_SQUARE_W - PART_SUM_W) {1'b0}}, power_low_reg, 1'b0} +
          {{(POWER_SQUARE_W - 2 * POWER_TERM_W) {1'b0}}, power_own_reg};
    end
  end

  // P_L >= 8 * E_L, once the lower sums are complete
  reg lower_signal_reg;

  always @(posedge clk) begin
    if (s_valid_reg & s_flags_reg[FLAG_LOWER_END]) begin
      lower_signal_reg <= ({{(LOWER_ERROR_W - LOWER_POWER_W) {1'b0}}, lower_power} >=
          {lower_error[LOWER_ERROR_W-SIGNAL_SHIFT-1:0], {SIGNAL_SHIFT{1'b0}}}) &
          (lower_error[LOWER_ERROR_W-1-:SIGNAL_SHIFT] == {SIGNAL_SHIFT{1'b0}});
    end
  end

  // The forming beat's own cross term joins the comparison here
  wire [SPLIT_W-1:0] split_margin = {1'b0, share_reg, {POWER_SHIFT{1'b0}}} -
      {{(SPLIT_W - CROSS_W) {1'b0}}, cross_reg} - {{(SPLIT_W - CROSS_TERM_W) {1'b0}}, cross_term_reg};
  wire every_antenna = lower_signal_reg & (~s_flags_reg[FLAG_WINDOW] | ~split_margin[SPLIT_W-1]);
  wire s_every = s_flags_reg[FLAG_FORM] | (s_flags_reg[FLAG_WINDOW_END] & every_antenna);
  wire s_candidate = s_valid_reg & (s_flags_reg[FLAG_FORM] | s_flags_reg[FLAG_WINDOW_END] | s_flags_reg[FLAG_HIGH]);

  // --------------------------------------------------------------------------
  // Choice of sums
  // --------------------------------------------------------------------------
  // Every beat that can form the CPE offers its sums up to that beat here,
  // and the tests decide in the next cycle whether it forms the CPE
  reg d_valid_reg;
  reg [FLAGS_W-1:0] d_flags_reg;
  reg d_every_reg;
  reg [ACC_W-1:0] d_x_reg;
  reg [ACC_W-1:0] d_y_reg;
  reg waiting_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      d_valid_reg <= 1'b0;
      d_flags_reg <= {FLAGS_W{1'b0}};
    end else begin
      d_valid_reg <= s_candidate;
      d_flags_reg <= s_candidate ? s_flags_reg : {FLAGS_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (s_candidate) begin
      d_every_reg <= s_every;
      d_x_reg     <= s_every ? all_x : high_x;
      d_y_reg     <= s_every ? all_y : high_y;
    end
  end

  wire [PRECISION_W-1:0] precision_margin = {1'b0, {(PRECISION_W - POWER_SQUARE_W - 1) {1'b0}}, power_square_reg} -
      {1'b0, quality, {PRECISION_SHIFT{1'b0}}};
  wire precise = d_flags_reg[FLAG_HIGH] & d_flags_reg[FLAG_ENOUGH] & ~precision_margin[PRECISION_W-1];
  wire d_last = d_flags_reg[FLAG_LAST];
  wire d_ruled = d_flags_reg[FLAG_WINDOW_END] ? d_every_reg | precise | d_last : waiting_reg & (precise | d_last);
  wire d_form = d_valid_reg & (d_flags_reg[FLAG_FORM] | d_ruled);
  wire d_linear = d_flags_reg[FLAG_LINEAR];
  wire d_ml = d_flags_reg[FLAG_ML];

  // A CPE without the lower antennas waits for the second test
  always @(posedge clk) begin
    if (!rst_n) waiting_reg <= 1'b0;
    else if (d_valid_reg & d_flags_reg[FLAG_WINDOW_END]) waiting_reg <= ~d_ruled;
    else if (d_form) waiting_reg <= 1'b0;
  end

  // --------------------------------------------------------------------------
  // Formed sums wait here, an ML symbol for its sums from mrx_ffit
  // --------------------------------------------------------------------------
  localparam integer EMIT_W = 2 + 2 * ACC_W;

  // Sums of a fitted symbol that find the queue and its output stage empty
  // are normalized as they are decided, which saves two cycles on the path
  // to mrx_eq
  reg                n0_valid_reg;
  wire               emit_valid;
  wire               emit_direct = d_form & ~d_ml & ~emit_valid & ~n0_valid_reg;
  wire               emit_push = d_form & ~emit_direct;

  wire [ EMIT_W-1:0] emit_head;
  wire               emit_pop;
  wire               ml_head_valid;
  wire [2*ACC_W-1:0] ml_head;
  /* verilator lint_off UNUSEDSIGNAL */
  // Observed by the bound checker only
  wire               emit_ready;
  wire               ml_ready;
  wire [        3:0] emit_level;
  /* verilator lint_on UNUSEDSIGNAL */

  mrx_fifo #(
      .DATA_W (EMIT_W),
      .DEPTH  (8),
      .LEVEL_W(4)
  ) u_emits (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(emit_push),
      .s_ready(emit_ready),
      .s_data ({d_ml, d_linear, d_x_reg, d_y_reg}),
      .m_valid(emit_valid),
      .m_ready(emit_pop),
      .m_data (emit_head),
      .level  (emit_level)
  );

  // The sums of ML symbols can run ahead of their beats by as many symbols as
  // the symbol queue holds, so they wait in a single-port RAM of the same
  // depth. A push takes the port at once, because mrx_ffit cannot wait.
  /* verilator lint_off UNUSEDSIGNAL */
  // Not needed, because the symbol queue's level bounds it
  wire [INDEX_W:0] sums_level;
  /* verilator lint_on UNUSEDSIGNAL */
  wire sums_busy;

  mrx_ls_queue #(
      .DATA_W     (2 * ACC_W),
      .DEPTH      (SYMBOL_DEPTH),
      .ADDR_W     (INDEX_W),
      .SINGLE_PORT(1)
  ) u_ml_sums (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(ml_valid),
      .s_ready(ml_ready),
      .s_data ({ml_x, ml_y}),
      .m_valid(ml_head_valid),
      .m_ready(emit_pop & emit_head[EMIT_W-1]),
      .m_data (ml_head),
      .level  (sums_level),
      .busy   (sums_busy)
  );

  wire               emit_ml = emit_head[EMIT_W-1];
  wire [2*ACC_W-1:0] emit_sums = emit_ml ? ml_head : emit_head[2*ACC_W-1:0];

  assign emit_pop = emit_valid & (!emit_ml | ml_head_valid);

  // --------------------------------------------------------------------------
  // Normalization
  // --------------------------------------------------------------------------
  reg                    n0_zero_reg;
  reg signed [ACC_W-1:0] n0_x_reg;
  reg signed [ACC_W-1:0] n0_y_reg;

  always @(posedge clk) begin
    if (!rst_n) n0_valid_reg <= 1'b0;
    else n0_valid_reg <= emit_pop;
  end

  always @(posedge clk) begin
    if (emit_pop) begin
      n0_x_reg    <= emit_sums[2*ACC_W-1:ACC_W];
      n0_y_reg    <= emit_sums[ACC_W-1:0];
      n0_zero_reg <= !emit_ml & emit_head[EMIT_W-2];
    end
  end

  // One normalization for the sums as they are decided, one for the queue
  wire             direct_fold;
  wire             direct_zero;
  wire             direct_left;
  wire [      5:0] direct_shift;
  wire [ACC_W-1:0] direct_x;
  wire [ACC_W-1:0] direct_y;
  wire             queued_fold;
  wire             queued_zero;
  wire             queued_left;
  wire [      5:0] queued_shift;
  wire [ACC_W-1:0] queued_x;
  wire [ACC_W-1:0] queued_y;

  mrx_ls_norm #(
      .WIDTH (ACC_W),
      .NORM_W(NORM_W)
  ) u_direct_norm (
      .x       (d_x_reg),
      .y       (d_y_reg),
      .fold    (direct_fold),
      .zero    (direct_zero),
      .left    (direct_left),
      .shift   (direct_shift),
      .folded_x(direct_x),
      .folded_y(direct_y)
  );

  mrx_ls_norm #(
      .WIDTH (ACC_W),
      .NORM_W(NORM_W)
  ) u_queued_norm (
      .x       (n0_x_reg),
      .y       (n0_y_reg),
      .fold    (queued_fold),
      .zero    (queued_zero),
      .left    (queued_left),
      .shift   (queued_shift),
      .folded_x(queued_x),
      .folded_y(queued_y)
  );

  reg                    n1_valid_reg;
  reg                    n1_zero_reg;
  reg                    n1_fold_reg;
  reg                    n1_left_reg;
  reg        [      5:0] n1_shift_reg;
  reg signed [ACC_W-1:0] n1_x_reg;
  reg signed [ACC_W-1:0] n1_y_reg;

  always @(posedge clk) begin
    if (!rst_n) n1_valid_reg <= 1'b0;
    else n1_valid_reg <= emit_direct | n0_valid_reg;
  end

  always @(posedge clk) begin
    if (emit_direct) begin
      n1_zero_reg  <= d_linear | direct_zero;
      n1_fold_reg  <= direct_fold;
      n1_left_reg  <= direct_left;
      n1_shift_reg <= direct_shift;
      n1_x_reg     <= direct_x;
      n1_y_reg     <= direct_y;
    end else if (n0_valid_reg) begin
      n1_zero_reg  <= n0_zero_reg | queued_zero;
      n1_fold_reg  <= queued_fold;
      n1_left_reg  <= queued_left;
      n1_shift_reg <= queued_shift;
      n1_x_reg     <= queued_x;
      n1_y_reg     <= queued_y;
    end
  end

  // --------------------------------------------------------------------------
  // CORDIC constants
  // --------------------------------------------------------------------------
  localparam integer WIDTH = 16;
  localparam integer FRAC_W = 4;
  localparam integer DATA_W = WIDTH + 2 + FRAC_W;
  localparam integer ANGLE_W = 16;
  localparam integer Z_W = ANGLE_W + FRAC_W;
  localparam integer GAIN_W = 14 + FRAC_W;
  `include "mrx_cordic_constants.vh"

  // The phasor starts at 16384/K, so the growth of the pass brings it to 16384
  localparam [GAIN_W-1:0] GAIN = inverse_gain(STAGES);
  localparam signed [DATA_W-1:0] START_PLUS = {{(DATA_W - GAIN_W) {1'b0}}, GAIN};
  localparam signed [DATA_W-1:0] START_MINUS = -START_PLUS;
  localparam [Z_W-1:0] HALF_TURN = {1'b1, {(Z_W - 1) {1'b0}}};
  localparam [Z_W-1:0] EIGHTH_TURN = atan_turn(0);

  // --------------------------------------------------------------------------
  // Angle and phasor
  // --------------------------------------------------------------------------
  // One vectoring pass turns (x, y) onto the x axis, and every micro-rotation
  // turns the phasor (u, v) the same way, which leaves it at 16384*exp(-j*angle)
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the low bits of a normalized sum are significant
  wire signed [ACC_W-1:0] shifted_x = n1_left_reg ? n1_x_reg <<< n1_shift_reg : n1_x_reg >>> n1_shift_reg;
  wire signed [ACC_W-1:0] shifted_y = n1_left_reg ? n1_y_reg <<< n1_shift_reg : n1_y_reg >>> n1_shift_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  wire signed [DATA_W-1:0] start_x = {
    {(DATA_W - WIDTH - FRAC_W) {shifted_x[WIDTH-1]}}, shifted_x[WIDTH-1:0], {FRAC_W{1'b0}}
  };
  wire signed [DATA_W-1:0] start_y = {
    {(DATA_W - WIDTH - FRAC_W) {shifted_y[WIDTH-1]}}, shifted_y[WIDTH-1:0], {FRAC_W{1'b0}}
  };
  wire signed [DATA_W-1:0] start_u = n1_fold_reg ? START_MINUS : START_PLUS;
  wire [Z_W-1:0] start_z = n1_fold_reg ? HALF_TURN : {Z_W{1'b0}};

  // The shift keeps the sign of y, so the first turn is known from the register
  wire first_counter_clockwise = n1_y_reg[ACC_W-1];

  // Slot k of each bus holds the vectors after micro-rotation k
  wire [STAGES-1:0] valid_bus;
  wire [STAGES-1:0] zero_bus;
  wire [STAGES*DATA_W-1:0] x_bus;
  wire [STAGES*DATA_W-1:0] y_bus;
  wire [STAGES*DATA_W-1:0] u_bus;
  wire [STAGES*DATA_W-1:0] v_bus;
  wire [STAGES*Z_W-1:0] z_bus;

  // Micro-rotation 0 is made in the shift stage. v starts at 0, so that turn
  // leaves u as it is and sets v to u or -u.
  reg n2_valid_reg;
  reg n2_zero_reg;
  reg [DATA_W-1:0] n2_x_reg;
  reg [DATA_W-1:0] n2_y_reg;
  reg [DATA_W-1:0] n2_u_reg;
  reg [DATA_W-1:0] n2_v_reg;
  reg [Z_W-1:0] n2_z_reg;

  always @(posedge clk) begin
    if (!rst_n) n2_valid_reg <= 1'b0;
    else n2_valid_reg <= n1_valid_reg;
  end

  always @(posedge clk) begin
    if (n1_valid_reg) begin
      n2_zero_reg <= n1_zero_reg;
      n2_u_reg    <= start_u;
      if (first_counter_clockwise) begin
        n2_x_reg <= start_x - start_y;
        n2_y_reg <= start_y + start_x;
        n2_v_reg <= start_u;
        n2_z_reg <= start_z - EIGHTH_TURN;
      end else begin
        n2_x_reg <= start_x + start_y;
        n2_y_reg <= start_y - start_x;
        n2_v_reg <= -start_u;
        n2_z_reg <= start_z + EIGHTH_TURN;
      end
    end
  end

  assign valid_bus[0]      = n2_valid_reg;
  assign zero_bus[0]       = n2_zero_reg;
  assign x_bus[DATA_W-1:0] = n2_x_reg;
  assign y_bus[DATA_W-1:0] = n2_y_reg;
  assign u_bus[DATA_W-1:0] = n2_u_reg;
  assign v_bus[DATA_W-1:0] = n2_v_reg;
  assign z_bus[Z_W-1:0]    = n2_z_reg;

  genvar stage;
  generate
    for (stage = 1; stage < STAGES; stage = stage + 1) begin : g_stage
      localparam [Z_W-1:0] ATAN = atan_turn(stage);

      wire signed [DATA_W-1:0] x_now = x_bus[(stage-1)*DATA_W+:DATA_W];
      wire signed [DATA_W-1:0] y_now = y_bus[(stage-1)*DATA_W+:DATA_W];
      wire signed [DATA_W-1:0] u_now = u_bus[(stage-1)*DATA_W+:DATA_W];
      wire signed [DATA_W-1:0] v_now = v_bus[(stage-1)*DATA_W+:DATA_W];
      wire [Z_W-1:0] z_now = z_bus[(stage-1)*Z_W+:Z_W];
      wire counter_clockwise = y_now[DATA_W-1];

      reg valid_reg;
      reg zero_reg;
      reg [DATA_W-1:0] x_reg;
      reg [DATA_W-1:0] y_reg;
      reg [DATA_W-1:0] u_reg;
      reg [DATA_W-1:0] v_reg;
      reg [Z_W-1:0] z_reg;

      always @(posedge clk) begin
        if (!rst_n) valid_reg <= 1'b0;
        else valid_reg <= valid_bus[stage-1];
      end

      always @(posedge clk) begin
        if (valid_bus[stage-1]) begin
          zero_reg <= zero_bus[stage-1];
          if (counter_clockwise) begin
            x_reg <= x_now - (y_now >>> stage);
            y_reg <= y_now + (x_now >>> stage);
            u_reg <= u_now - (v_now >>> stage);
            v_reg <= v_now + (u_now >>> stage);
            z_reg <= z_now - ATAN;
          end else begin
            x_reg <= x_now + (y_now >>> stage);
            y_reg <= y_now - (x_now >>> stage);
            u_reg <= u_now + (v_now >>> stage);
            v_reg <= v_now - (u_now >>> stage);
            z_reg <= z_now + ATAN;
          end
        end
      end

      assign valid_bus[stage]            = valid_reg;
      assign zero_bus[stage]             = zero_reg;
      assign x_bus[stage*DATA_W+:DATA_W] = x_reg;
      assign y_bus[stage*DATA_W+:DATA_W] = y_reg;
      assign u_bus[stage*DATA_W+:DATA_W] = u_reg;
      assign v_bus[stage*DATA_W+:DATA_W] = v_reg;
      assign z_bus[stage*Z_W+:Z_W]       = z_reg;
    end
  endgenerate

  // Rounding
  localparam [DATA_W-1:0] DATA_HALF = {{(DATA_W - FRAC_W) {1'b0}}, 1'b1, {(FRAC_W - 1) {1'b0}}};
  localparam [Z_W-1:0] Z_HALF = {{(Z_W - FRAC_W) {1'b0}}, 1'b1, {(FRAC_W - 1) {1'b0}}};
  localparam integer LAST = STAGES - 1;

  /* verilator lint_off UNUSEDSIGNAL */
  // The vector's length is not needed, and the phasor stays within 16 bits
  wire [DATA_W-1:0] last_x = x_bus[LAST*DATA_W+:DATA_W];
  wire [DATA_W-1:0] last_y = y_bus[LAST*DATA_W+:DATA_W];
  wire [DATA_W-1:0] rounded_u = u_bus[LAST*DATA_W+:DATA_W] + DATA_HALF;
  wire [DATA_W-1:0] rounded_v = v_bus[LAST*DATA_W+:DATA_W] + DATA_HALF;
  wire [Z_W-1:0] rounded_z = z_bus[LAST*Z_W+:Z_W] + Z_HALF;
  /* verilator lint_on UNUSEDSIGNAL */

  // An exact zero bypasses the rotation error
  wire phasor_valid = valid_bus[LAST];
  wire phasor_zero = zero_bus[LAST];
  wire [15:0] angle_value = phasor_zero ? 16'd0 : rounded_z[Z_W-1:FRAC_W];
  wire [31:0] phasor_value = phasor_zero ? 32'd16384 :
      {rounded_v[FRAC_W+WIDTH-1:FRAC_W], rounded_u[FRAC_W+WIDTH-1:FRAC_W]};

  // --------------------------------------------------------------------------
  // Output queue
  // --------------------------------------------------------------------------
  // Observed by the bound checker only, the output queue holds every CPE in flight
  /* verilator lint_off UNUSEDSIGNAL */
  wire out_ready;
  wire [3:0] out_level;
  /* verilator lint_on UNUSEDSIGNAL */

  mrx_fifo #(
      .DATA_W (48),
      .DEPTH  (OUT_DEPTH),
      .LEVEL_W(4)
  ) u_out (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(phasor_valid),
      .s_ready(out_ready),
      .s_data ({phasor_value, angle_value}),
      .m_valid(cpe_valid),
      .m_ready(cpe_ready),
      .m_data ({cpe_phasor, cpe_angle}),
      .level  (out_level)
  );

  // --------------------------------------------------------------------------
  // Activity
  // --------------------------------------------------------------------------
  assign busy = b0_valid_reg | p_valid_reg | t_valid_reg | s_valid_reg | d_valid_reg | emit_valid | ml_head_valid |
      n0_valid_reg | n1_valid_reg | (|valid_bus) | symbol_busy | sums_busy;

endmodule
