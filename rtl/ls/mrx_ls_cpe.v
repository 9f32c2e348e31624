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
  localparam integer CORDIC_STAGES = 16;
  localparam integer SYMBOL_DEPTH = 256;
  localparam integer OUT_DEPTH = 8;
  localparam signed [15:0] UNIT = 16'sd16384;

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
  wire [ 1:0] emit_ant = single ? last_ant : highest(rest_mask);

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

  wire b0_known = b0_valid_reg & head_valid;
  wire b0_summed = b0_known & ~b0_empty_reg & (single | (b0_ant_reg != last_ant));
  wire b0_emit = b0_known & b0_last_reg & (b0_ant_reg == emit_ant);
  assign retire = b0_known & b0_last_reg & (b0_ant_reg == last_ant);
  assign orphan_beat = b0_valid_reg & ~head_valid;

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

  // The eight fraction bits are dropped, which floors the term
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
  wire signed [ACC_W-1:0] acc_x_next = acc_x_base + (t_sum_reg ? term_x_wide : {ACC_W{1'b0}});
  wire signed [ACC_W-1:0] acc_y_next = acc_y_base + (t_sum_reg ? term_y_wide : {ACC_W{1'b0}});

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

  wire               emit_valid;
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
      .s_valid(t_emit_reg),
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
    else n0_valid_reg <= emit_pop;
  end

  always @(posedge clk) begin
    if (emit_pop) begin
      n0_x_reg    <= emit_sums[2*ACC_W-1:ACC_W];
      n0_y_reg    <= emit_sums[ACC_W-1:0];
      n0_zero_reg <= (!emit_ml & emit_head[EMIT_W-2]) | (emit_sums == {2 * ACC_W{1'b0}});
    end
  end

  wire [ACC_W-1:0] magnitude_x = n0_x_reg[ACC_W-1] ? -n0_x_reg : n0_x_reg;
  wire [ACC_W-1:0] magnitude_y = n0_y_reg[ACC_W-1] ? -n0_y_reg : n0_y_reg;
  wire [      5:0] leading_zeros;
  wire             magnitude_zero;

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
      n1_left_reg  <= (bit_length < NORM_W);
      n1_shift_reg <= (bit_length > NORM_W) ? bit_length - NORM_W : NORM_W - bit_length;
      n1_x_reg     <= n0_x_reg;
      n1_y_reg     <= n0_y_reg;
    end
  end

  // Small sums are scaled up as well, so the CORDIC always sees 14 significant bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [ACC_W-1:0] shifted_x = n1_left_reg ? n1_x_reg <<< n1_shift_reg : n1_x_reg >>> n1_shift_reg;
  wire signed [ACC_W-1:0] shifted_y = n1_left_reg ? n1_y_reg <<< n1_shift_reg : n1_y_reg >>> n1_shift_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  reg n2_valid_reg;
  reg n2_zero_reg;
  reg [15:0] n2_x_reg;
  reg [15:0] n2_y_reg;

  always @(posedge clk) begin
    if (!rst_n) n2_valid_reg <= 1'b0;
    else n2_valid_reg <= n1_valid_reg;
  end

  always @(posedge clk) begin
    if (n1_valid_reg) begin
      n2_zero_reg <= n1_zero_reg;
      n2_x_reg    <= shifted_x[15:0];
      n2_y_reg    <= shifted_y[15:0];
    end
  end

  // --------------------------------------------------------------------------
  // Angle and phasor
  // --------------------------------------------------------------------------
  // The magnitude of the vectoring pass and the residual angle of the rotation are not used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [15:0] vector_x;
  wire [15:0] vector_y;
  wire [15:0] residual_angle;
  /* verilator lint_on UNUSEDSIGNAL */
  wire        vector_valid;
  wire [15:0] vector_angle;
  wire        vector_zero;

  mrx_cordic #(
      .WIDTH  (16),
      .ANGLE_W(16),
      .STAGES (CORDIC_STAGES),
      .TAG_W  (1)
  ) u_vectoring (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (n2_valid_reg),
      .in_vectoring(1'b1),
      .in_x        (n2_x_reg),
      .in_y        (n2_y_reg),
      .in_angle    (16'd0),
      .in_tag      (n2_zero_reg),
      .out_valid   (vector_valid),
      .out_x       (vector_x),
      .out_y       (vector_y),
      .out_angle   (vector_angle),
      .out_tag     (vector_zero)
  );

  wire [15:0] cpe_angle_value = vector_zero ? 16'd0 : vector_angle;
  wire        phasor_valid;
  wire [15:0] phasor_x;
  wire [15:0] phasor_y;
  wire [16:0] phasor_tag;

  mrx_cordic #(
      .WIDTH  (16),
      .ANGLE_W(16),
      .STAGES (CORDIC_STAGES),
      .TAG_W  (17)
  ) u_rotation (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (vector_valid),
      .in_vectoring(1'b0),
      .in_x        (UNIT),
      .in_y        (16'd0),
      .in_angle    (-cpe_angle_value),
      .in_tag      ({vector_zero, cpe_angle_value}),
      .out_valid   (phasor_valid),
      .out_x       (phasor_x),
      .out_y       (phasor_y),
      .out_angle   (residual_angle),
      .out_tag     (phasor_tag)
  );

  // An exact zero bypasses the rotation error of the CORDIC
  wire [31:0] phasor_value = phasor_tag[16] ? {16'd0, UNIT} : {phasor_y, phasor_x};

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
      .s_data ({phasor_value, phasor_tag[15:0]}),
      .m_valid(cpe_valid),
      .m_ready(cpe_ready),
      .m_data ({cpe_phasor, cpe_angle}),
      .level  (out_level)
  );

  // --------------------------------------------------------------------------
  // Activity
  // --------------------------------------------------------------------------
  reg  [5:0] in_flight_reg;
  wire       cordic_enter = n2_valid_reg;
  wire       cordic_leave = phasor_valid;

  always @(posedge clk) begin
    if (!rst_n) in_flight_reg <= 6'd0;
    else in_flight_reg <= in_flight_reg + {5'd0, cordic_enter} - {5'd0, cordic_leave};
  end

  assign busy = b0_valid_reg | p_sum_reg | p_emit_reg | t_sum_reg | t_emit_reg | n0_valid_reg | emit_valid |
      ml_head_valid |
      n1_valid_reg | n2_valid_reg | (in_flight_reg != 6'd0) | symbol_busy | sums_busy;

endmodule
