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
    input  wire [35:0] ml_x,
    input  wire [35:0] ml_y,
    // CPE to mrx_eq
    output wire        cpe_valid,
    input  wire        cpe_ready,
    output wire [15:0] cpe_angle,
    output wire [31:0] cpe_phasor,
    output wire        busy,
    output wire        orphan_beat,
    output wire        queue_overflow
);

  localparam integer ACC_W = 36;
  localparam integer TERM_W = 25;
  localparam integer TERM_SHIFT = 8;
  localparam [5:0] NORM_W = 6'd14;
  localparam integer STAGES = 16;
  localparam integer SYMBOL_DEPTH = 256;
  localparam integer OUT_DEPTH = 8;

  // --------------------------------------------------------------------------
  // Symbol queue
  // --------------------------------------------------------------------------
  localparam integer ENTRY_W = 6;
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
      .s_data ({symbol_ml, symbol_linear, symbol_mask}),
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

  wire [ 3:0] head_mask = head_data[3:0];
  wire        head_linear = head_data[4];
  wire        head_ml = head_data[5];
  wire [ 1:0] last_ant = highest(head_mask);
  wire [ 3:0] rest_mask = head_mask & ~(4'd1 << last_ant);
  wire        single = (rest_mask == 4'd0);

  // --------------------------------------------------------------------------
  // Beat decode
  // --------------------------------------------------------------------------
  reg         b0_valid_reg;
  reg  [ 1:0] b0_ant_reg;
  reg  [31:0] b0_fit_reg;
  reg  [31:0] b0_raw_reg;
  reg         b0_last_reg;
  reg         b0_empty_reg;

  always @(posedge clk) begin
    if (!rst_n) b0_valid_reg <= 1'b0;
    else b0_valid_reg <= beat_valid;
  end

  always @(posedge clk) begin
    if (beat_valid) begin
      b0_ant_reg   <= beat_ant;
      b0_fit_reg   <= beat_fit;
      b0_raw_reg   <= beat_raw;
      b0_last_reg  <= beat_last | beat_empty;
      b0_empty_reg <= beat_empty;
    end
  end

  // The highest antenna adds only its first beat, and that beat emits the
  // sums unless the antenna is the only one
  reg  highest_open_reg;

  wire b0_known = b0_valid_reg & head_valid;
  wire b0_highest = b0_known & (b0_ant_reg == last_ant);
  wire b0_first = b0_highest & ~highest_open_reg;
  wire b0_summed = b0_known & ~b0_empty_reg & (single | (b0_ant_reg != last_ant) | ~highest_open_reg);
  wire b0_emit = single ? b0_highest & b0_last_reg : b0_first;
  assign retire = b0_highest & b0_last_reg;
  assign orphan_beat = b0_valid_reg & ~head_valid;

  always @(posedge clk) begin
    if (!rst_n) highest_open_reg <= 1'b0;
    else if (retire) highest_open_reg <= 1'b0;
    else if (b0_highest) highest_open_reg <= 1'b1;
  end

  // --------------------------------------------------------------------------
  // Products and terms
  // --------------------------------------------------------------------------
  wire signed [15:0] raw_i = b0_raw_reg[15:0];
  wire signed [15:0] raw_q = b0_raw_reg[31:16];
  wire signed [15:0] fit_i = b0_fit_reg[15:0];
  wire signed [15:0] fit_q = b0_fit_reg[31:16];

  reg                p_sum_reg;
  reg                p_emit_reg;
  reg                p_linear_reg;
  reg                p_ml_reg;
  reg signed  [31:0] product_ii_reg;
  reg signed  [31:0] product_qq_reg;
  reg signed  [31:0] product_qi_reg;
  reg signed  [31:0] product_iq_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      p_sum_reg  <= 1'b0;
      p_emit_reg <= 1'b0;
    end else begin
      p_sum_reg  <= b0_summed;
      p_emit_reg <= b0_emit;
    end
  end

  always @(posedge clk) begin
    product_ii_reg <= raw_i * fit_i;
    product_qq_reg <= raw_q * fit_q;
    product_qi_reg <= raw_q * fit_i;
    product_iq_reg <= raw_i * fit_q;
    p_linear_reg   <= head_linear;
    p_ml_reg       <= head_ml;
  end

  reg t_sum_reg;
  reg t_emit_reg;
  reg t_linear_reg;
  reg t_ml_reg;
  reg signed [TERM_W-1:0] term_x_reg;
  reg signed [TERM_W-1:0] term_y_reg;
  reg round_x_reg;
  reg round_y_reg;

  // Bit 7 rounds the term, the fraction bits below it are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [32:0] full_x = {product_ii_reg[31], product_ii_reg} + {product_qq_reg[31], product_qq_reg};
  wire signed [32:0] full_y = {product_qi_reg[31], product_qi_reg} - {product_iq_reg[31], product_iq_reg};
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (!rst_n) begin
      t_sum_reg  <= 1'b0;
      t_emit_reg <= 1'b0;
    end else begin
      t_sum_reg  <= p_sum_reg;
      t_emit_reg <= p_emit_reg;
    end
  end

  always @(posedge clk) begin
    term_x_reg   <= full_x[32:TERM_SHIFT];
    term_y_reg   <= full_y[32:TERM_SHIFT];
    round_x_reg  <= full_x[TERM_SHIFT-1];
    round_y_reg  <= full_y[TERM_SHIFT-1];
    t_linear_reg <= p_linear_reg;
    t_ml_reg     <= p_ml_reg;
  end

  // --------------------------------------------------------------------------
  // Accumulation
  // --------------------------------------------------------------------------
  reg                     clear_reg;
  reg signed  [ACC_W-1:0] acc_x_reg;
  reg signed  [ACC_W-1:0] acc_y_reg;

  wire signed [ACC_W-1:0] acc_x_base = clear_reg ? {ACC_W{1'b0}} : acc_x_reg;
  wire signed [ACC_W-1:0] acc_y_base = clear_reg ? {ACC_W{1'b0}} : acc_y_reg;
  wire signed [ACC_W-1:0] term_x_wide = {{(ACC_W - TERM_W) {term_x_reg[TERM_W-1]}}, term_x_reg};
  wire signed [ACC_W-1:0] term_y_wide = {{(ACC_W - TERM_W) {term_y_reg[TERM_W-1]}}, term_y_reg};
  wire signed [ACC_W-1:0] add_x = t_sum_reg ? term_x_wide : {ACC_W{1'b0}};
  wire signed [ACC_W-1:0] add_y = t_sum_reg ? term_y_wide : {ACC_W{1'b0}};
  wire        [ACC_W-1:0] carry_x = {{(ACC_W - 1) {1'b0}}, t_sum_reg & round_x_reg};
  wire        [ACC_W-1:0] carry_y = {{(ACC_W - 1) {1'b0}}, t_sum_reg & round_y_reg};

  // (v + 128) >> 8 is (v >> 8) plus bit 7 of v, which enters as the carry-in
  wire signed [ACC_W-1:0] acc_x_next = acc_x_base + add_x + carry_x;
  wire signed [ACC_W-1:0] acc_y_next = acc_y_base + add_y + carry_y;

  always @(posedge clk) begin
    if (!rst_n) begin
      clear_reg <= 1'b1;
    end else if (t_emit_reg) begin
      clear_reg <= 1'b1;
    end else if (t_sum_reg) begin
      clear_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (t_sum_reg | t_emit_reg) begin
      acc_x_reg <= acc_x_next;
      acc_y_reg <= acc_y_next;
    end
  end

  // --------------------------------------------------------------------------
  // Formed sums wait here, an ML symbol for its sums from mrx_ffit
  // --------------------------------------------------------------------------
  localparam integer EMIT_W = 2 + 2 * ACC_W;

  // Sums of a fitted symbol that find the queue empty go straight to the
  // normalization, which saves the queue's cycle on the path to mrx_eq
  wire               emit_valid;
  wire               emit_direct = t_emit_reg & ~t_ml_reg & ~emit_valid;
  wire               emit_push = t_emit_reg & ~emit_direct;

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
      .s_data ({t_ml_reg, t_linear_reg, acc_x_next, acc_y_next}),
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
      n0_zero_reg <= t_linear_reg;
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

  wire       [      5:0] bit_length = 6'd36 - leading_zeros;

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
  assign busy = b0_valid_reg | p_sum_reg | p_emit_reg | t_sum_reg | t_emit_reg | emit_valid | ml_head_valid |
      n0_valid_reg | n1_valid_reg | (|valid_bus) | symbol_busy | sums_busy;

endmodule
