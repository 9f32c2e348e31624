// ============================================================================
// mrx_ffit_ml_filter.v : ML projection and re-expansion of a value stream
// ============================================================================

module mrx_ffit_ml_filter #(
    parameter integer LANES    = 2,
    parameter integer NUM_TAPS = 65,
    parameter integer SLOTS    = 7
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire [              6:0] half2,
    input  wire [      7*SLOTS-1:0] q_multiple,
    input  wire [16*NUM_TAPS-1:0] taps,
    // averaged values and their cursor: phase (sc + K) mod Q, newest grid point
    input  wire                   v_valid,
    input  wire                   v_first,
    input  wire [     32*LANES-1:0] v_value,
    input  wire [      5*LANES-1:0] in_phase,
    input  wire [      6*LANES-1:0] in_grid,
    // output cursor, DELAY values behind
    input  wire                   out_valid,
    input  wire [      5*LANES-1:0] out_phase,
    input  wire [      6*LANES-1:0] out_grid,
    // smoothed values, eight cycles after the output cursor
    output wire                   e8_valid,
    output reg  [     32*LANES-1:0] e8_value
);

  localparam integer ENTRIES = 8;
  localparam integer RING = 64;
  localparam integer ITEMS = LANES * SLOTS;

  integer lane;

  function automatic [15:0] tap_at(input [6:0] index);
    begin
      tap_at = ({25'd0, index} < NUM_TAPS) ? taps[index*16+:16] : 16'd0;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Projection: products of every lane and slot
  // --------------------------------------------------------------------------

  reg                  p1_valid_reg;
  reg                  p2_valid_reg;
  reg                  p3_valid_reg;
  reg [           3:0] first_line_reg;
  reg signed [   24:0] p3_term_i_reg [0:ITEMS-1];
  reg signed [   24:0] p3_term_q_reg [0:ITEMS-1];
  reg [     ITEMS-1:0] p3_use_reg;
  reg [     ITEMS-1:0] p3_first_reg;
  reg [     ITEMS-1:0] p3_last_reg;
  reg [           5:0] p3_grid_reg   [0:ITEMS-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      p1_valid_reg <= 1'b0;
      p2_valid_reg <= 1'b0;
      p3_valid_reg <= 1'b0;
      first_line_reg <= 4'd0;
    end else begin
      p1_valid_reg <= v_valid;
      p2_valid_reg <= p1_valid_reg;
      p3_valid_reg <= p2_valid_reg;
      first_line_reg <= {first_line_reg[2:0], v_valid & v_first};
    end
  end

  // Products rounded to eight fraction bits (the top bits are zero or sign)
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [24:0] round_projection(input signed [31:0] product);
    reg signed [32:0] shifted;
    begin
      shifted = ($signed({product[31], product}) + 33'sd64) >>> 7;
      round_projection = shifted[24:0];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Multiplier operands, observed by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [48*ITEMS-1:0] projection_operands;
  wire [52*ITEMS-1:0] expansion_operands;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar g_slot;
  generate
    for (g_slot = 0; g_slot < ITEMS; g_slot = g_slot + 1) begin : g_projection
      localparam integer LANE = g_slot / SLOTS;
      localparam integer SLOT = g_slot % SLOTS;

      wire [6:0] tap_index = {2'd0, in_phase[LANE*5+:5]} + q_multiple[SLOT*7+:7];
      wire       use_tap = tap_index <= half2;
      wire [5:0] grid = in_grid[LANE*6+:6] - SLOT[5:0];

      reg signed [15:0] tap_reg;
      reg signed [15:0] value_i_reg;
      reg signed [15:0] value_q_reg;
      reg               use_reg;
      reg               first_reg;
      reg               last_reg;
      reg        [ 5:0] grid_reg;
      reg signed [31:0] product_i_reg;
      reg signed [31:0] product_q_reg;
      reg               use_d_reg;
      reg               first_d_reg;
      reg               last_d_reg;
      reg        [ 5:0] grid_d_reg;

      // Operands hold while no value is valid
      always @(posedge clk) begin
        if (v_valid) begin
          tap_reg     <= use_tap ? tap_at(tap_index) : 16'sd0;
          value_i_reg <= v_value[LANE*32+:16];
          value_q_reg <= v_value[LANE*32+16+:16];
          use_reg     <= use_tap;
          first_reg   <= tap_index == 7'd0;
          last_reg    <= tap_index == half2;
          grid_reg    <= grid;
        end
      end

      assign projection_operands[g_slot*48+:48] = {tap_reg, value_i_reg, value_q_reg};

      always @(posedge clk) begin
        if (p1_valid_reg) begin
          product_i_reg <= tap_reg * value_i_reg;
          product_q_reg <= tap_reg * value_q_reg;
          use_d_reg     <= use_reg;
          first_d_reg   <= first_reg;
          last_d_reg    <= last_reg;
          grid_d_reg    <= grid_reg;
        end
      end

      always @(posedge clk) begin
        if (p2_valid_reg) begin
          p3_term_i_reg[g_slot] <= use_d_reg ? round_projection(product_i_reg) : 25'sd0;
          p3_term_q_reg[g_slot] <= use_d_reg ? round_projection(product_q_reg) : 25'sd0;
          p3_use_reg[g_slot]    <= use_d_reg;
          p3_first_reg[g_slot]  <= first_d_reg;
          p3_last_reg[g_slot]   <= last_d_reg;
          p3_grid_reg[g_slot]   <= grid_d_reg;
        end
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Projection: terms routed to the accumulator of their grid point
  // --------------------------------------------------------------------------
  reg                    p4_valid_reg;
  reg signed [     31:0] p4_sum_i_reg   [0:ENTRIES-1];
  reg signed [     31:0] p4_sum_q_reg   [0:ENTRIES-1];
  reg [     ENTRIES-1:0] p4_touch_reg;
  reg [     ENTRIES-1:0] p4_restart_reg;
  reg [     ENTRIES-1:0] p4_complete_reg;
  reg [            5:0] p4_grid_reg    [0:ENTRIES-1];

  reg signed [     31:0] route_i        [0:ENTRIES-1];
  reg signed [     31:0] route_q        [0:ENTRIES-1];
  reg [     ENTRIES-1:0] route_touch;
  reg [     ENTRIES-1:0] route_restart;
  reg [     ENTRIES-1:0] route_complete;
  reg [            5:0] route_grid     [0:ENTRIES-1];
  integer entry;

  // The slots of a lane lie on consecutive grid points, and the lanes of a
  // cycle span fewer grid points than there are accumulators, so a lane
  // reaches every accumulator at most once. Each lane's term is picked by an
  // AND-OR of its slots, and only the lanes are added.
  reg signed [24:0] lane_i;
  reg signed [24:0] lane_q;
  integer           slot;

  always @(*) begin
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      route_i[entry]        = 32'sd0;
      route_q[entry]        = 32'sd0;
      route_touch[entry]    = 1'b0;
      route_restart[entry]  = 1'b0;
      route_complete[entry] = 1'b0;
      route_grid[entry]     = 6'd0;
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        lane_i = 25'sd0;
        lane_q = 25'sd0;
        for (slot = 0; slot < SLOTS; slot = slot + 1) begin
          if (p3_use_reg[lane*SLOTS+slot] && (p3_grid_reg[lane*SLOTS+slot][2:0] == entry[2:0])) begin
            lane_i                = lane_i | p3_term_i_reg[lane*SLOTS+slot];
            lane_q                = lane_q | p3_term_q_reg[lane*SLOTS+slot];
            route_touch[entry]    = 1'b1;
            route_restart[entry]  = route_restart[entry] | p3_first_reg[lane*SLOTS+slot];
            route_complete[entry] = route_complete[entry] | p3_last_reg[lane*SLOTS+slot];
            route_grid[entry]     = route_grid[entry] | p3_grid_reg[lane*SLOTS+slot];
          end
        end
        route_i[entry] = route_i[entry] + {{7{lane_i[24]}}, lane_i};
        route_q[entry] = route_q[entry] + {{7{lane_q[24]}}, lane_q};
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) p4_valid_reg <= 1'b0;
    else p4_valid_reg <= p3_valid_reg;
  end

  always @(posedge clk) begin
    if (p3_valid_reg) begin
      for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
        p4_sum_i_reg[entry] <= route_i[entry];
        p4_sum_q_reg[entry] <= route_q[entry];
        p4_grid_reg[entry]  <= route_grid[entry];
      end
      p4_touch_reg    <= route_touch;
      p4_restart_reg  <= route_restart;
      p4_complete_reg <= route_complete;
    end
  end

  // Accumulators restart on a grid point's first tap and close on its last.
  // A job's first value clears them all, because the grid points left of
  // subcarrier 0 never see their first tap.
  wire p4_first = first_line_reg[3];

  reg signed [31:0] accumulator_i_reg[0:ENTRIES-1];
  reg signed [31:0] accumulator_q_reg[0:ENTRIES-1];
  reg signed [31:0] next_i           [0:ENTRIES-1];
  reg signed [31:0] next_q           [0:ENTRIES-1];
  reg signed [31:0] final_i;
  reg signed [31:0] final_q;
  reg        [ 5:0] final_grid;
  reg               p5_valid_reg;
  reg signed [31:0] p5_final_i_reg;
  reg signed [31:0] p5_final_q_reg;
  reg        [ 5:0] p5_grid_reg;

  always @(*) begin
    final_i    = 32'sd0;
    final_q    = 32'sd0;
    final_grid = 6'd0;
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      next_i[entry] = (p4_restart_reg[entry] | p4_first ? 32'sd0 : accumulator_i_reg[entry]) + p4_sum_i_reg[entry];
      next_q[entry] = (p4_restart_reg[entry] | p4_first ? 32'sd0 : accumulator_q_reg[entry]) + p4_sum_q_reg[entry];
      if (p4_complete_reg[entry]) begin
        final_i    = next_i[entry];
        final_q    = next_q[entry];
        final_grid = p4_grid_reg[entry];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) p5_valid_reg <= 1'b0;
    else p5_valid_reg <= p4_valid_reg & (|p4_complete_reg);
  end

  always @(posedge clk) begin
    if (p4_valid_reg) begin
      for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
        if (p4_touch_reg[entry]) begin
          accumulator_i_reg[entry] <= next_i[entry];
          accumulator_q_reg[entry] <= next_q[entry];
        end else if (p4_first) begin
          accumulator_i_reg[entry] <= 32'sd0;
          accumulator_q_reg[entry] <= 32'sd0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (p4_valid_reg && (|p4_complete_reg)) begin
      p5_final_i_reg <= final_i;
      p5_final_q_reg <= final_q;
      p5_grid_reg    <= final_grid;
    end
  end

  // Coefficient ring, c = sat18(rnd8(P))
  reg [35:0] ring_reg[0:RING-1];

  function automatic [17:0] coefficient(input signed [31:0] sum);
    reg signed [32:0] shifted;
    begin
      shifted = ($signed({sum[31], sum}) + 33'sd128) >>> 8;
      if (shifted > 33'sd131071) coefficient = 18'h1ffff;
      else if (shifted < -33'sd131072) coefficient = 18'h20000;
      else coefficient = shifted[17:0];
    end
  endfunction

  always @(posedge clk) begin
    if (p5_valid_reg) ring_reg[p5_grid_reg] <= {coefficient(p5_final_q_reg), coefficient(p5_final_i_reg)};
  end

  // --------------------------------------------------------------------------
  // Re-expansion: every lane sums up to SLOTS coefficients
  // --------------------------------------------------------------------------
  reg        e1_valid_reg;
  reg [ 1:0] e_valid_reg;
  reg [ 4:0] e_late_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      e1_valid_reg     <= 1'b0;
      e_valid_reg      <= 2'd0;
      e_late_valid_reg <= 5'd0;
    end else begin
      e1_valid_reg     <= out_valid;
      e_valid_reg      <= {e_valid_reg[0], e1_valid_reg};
      e_late_valid_reg <= {e_late_valid_reg[3:0], e_valid_reg[1]};
    end
  end

  // Products rounded to eight fraction bits (the top bits are zero or sign)
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [26:0] round_expansion(input signed [33:0] product);
    reg signed [34:0] shifted;
    begin
      shifted = ($signed({product[33], product}) + 35'sd64) >>> 7;
      round_expansion = shifted[26:0];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  reg signed [26:0] e4_term_i_reg[0:ITEMS-1];
  reg signed [26:0] e4_term_q_reg[0:ITEMS-1];

  generate
    for (g_slot = 0; g_slot < ITEMS; g_slot = g_slot + 1) begin : g_expansion
      localparam integer LANE = g_slot / SLOTS;
      localparam integer SLOT = g_slot % SLOTS;

      wire [6:0] tap_index = {2'd0, out_phase[LANE*5+:5]} + q_multiple[SLOT*7+:7];
      wire       use_tap = tap_index <= half2;
      wire [5:0] grid = out_grid[LANE*6+:6] - SLOT[5:0];

      reg [15:0] tap_reg;
      reg [35:0] coefficient_reg;
      reg        use_reg;
      reg [ 1:0] use_d_reg;
      wire signed [33:0] product_i;
      wire signed [33:0] product_q;

      // Operands hold while no output is valid
      always @(posedge clk) begin
        if (out_valid) begin
          tap_reg         <= use_tap ? tap_at(tap_index) : 16'd0;
          coefficient_reg <= use_tap ? ring_reg[grid] : 36'd0;
          use_reg         <= use_tap;
        end
      end

      assign expansion_operands[g_slot*52+:52] = {tap_reg, coefficient_reg};

      always @(posedge clk) begin
        use_d_reg <= {use_d_reg[0], use_reg};
      end

      mrx_mul_split #(
          .A_W(18),
          .B_W(16)
      ) u_mul_i (
          .clk    (clk),
          .enable (e1_valid_reg | e_valid_reg[0]),
          .a      (coefficient_reg[17:0]),
          .b      (tap_reg),
          .product(product_i)
      );

      mrx_mul_split #(
          .A_W(18),
          .B_W(16)
      ) u_mul_q (
          .clk    (clk),
          .enable (e1_valid_reg | e_valid_reg[0]),
          .a      (coefficient_reg[35:18]),
          .b      (tap_reg),
          .product(product_q)
      );

      always @(posedge clk) begin
        e4_term_i_reg[g_slot] <= use_d_reg[1] ? round_expansion(product_i) : 27'sd0;
        e4_term_q_reg[g_slot] <= use_d_reg[1] ? round_expansion(product_q) : 27'sd0;
      end
    end
  endgenerate

  // Three-level sum of the seven terms of a lane
  function automatic [29:0] widen(input signed [26:0] term);
    begin
      widen = {{3{term[26]}}, term};
    end
  endfunction

  reg signed [29:0] e5_pair_i_reg[0:LANES*4-1];
  reg signed [29:0] e5_pair_q_reg[0:LANES*4-1];
  reg signed [29:0] e6_pair_i_reg[0:LANES*2-1];
  reg signed [29:0] e6_pair_q_reg[0:LANES*2-1];
  reg signed [29:0] e7_sum_i_reg [0:LANES-1];
  reg signed [29:0] e7_sum_q_reg [0:LANES-1];

  always @(posedge clk) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      e5_pair_i_reg[lane*4]   <= widen(e4_term_i_reg[lane*SLOTS]) + widen(e4_term_i_reg[lane*SLOTS+1]);
      e5_pair_q_reg[lane*4]   <= widen(e4_term_q_reg[lane*SLOTS]) + widen(e4_term_q_reg[lane*SLOTS+1]);
      e5_pair_i_reg[lane*4+1] <= widen(e4_term_i_reg[lane*SLOTS+2]) + widen(e4_term_i_reg[lane*SLOTS+3]);
      e5_pair_q_reg[lane*4+1] <= widen(e4_term_q_reg[lane*SLOTS+2]) + widen(e4_term_q_reg[lane*SLOTS+3]);
      e5_pair_i_reg[lane*4+2] <= widen(e4_term_i_reg[lane*SLOTS+4]) + widen(e4_term_i_reg[lane*SLOTS+5]);
      e5_pair_q_reg[lane*4+2] <= widen(e4_term_q_reg[lane*SLOTS+4]) + widen(e4_term_q_reg[lane*SLOTS+5]);
      e5_pair_i_reg[lane*4+3] <= widen(e4_term_i_reg[lane*SLOTS+6]);
      e5_pair_q_reg[lane*4+3] <= widen(e4_term_q_reg[lane*SLOTS+6]);
      e6_pair_i_reg[lane*2]   <= e5_pair_i_reg[lane*4] + e5_pair_i_reg[lane*4+1];
      e6_pair_q_reg[lane*2]   <= e5_pair_q_reg[lane*4] + e5_pair_q_reg[lane*4+1];
      e6_pair_i_reg[lane*2+1] <= e5_pair_i_reg[lane*4+2] + e5_pair_i_reg[lane*4+3];
      e6_pair_q_reg[lane*2+1] <= e5_pair_q_reg[lane*4+2] + e5_pair_q_reg[lane*4+3];
      e7_sum_i_reg[lane]      <= e6_pair_i_reg[lane*2] + e6_pair_i_reg[lane*2+1];
      e7_sum_q_reg[lane]      <= e6_pair_q_reg[lane*2] + e6_pair_q_reg[lane*2+1];
    end
  end

  function automatic [15:0] smoothed(input signed [29:0] sum);
    reg signed [30:0] shifted;
    begin
      shifted = ($signed({sum[29], sum}) + 31'sd128) >>> 8;
      if (shifted > 31'sd32767) smoothed = 16'h7fff;
      else if (shifted < -31'sd32768) smoothed = 16'h8000;
      else smoothed = shifted[15:0];
    end
  endfunction

  // Held between outputs, so the derotation and residual operands hold as well
  always @(posedge clk) begin
    if (e_late_valid_reg[3]) begin
      for (lane = 0; lane < LANES; lane = lane + 1)
        e8_value[lane*32+:32] <= {smoothed(e7_sum_q_reg[lane]), smoothed(e7_sum_i_reg[lane])};
    end
  end

  // e8 is valid eight cycles after the output cursor
  assign e8_valid = e_late_valid_reg[4];

endmodule
