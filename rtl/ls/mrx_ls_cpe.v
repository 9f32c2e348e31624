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
    input  wire        symbol_steady,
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

  // Fit power and residual sums
  localparam integer POWER_TERM_W = 24;
  localparam integer ERROR_TERM_W = 25;
  localparam integer LOWER_POWER_W = 35;
  localparam integer HIGH_POWER_W = 34;
  localparam integer ERROR_W = 37;
  localparam integer COUNT_W = 12;
  localparam integer POWER_SPLIT = 18;
  localparam integer TEST_SHIFT = 12;
  localparam integer BOUND_SHIFT = 6;
  localparam integer SCALED_W = LOWER_POWER_W;

  // Beat flags
  localparam integer FLAG_NONEMPTY = 0;
  localparam integer FLAG_LOWER = 1;
  localparam integer FLAG_FIRST = 2;
  localparam integer FLAG_LAST = 3;
  localparam integer FLAG_SINGLE = 4;
  localparam integer FLAG_DECIDE = 5;
  localparam integer FLAG_TRIGGER = 6;
  localparam integer FLAG_LINEAR = 7;
  localparam integer FLAG_ML = 8;
  localparam integer FLAG_STEADY = 9;
  localparam integer FLAGS_W = 10;

  // --------------------------------------------------------------------------
  // Symbol queue
  // --------------------------------------------------------------------------
  localparam integer ENTRY_W = 7;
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
      .s_data ({symbol_steady, symbol_ml, symbol_linear, symbol_mask}),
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

  wire        [ 3:0] head_mask = head_data[3:0];
  wire               head_linear = head_data[4];
  wire               head_ml = head_data[5];
  wire               head_steady = head_data[6];
  wire        [ 1:0] last_ant = highest(head_mask);
  wire        [ 3:0] rest_mask = head_mask & ~(4'd1 << last_ant);
  wire        [ 1:0] lower_top = highest(rest_mask);
  wire               single = (rest_mask == 4'd0);
  wire               decide = ~single & ~head_linear & ~head_ml;

  // --------------------------------------------------------------------------
  // Beat decode
  // --------------------------------------------------------------------------
  reg                b0_valid_reg;
  reg         [ 1:0] b0_ant_reg;
  reg         [31:0] b0_fit_reg;
  reg         [31:0] b0_raw_reg;
  reg signed  [16:0] b0_diff_i_reg;
  reg signed  [16:0] b0_diff_q_reg;
  reg                b0_last_reg;
  reg                b0_empty_reg;

  wire signed [16:0] port_raw_i = {beat_raw[15], beat_raw[15:0]};
  wire signed [16:0] port_raw_q = {beat_raw[31], beat_raw[31:16]};
  wire signed [16:0] port_fit_i = {beat_fit[15], beat_fit[15:0]};
  wire signed [16:0] port_fit_q = {beat_fit[31], beat_fit[31:16]};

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

  reg                highest_open_reg;

  wire               b0_known = b0_valid_reg & head_valid;
  wire               b0_highest = b0_known & (b0_ant_reg == last_ant);
  wire               b0_lower = ~single & ~b0_highest;
  wire               b0_first = ~single & b0_highest & ~highest_open_reg;
  wire               b0_trigger = decide & b0_lower & b0_last_reg & (b0_ant_reg == lower_top);
  wire [FLAGS_W-1:0] b0_flags;

  assign retire = b0_highest & b0_last_reg;
  assign orphan_beat = b0_valid_reg & ~head_valid;

  assign b0_flags[FLAG_NONEMPTY] = ~b0_empty_reg;
  assign b0_flags[FLAG_LOWER] = b0_lower;
  assign b0_flags[FLAG_FIRST] = b0_first;
  assign b0_flags[FLAG_LAST] = retire;
  assign b0_flags[FLAG_SINGLE] = single;
  assign b0_flags[FLAG_DECIDE] = decide;
  assign b0_flags[FLAG_TRIGGER] = b0_trigger;
  assign b0_flags[FLAG_LINEAR] = head_linear;
  assign b0_flags[FLAG_ML] = head_ml;
  assign b0_flags[FLAG_STEADY] = head_steady;

  always @(posedge clk) begin
    if (!rst_n) highest_open_reg <= 1'b0;
    else if (retire) highest_open_reg <= 1'b0;
    else if (b0_highest) highest_open_reg <= 1'b1;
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
  reg t_valid_reg;
  reg [FLAGS_W-1:0] t_flags_reg;
  reg signed [TERM_W-1:0] term_x_reg;
  reg signed [TERM_W-1:0] term_y_reg;
  reg [POWER_TERM_W-1:0] term_p_reg;
  reg [ERROR_TERM_W-1:0] term_e_reg;
  reg round_x_reg;
  reg round_y_reg;
  reg round_p_reg;
  reg round_e_reg;

  // Bit 7 rounds the term, the fraction bits below it are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [32:0] full_x = {product_ii_reg[31], product_ii_reg} + {product_qq_reg[31], product_qq_reg};
  wire signed [32:0] full_y = {product_qi_reg[31], product_qi_reg} - {product_iq_reg[31], product_iq_reg};
  wire [31:0] full_p = square_fi_reg + square_fq_reg;
  wire [32:0] full_e = {1'b0, square_di_reg} + {1'b0, square_dq_reg};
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

  // --------------------------------------------------------------------------
  // Fit power, residual and count
  // --------------------------------------------------------------------------
  reg                      stats_clear_reg;

  wire                     t_term = t_valid_reg & t_flags_reg[FLAG_NONEMPTY];
  wire                     lower_add = t_term & t_flags_reg[FLAG_LOWER];
  wire                     high_add = t_term & ~t_flags_reg[FLAG_LOWER];

  wire [LOWER_POWER_W-1:0] lower_power_next;
  wire [      ERROR_W-1:0] lower_error_next;
  wire [      COUNT_W-1:0] lower_count_next;
  wire [ HIGH_POWER_W-1:0] high_power_next;

  // The sums of a retired symbol stay in place until the next symbol's first beat
  always @(posedge clk) begin
    if (!rst_n) stats_clear_reg <= 1'b1;
    else if (t_valid_reg) stats_clear_reg <= t_flags_reg[FLAG_LAST];
  end

  mrx_ls_acc #(
      .WIDTH (LOWER_POWER_W),
      .TERM_W(POWER_TERM_W)
  ) u_lower_power (
      .clk     (clk),
      .load    (t_valid_reg),
      .clear   (stats_clear_reg),
      .add     (lower_add),
      .term    (term_p_reg),
      .carry   (round_p_reg),
      .sum_next(lower_power_next)
  );

  mrx_ls_acc #(
      .WIDTH (ERROR_W),
      .TERM_W(ERROR_TERM_W)
  ) u_lower_error (
      .clk     (clk),
      .load    (t_valid_reg),
      .clear   (stats_clear_reg),
      .add     (lower_add),
      .term    (term_e_reg),
      .carry   (round_e_reg),
      .sum_next(lower_error_next)
  );

  mrx_ls_acc #(
      .WIDTH (COUNT_W),
      .TERM_W(1)
  ) u_lower_count (
      .clk     (clk),
      .load    (t_valid_reg),
      .clear   (stats_clear_reg),
      .add     (lower_add),
      .term    (1'b1),
      .carry   (1'b0),
      .sum_next(lower_count_next)
  );

  mrx_ls_acc #(
      .WIDTH (HIGH_POWER_W),
      .TERM_W(POWER_TERM_W)
  ) u_high_power (
      .clk     (clk),
      .load    (t_valid_reg),
      .clear   (stats_clear_reg),
      .add     (high_add),
      .term    (term_p_reg),
      .carry   (round_p_reg),
      .sum_next(high_power_next)
  );

  // Sums of the latest symbol with lower beats and the chain flag C, for the
  // second test of a later symbol. A symbol without lower beats keeps C only
  // when it was admitted with S, so a pilot-free row never compares zeros.
  reg  [LOWER_POWER_W-1:0] prev_lower_power_reg;
  reg  [ HIGH_POWER_W-1:0] prev_high_power_reg;
  reg                      chain_reg;

  wire                     t_retire = t_valid_reg & t_flags_reg[FLAG_LAST];
  wire                     t_counted = (lower_count_next != {COUNT_W{1'b0}});

  always @(posedge clk) begin
    if (t_retire & t_counted) begin
      prev_lower_power_reg <= lower_power_next;
      prev_high_power_reg  <= high_power_next;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) chain_reg <= 1'b0;
    else if (t_retire) chain_reg <= t_counted | (chain_reg & t_flags_reg[FLAG_STEADY]);
  end

  // --------------------------------------------------------------------------
  // Early or late decision
  // --------------------------------------------------------------------------
  // n_L * P_L >= 4096 * E_L is tested as floor(n_L * P_L / 4096) >= E_L, with
  // P_L split in two so each multiplier stays within 12 x 18 bits.
  // P_L >= 64 * E_L is tested as floor(P_L / 64) >= E_L beside the multiply.
  reg lower_ready_reg;
  reg [1:0] firsts_seen_reg;
  reg decide_steady_reg;
  reg [COUNT_W-1:0] decide_count_reg;
  reg [LOWER_POWER_W-1:0] decide_power_reg;
  reg [ERROR_W-1:0] decide_error_reg;

  wire t_trigger = t_valid_reg & t_flags_reg[FLAG_TRIGGER];

  // The multiply runs in the cycle in which the first beat of the highest
  // antenna is presented, so the decision is ready when that beat reaches
  // the accumulator, and the gate opens for it no longer than for the beat.
  // When beats come back to back, the first beats of two symbols can arrive
  // before the lower sums of the older one are ready, so they are counted.
  wire port_first = beat_valid & head_valid & decide & (beat_ant == last_ant) & ~highest_open_reg & ~b0_highest;
  wire decide_start = lower_ready_reg & (port_first | (firsts_seen_reg != 2'd0));

  always @(posedge clk) begin
    if (!rst_n) begin
      lower_ready_reg <= 1'b0;
      firsts_seen_reg <= 2'd0;
    end else begin
      if (t_trigger) lower_ready_reg <= 1'b1;
      else if (decide_start) lower_ready_reg <= 1'b0;
      firsts_seen_reg <= firsts_seen_reg + {1'b0, port_first} - {1'b0, decide_start};
    end
  end

  always @(posedge clk) begin
    if (t_trigger) begin
      decide_steady_reg <= t_flags_reg[FLAG_STEADY];
      decide_count_reg  <= lower_count_next;
      decide_power_reg  <= lower_power_next;
      decide_error_reg  <= lower_error_next;
    end
  end

  localparam integer LOW_PRODUCT_W = COUNT_W + POWER_SPLIT;
  localparam integer HIGH_PRODUCT_W = COUNT_W + LOWER_POWER_W - POWER_SPLIT;
  localparam integer LOW_KEPT_W = LOW_PRODUCT_W - TEST_SHIFT;

  // Bits 11:0 of the low product cannot change the outcome of the test
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LOW_PRODUCT_W-1:0] low_product = decide_count_reg * decide_power_reg[POWER_SPLIT-1:0];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [HIGH_PRODUCT_W-1:0] high_product = decide_count_reg * decide_power_reg[LOWER_POWER_W-1:POWER_SPLIT];
  wire prev_strong = ({prev_lower_power_reg, 1'b0} >= {2'b00, prev_high_power_reg});
  wire power_bound = ({{(ERROR_W - LOWER_POWER_W + BOUND_SHIFT) {1'b0}}, decide_power_reg[LOWER_POWER_W-1:BOUND_SHIFT]} >=
      decide_error_reg);

  reg decide2_valid_reg;
  reg decide2_steady_reg;
  reg decide2_bound_reg;
  reg [LOW_KEPT_W-1:0] low_product_reg;
  reg [HIGH_PRODUCT_W-1:0] high_product_reg;
  reg [ERROR_W-1:0] decide2_error_reg;

  always @(posedge clk) begin
    if (!rst_n) decide2_valid_reg <= 1'b0;
    else decide2_valid_reg <= decide_start;
  end

  // The start comes before this symbol's own sums can reach the previous ones
  always @(posedge clk) begin
    if (decide_start) begin
      decide2_steady_reg <= decide_steady_reg & chain_reg & prev_strong;
      decide2_bound_reg  <= power_bound;
      low_product_reg    <= low_product[LOW_PRODUCT_W-1:TEST_SHIFT];
      high_product_reg   <= high_product;
      decide2_error_reg  <= decide_error_reg;
    end
  end

  reg decide3_valid_reg;
  reg decide3_steady_reg;
  reg decide3_bound_reg;
  reg [SCALED_W-1:0] scaled_power_reg;
  reg [ERROR_W-1:0] decide3_error_reg;

  wire [SCALED_W-1:0] scaled_power = {high_product_reg, {(POWER_SPLIT - TEST_SHIFT) {1'b0}}} +
      {{(SCALED_W - LOW_KEPT_W) {1'b0}}, low_product_reg};

  always @(posedge clk) begin
    if (!rst_n) decide3_valid_reg <= 1'b0;
    else decide3_valid_reg <= decide2_valid_reg;
  end

  always @(posedge clk) begin
    if (decide2_valid_reg) begin
      decide3_steady_reg <= decide2_steady_reg;
      decide3_bound_reg  <= decide2_bound_reg;
      scaled_power_reg   <= scaled_power;
      decide3_error_reg  <= decide2_error_reg;
    end
  end

  reg  decision_valid_reg;
  reg  decision_early_reg;
  wire decision_take;

  always @(posedge clk) begin
    if (!rst_n) begin
      decision_valid_reg <= 1'b0;
      decision_early_reg <= 1'b0;
    end else if (decide3_valid_reg) begin
      decision_valid_reg <= 1'b1;
      decision_early_reg <= decide3_steady_reg |
          (decide3_bound_reg & ({{(ERROR_W - SCALED_W) {1'b0}}, scaled_power_reg} >= decide3_error_reg));
    end else if (decision_take) begin
      decision_valid_reg <= 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // Beats waiting for the decision
  // --------------------------------------------------------------------------
  // The decision is known four cycles after the last lower beat leaves the
  // terms stage. A first beat of the highest antenna that comes sooner waits
  // here, and every beat behind it waits as long, at most three cycles.
  localparam integer WAIT_W = FLAGS_W + 2 * TERM_W + 2;
  localparam integer WAIT_DEPTH = 4;

  wire [WAIT_W-1:0] t_entry = {t_flags_reg, term_x_reg, term_y_reg, round_x_reg, round_y_reg};
  wire              wait_valid;
  wire [WAIT_W-1:0] wait_head;
  wire              wait_push;
  wire              wait_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  // Observed by the bound checker only
  wire              wait_ready;
  wire [       2:0] wait_level;
  /* verilator lint_on UNUSEDSIGNAL */

  mrx_fifo #(
      .DATA_W (WAIT_W),
      .DEPTH  (WAIT_DEPTH),
      .LEVEL_W(3)
  ) u_wait (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(wait_push),
      .s_ready(wait_ready),
      .s_data (t_entry),
      .m_valid(wait_valid),
      .m_ready(wait_pop),
      .m_data (wait_head),
      .level  (wait_level)
  );

  wire a_valid = wait_valid | t_valid_reg;
  wire [WAIT_W-1:0] a_entry = wait_valid ? wait_head : t_entry;
  wire [FLAGS_W-1:0] a_flags = a_entry[WAIT_W-1-:FLAGS_W];
  wire signed [TERM_W-1:0] a_term_x = a_entry[2*TERM_W+1:TERM_W+2];
  wire signed [TERM_W-1:0] a_term_y = a_entry[TERM_W+1:2];
  wire a_round_x = a_entry[1];
  wire a_round_y = a_entry[0];

  wire a_decided = a_flags[FLAG_FIRST] & a_flags[FLAG_DECIDE];
  wire a_wait = a_valid & a_decided & ~decision_valid_reg;
  wire a_take = a_valid & ~a_wait;

  assign wait_push = t_valid_reg & (wait_valid | a_wait);
  assign wait_pop = wait_valid & a_take;
  assign decision_take = a_take & a_decided;

  // --------------------------------------------------------------------------
  // Accumulation
  // --------------------------------------------------------------------------
  // Lower beats and the first beat of the highest antenna are always summed,
  // later beats of the highest antenna only for a late CPE
  reg late_reg;

  wire a_late = a_flags[FLAG_FIRST] ? a_decided & ~decision_early_reg : late_reg;
  wire a_summed = a_flags[FLAG_NONEMPTY] &
      (a_flags[FLAG_SINGLE] | a_flags[FLAG_LOWER] | a_flags[FLAG_FIRST] | late_reg);
  wire a_sum = a_take & a_summed;
  wire a_emit = a_take & (a_flags[FLAG_SINGLE] ? a_flags[FLAG_LAST] :
      (a_flags[FLAG_FIRST] & ~a_late) | (a_flags[FLAG_LAST] & a_late));
  wire a_linear = a_flags[FLAG_LINEAR];
  wire a_ml = a_flags[FLAG_ML];

  always @(posedge clk) begin
    if (!rst_n) late_reg <= 1'b0;
    else if (a_take & a_flags[FLAG_LAST]) late_reg <= 1'b0;
    else if (a_take & a_flags[FLAG_FIRST]) late_reg <= a_late;
  end

  reg              clear_reg;
  wire [ACC_W-1:0] acc_x_next;
  wire [ACC_W-1:0] acc_y_next;

  always @(posedge clk) begin
    if (!rst_n) begin
      clear_reg <= 1'b1;
    end else if (a_emit) begin
      clear_reg <= 1'b1;
    end else if (a_sum) begin
      clear_reg <= 1'b0;
    end
  end

  // The operands do not depend on the wait, which only enables the registers
  mrx_ls_acc #(
      .WIDTH (ACC_W),
      .TERM_W(TERM_W),
      .SIGNED(1)
  ) u_acc_x (
      .clk     (clk),
      .load    (a_sum | a_emit),
      .clear   (clear_reg),
      .add     (a_summed),
      .term    (a_term_x),
      .carry   (a_round_x),
      .sum_next(acc_x_next)
  );

  mrx_ls_acc #(
      .WIDTH (ACC_W),
      .TERM_W(TERM_W),
      .SIGNED(1)
  ) u_acc_y (
      .clk     (clk),
      .load    (a_sum | a_emit),
      .clear   (clear_reg),
      .add     (a_summed),
      .term    (a_term_y),
      .carry   (a_round_y),
      .sum_next(acc_y_next)
  );

  // --------------------------------------------------------------------------
  // Formed sums wait here, an ML symbol for its sums from mrx_ffit
  // --------------------------------------------------------------------------
  localparam integer EMIT_W = 2 + 2 * ACC_W;

  // Sums of a fitted symbol that find the queue empty go straight to the
  // normalization, which saves the queue's cycle on the path to mrx_eq
  wire               emit_valid;
  wire               emit_direct = a_emit & ~a_ml & ~emit_valid;
  wire               emit_push = a_emit & ~emit_direct;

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
      .s_data ({a_ml, a_linear, acc_x_next, acc_y_next}),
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
  reg                    n0_valid_reg;
  reg                    n0_zero_reg;
  reg signed [ACC_W-1:0] n0_x_reg;
  reg signed [ACC_W-1:0] n0_y_reg;

  always @(posedge clk) begin
    if (!rst_n) n0_valid_reg <= 1'b0;
    else n0_valid_reg <= emit_pop | emit_direct;
  end

  always @(posedge clk) begin
    if (emit_direct) begin
      n0_x_reg    <= acc_x_next;
      n0_y_reg    <= acc_y_next;
      n0_zero_reg <= a_linear;
    end else if (emit_pop) begin
      n0_x_reg    <= emit_sums[2*ACC_W-1:ACC_W];
      n0_y_reg    <= emit_sums[ACC_W-1:0];
      n0_zero_reg <= !emit_ml & emit_head[EMIT_W-2];
    end
  end

  // A negative X turns the pair by half a turn, so the CORDIC starts with X >= 0
  wire                    fold = n0_x_reg[ACC_W-1];
  wire signed [ACC_W-1:0] negated_x = -n0_x_reg;
  wire signed [ACC_W-1:0] negated_y = -n0_y_reg;
  wire        [ACC_W-1:0] magnitude_x = fold ? negated_x : n0_x_reg;
  wire        [ACC_W-1:0] magnitude_y = n0_y_reg[ACC_W-1] ? negated_y : n0_y_reg;
  wire        [      5:0] leading_zeros;
  wire                    magnitude_zero;

  mrx_lzc #(
      .WIDTH  (ACC_W),
      .COUNT_W(6)
  ) u_lzc (
      .value(magnitude_x | magnitude_y),
      .count(leading_zeros),
      .zero (magnitude_zero)
  );

  reg                    n1_valid_reg;
  reg                    n1_zero_reg;
  reg                    n1_fold_reg;
  reg                    n1_left_reg;
  reg        [      5:0] n1_shift_reg;
  reg signed [ACC_W-1:0] n1_x_reg;
  reg signed [ACC_W-1:0] n1_y_reg;

  wire       [      5:0] bit_length = ACC_W[5:0] - leading_zeros;

  always @(posedge clk) begin
    if (!rst_n) n1_valid_reg <= 1'b0;
    else n1_valid_reg <= n0_valid_reg;
  end

  always @(posedge clk) begin
    if (n0_valid_reg) begin
      n1_zero_reg  <= n0_zero_reg | magnitude_zero;
      n1_fold_reg  <= fold;
      n1_left_reg  <= (bit_length < NORM_W);
      n1_shift_reg <= (bit_length > NORM_W) ? bit_length - NORM_W : NORM_W - bit_length;
      n1_x_reg     <= magnitude_x;
      n1_y_reg     <= fold ? negated_y : n0_y_reg;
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

  wire [STAGES:0] valid_bus;
  wire [STAGES:0] zero_bus;
  wire [(STAGES+1)*DATA_W-1:0] x_bus;
  wire [(STAGES+1)*DATA_W-1:0] y_bus;
  wire [(STAGES+1)*DATA_W-1:0] u_bus;
  wire [(STAGES+1)*DATA_W-1:0] v_bus;
  wire [(STAGES+1)*Z_W-1:0] z_bus;

  reg n2_valid_reg;
  reg n2_zero_reg;
  reg [DATA_W-1:0] n2_x_reg;
  reg [DATA_W-1:0] n2_y_reg;
  reg [DATA_W-1:0] n2_u_reg;
  reg [Z_W-1:0] n2_z_reg;

  always @(posedge clk) begin
    if (!rst_n) n2_valid_reg <= 1'b0;
    else n2_valid_reg <= n1_valid_reg;
  end

  always @(posedge clk) begin
    if (n1_valid_reg) begin
      n2_zero_reg <= n1_zero_reg;
      n2_x_reg    <= {{(DATA_W - WIDTH - FRAC_W) {shifted_x[WIDTH-1]}}, shifted_x[WIDTH-1:0], {FRAC_W{1'b0}}};
      n2_y_reg    <= {{(DATA_W - WIDTH - FRAC_W) {shifted_y[WIDTH-1]}}, shifted_y[WIDTH-1:0], {FRAC_W{1'b0}}};
      n2_u_reg    <= n1_fold_reg ? START_MINUS : START_PLUS;
      n2_z_reg    <= n1_fold_reg ? HALF_TURN : {Z_W{1'b0}};
    end
  end

  assign valid_bus[0]      = n2_valid_reg;
  assign zero_bus[0]       = n2_zero_reg;
  assign x_bus[DATA_W-1:0] = n2_x_reg;
  assign y_bus[DATA_W-1:0] = n2_y_reg;
  assign u_bus[DATA_W-1:0] = n2_u_reg;
  assign v_bus[DATA_W-1:0] = {DATA_W{1'b0}};
  assign z_bus[Z_W-1:0]    = n2_z_reg;

  genvar stage;
  generate
    for (stage = 0; stage < STAGES; stage = stage + 1) begin : g_stage
      localparam [Z_W-1:0] ATAN = atan_turn(stage);

      wire signed [DATA_W-1:0] x_now = x_bus[stage*DATA_W+:DATA_W];
      wire signed [DATA_W-1:0] y_now = y_bus[stage*DATA_W+:DATA_W];
      wire signed [DATA_W-1:0] u_now = u_bus[stage*DATA_W+:DATA_W];
      wire signed [DATA_W-1:0] v_now = v_bus[stage*DATA_W+:DATA_W];
      wire [Z_W-1:0] z_now = z_bus[stage*Z_W+:Z_W];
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
        else valid_reg <= valid_bus[stage];
      end

      always @(posedge clk) begin
        if (valid_bus[stage]) begin
          zero_reg <= zero_bus[stage];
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

      assign valid_bus[stage+1]              = valid_reg;
      assign zero_bus[stage+1]               = zero_reg;
      assign x_bus[(stage+1)*DATA_W+:DATA_W] = x_reg;
      assign y_bus[(stage+1)*DATA_W+:DATA_W] = y_reg;
      assign u_bus[(stage+1)*DATA_W+:DATA_W] = u_reg;
      assign v_bus[(stage+1)*DATA_W+:DATA_W] = v_reg;
      assign z_bus[(stage+1)*Z_W+:Z_W]       = z_reg;
    end
  endgenerate

  // Rounding
  localparam [DATA_W-1:0] DATA_HALF = {{(DATA_W - FRAC_W) {1'b0}}, 1'b1, {(FRAC_W - 1) {1'b0}}};
  localparam [Z_W-1:0] Z_HALF = {{(Z_W - FRAC_W) {1'b0}}, 1'b1, {(FRAC_W - 1) {1'b0}}};

  /* verilator lint_off UNUSEDSIGNAL */
  // The vector's length is not needed, and the phasor stays within 16 bits
  wire [DATA_W-1:0] last_x = x_bus[STAGES*DATA_W+:DATA_W];
  wire [DATA_W-1:0] last_y = y_bus[STAGES*DATA_W+:DATA_W];
  wire [DATA_W-1:0] rounded_u = u_bus[STAGES*DATA_W+:DATA_W] + DATA_HALF;
  wire [DATA_W-1:0] rounded_v = v_bus[STAGES*DATA_W+:DATA_W] + DATA_HALF;
  wire [Z_W-1:0] rounded_z = z_bus[STAGES*Z_W+:Z_W] + Z_HALF;
  /* verilator lint_on UNUSEDSIGNAL */

  // An exact zero bypasses the rotation error
  wire phasor_valid = valid_bus[STAGES];
  wire phasor_zero = zero_bus[STAGES];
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
  assign busy = b0_valid_reg | p_valid_reg | t_valid_reg | wait_valid | decide2_valid_reg | decide3_valid_reg |
      emit_valid | ml_head_valid | n0_valid_reg | n1_valid_reg | (|valid_bus) |
      symbol_busy | sums_busy;

endmodule
