// ============================================================================
// mrx_ffit_ml_pass.v : ML smoothing pass over one sub-bank
// ============================================================================

module mrx_ffit_ml_pass #(
    parameter integer LANES    = 2,
    parameter integer ADDR_W   = 10,
    parameter integer NUM_TAPS = 65
) (
    input  wire                   clk,
    input  wire                   rst_n,
    // job
    input  wire                   start,
    input  wire [         ADDR_W:0] num_words,
    input  wire [             11:0] first_sc,
    input  wire [              5:0] cluster_size,
    input  wire [              9:0] num_clusters,
    input  wire [            511:0] allocation,
    input  wire [              4:0] q,
    input  wire [              5:0] half,
    input  wire [16*NUM_TAPS-1:0] taps,
    input  wire [             15:0] recip_m,
    input  wire [             15:0] ramp,
    // sub-bank port, read data three cycles after a read
    output wire                   ram_req_valid,
    output wire                   ram_req_write,
    output wire [       ADDR_W-1:0] ram_req_addr,
    output wire [            159:0] ram_req_wdata,
    input  wire [            159:0] ram_rd_data,
    // result
    output wire                   busy,
    output reg                    done,
    output reg  [             47:0] residual
);

  localparam integer WORD_PERIOD = 4 / LANES;
  localparam integer DELAY = 80;
  localparam integer PAD_WORDS = DELAY / 4;
  localparam integer DELAY_CYCLES = DELAY / LANES;
  localparam integer READ_LATENCY = 3;
  localparam integer SLOTS = 5;
  localparam integer ENTRIES = 8;
  localparam integer RING = 64;
  localparam integer V_DELAY = DELAY_CYCLES + 8;
  localparam integer FLUSH_CYCLES = 24;
  localparam integer SC_W = 14;
  localparam integer ITEMS = LANES * 5;
  localparam integer LAST_PHASE = WORD_PERIOD - 1;
  localparam integer WRITE_PHASE = WORD_PERIOD / 2;

  // --------------------------------------------------------------------------
  // Job registers
  // --------------------------------------------------------------------------
  reg              running_reg;
  reg [  ADDR_W:0] num_words_reg;
  reg [       5:0] cluster_size_reg;
  reg [       9:0] num_clusters_reg;
  reg [       4:0] q_reg;
  reg [       6:0] half2_reg;
  reg [       6:0] q_multiple_reg    [0:SLOTS-1];
  reg [      15:0] recip_reg;
  reg [      15:0] ramp_reg;
  reg [SC_W-1:0] num_values_reg;
  integer          slot;
  integer          item;

  // K <= 2Q, so floor(K/Q) is 0, 1 or 2
  wire [5:0] q_wide = {1'b0, q};
  /* verilator lint_off UNUSEDSIGNAL */
  // The remainder is below Q, so its top bit is zero
  wire [5:0] phase_init = (half >= {q_wide[4:0], 1'b0}) ? half - {q_wide[4:0], 1'b0} :
      (half >= q_wide) ? half - q_wide : half;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [10:0] grid_init = (half >= {q_wide[4:0], 1'b0}) ? 11'd2 : (half >= q_wide) ? 11'd1 : 11'd0;

  always @(posedge clk) begin
    if (start) begin
      num_words_reg    <= num_words;
      cluster_size_reg <= cluster_size;
      num_clusters_reg <= num_clusters;
      q_reg            <= q;
      half2_reg        <= {half, 1'b0};
      for (slot = 0; slot < SLOTS; slot = slot + 1) q_multiple_reg[slot] <= q * slot[2:0];
      recip_reg        <= recip_m;
      ramp_reg         <= ramp;
      num_values_reg   <= {{(SC_W - ADDR_W - 3) {1'b0}}, num_words, 2'b00};
    end
  end

  function automatic [15:0] tap_at(input [6:0] index);
    begin
      tap_at = ({25'd0, index} < NUM_TAPS) ? taps[index*16+:16] : 16'd0;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Read schedule: a word every WORD_PERIOD cycles, write-backs in between
  // --------------------------------------------------------------------------
  reg  [       1:0] phase_reg;
  reg  [  ADDR_W:0] read_word_reg;
  reg               reading_reg;
  wire              read_slot = running_reg & reading_reg & (phase_reg == 2'd0);
  wire              read_real = read_slot & (read_word_reg < num_words_reg);
  wire              read_last = read_word_reg == num_words_reg + PAD_WORDS[ADDR_W:0] - 1'b1;
  wire              write_slot = running_reg & (phase_reg == WRITE_PHASE[1:0]);
  reg  [       5:0] flush_reg;
  reg               flushing_reg;
  reg  [SC_W-1:0] out_count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      running_reg   <= 1'b0;
      reading_reg   <= 1'b0;
      phase_reg     <= 2'd0;
      read_word_reg <= {(ADDR_W + 1) {1'b0}};
      flushing_reg  <= 1'b0;
      flush_reg     <= 6'd0;
      done          <= 1'b0;
    end else begin
      done <= 1'b0;
      if (start) begin
        running_reg   <= 1'b1;
        reading_reg   <= 1'b1;
        phase_reg     <= 2'd0;
        read_word_reg <= {(ADDR_W + 1) {1'b0}};
        flushing_reg  <= 1'b0;
        flush_reg     <= 6'd0;
      end else if (running_reg) begin
        phase_reg <= (phase_reg == LAST_PHASE[1:0]) ? 2'd0 : phase_reg + 2'd1;
        if (read_slot) begin
          read_word_reg <= read_word_reg + 1'b1;
          if (read_last) reading_reg <= 1'b0;
        end
        if (!flushing_reg && (out_count_reg == num_values_reg) && !reading_reg) flushing_reg <= 1'b1;
        if (flushing_reg) begin
          flush_reg <= flush_reg + 6'd1;
          if (flush_reg == FLUSH_CYCLES[5:0]) begin
            running_reg <= 1'b0;
            done        <= 1'b1;
          end
        end
      end
    end
  end

  assign busy = running_reg;

  // --------------------------------------------------------------------------
  // Arrival and unpacking
  // --------------------------------------------------------------------------
  reg [READ_LATENCY-1:0] arrive_valid_reg;
  reg [READ_LATENCY-1:0] arrive_pad_reg;
  reg [           159:0] word_reg;
  reg [             1:0] unpack_reg;
  reg                    feeding_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      arrive_valid_reg <= {READ_LATENCY{1'b0}};
      arrive_pad_reg   <= {READ_LATENCY{1'b0}};
      feeding_reg      <= 1'b0;
      unpack_reg       <= 2'd0;
    end else begin
      arrive_valid_reg <= {arrive_valid_reg[READ_LATENCY-2:0], read_slot};
      arrive_pad_reg   <= {arrive_pad_reg[READ_LATENCY-2:0], read_slot & !read_real};
      if (arrive_valid_reg[READ_LATENCY-1]) begin
        feeding_reg <= 1'b1;
        unpack_reg  <= 2'd0;
      end else if (feeding_reg) begin
        if (unpack_reg == LAST_PHASE[1:0]) feeding_reg <= 1'b0;
        unpack_reg <= unpack_reg + 2'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (arrive_valid_reg[READ_LATENCY-1])
      word_reg <= arrive_pad_reg[READ_LATENCY-1] ? 160'd0 : ram_rd_data;
  end

  // --------------------------------------------------------------------------
  // Feed stage: raw sums and allocation cursor of every lane
  // --------------------------------------------------------------------------
  reg                   f_valid_reg;
  reg        [40*LANES-1:0] f_raw_reg;
  reg signed [  SC_W:0] rel_reg       [0:LANES-1];
  reg        [       5:0] position_reg  [0:LANES-1];
  reg        [       9:0] cluster_reg   [0:LANES-1];
  reg        [SC_W-1:0] f_sc_reg      [0:LANES-1];
  integer                 lane;

  wire feed_now = feeding_reg;

  always @(posedge clk) begin
    if (!rst_n) f_valid_reg <= 1'b0;
    else f_valid_reg <= feed_now;
  end

  // Values 2u and 2u + 1 of the word with two lanes, value u with one
  wire [1:0] first_value = (LANES > 1) ? {unpack_reg[0], 1'b0} : unpack_reg;

  genvar g_feed;
  generate
    for (g_feed = 0; g_feed < LANES; g_feed = g_feed + 1) begin : g_feed_lane
      wire [1:0] value_index = first_value + g_feed[1:0];

      always @(posedge clk) begin
        if (feed_now) f_raw_reg[g_feed*40+:40] <= word_reg[value_index*40+:40];
      end
    end
  endgenerate

  // Lane cursors advance by LANES subcarriers per cycle, wrapping at S
  always @(posedge clk) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (start) begin
        rel_reg[lane]      <= $signed({{(SC_W - 1) {1'b0}}, lane[0]}) -
            $signed({{(SC_W - 11) {1'b0}}, first_sc});
        position_reg[lane] <= 6'd0;
        cluster_reg[lane]  <= 10'd0;
        f_sc_reg[lane]     <= lane[SC_W-1:0];
      end else if (f_valid_reg) begin
        f_sc_reg[lane] <= f_sc_reg[lane] + LANES[SC_W-1:0];
        if (rel_reg[lane] < 0) begin
          rel_reg[lane] <= rel_reg[lane] + $signed(LANES[SC_W:0]);
          if (rel_reg[lane] + $signed(LANES[SC_W:0]) >= 0) position_reg[lane] <= rel_reg[lane][5:0] + LANES[5:0];
        end else if (position_reg[lane] + LANES[5:0] >= cluster_size_reg) begin
          position_reg[lane] <= position_reg[lane] + LANES[5:0] - cluster_size_reg;
          cluster_reg[lane]  <= cluster_reg[lane] + 10'd1;
        end else begin
          position_reg[lane] <= position_reg[lane] + LANES[5:0];
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Averaging: v = sat16(rnd15(A * R_M)) on allocated subcarriers
  // --------------------------------------------------------------------------
  reg  [       LANES-1:0] a1_alloc_reg;
  reg  [       LANES-1:0] a2_alloc_reg;
  reg  [             1:0] a_valid_reg;
  wire [36*2*LANES+LANES*2-1:0] unused_average;
  reg                     v_valid_reg;
  reg  [    32*LANES-1:0] v_reg;
  reg  [       LANES-1:0] v_alloc_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      a_valid_reg <= 2'd0;
      v_valid_reg <= 1'b0;
    end else begin
      a_valid_reg <= {a_valid_reg[0], f_valid_reg};
      v_valid_reg <= a_valid_reg[1];
    end
  end

  function automatic [15:0] average(input signed [36:0] product);
    reg signed [37:0] shifted;
    begin
      shifted = ($signed({product[36], product}) + 38'sd16384) >>> 15;
      if (shifted > 38'sd32767) average = 16'h7fff;
      else if (shifted < -38'sd32768) average = 16'h8000;
      else average = shifted[15:0];
    end
  endfunction

  genvar g_lane;
  generate
    for (g_lane = 0; g_lane < LANES; g_lane = g_lane + 1) begin : g_average
      wire signed [36:0] product_i;
      wire signed [36:0] product_q;
      wire               in_range = (rel_reg[g_lane] >= 0) && (cluster_reg[g_lane] < num_clusters_reg) &&
          (f_sc_reg[g_lane] < num_values_reg);

      mrx_mul_split #(
          .A_W(20),
          .B_W(17)
      ) u_mul_i (
          .clk    (clk),
          .enable (f_valid_reg | a_valid_reg[0]),
          .a      (f_raw_reg[g_lane*40+:20]),
          .b      ({1'b0, recip_reg}),
          .product(product_i)
      );

      mrx_mul_split #(
          .A_W(20),
          .B_W(17)
      ) u_mul_q (
          .clk    (clk),
          .enable (f_valid_reg | a_valid_reg[0]),
          .a      (f_raw_reg[g_lane*40+20+:20]),
          .b      ({1'b0, recip_reg}),
          .product(product_q)
      );

      always @(posedge clk) begin
        if (f_valid_reg) a1_alloc_reg[g_lane] <= in_range & allocation[cluster_reg[g_lane][8:0]];
        a2_alloc_reg[g_lane] <= a1_alloc_reg[g_lane];
        if (a_valid_reg[1]) begin
          v_alloc_reg[g_lane] <= a2_alloc_reg[g_lane];
          v_reg[g_lane*32+:32] <= a2_alloc_reg[g_lane] ?
              {average(product_q), average(product_i)} : 32'd0;
        end
      end

      assign unused_average[g_lane*74+:74] = {product_i, product_q};
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Cursors: phase (sc + K) mod Q and newest grid point floor((sc + K)/Q)
  // --------------------------------------------------------------------------
  reg [4:0] in_phase_reg;
  reg [10:0] in_grid_reg;
  reg [4:0] out_phase_reg;
  reg [10:0] out_grid_reg;
  reg [SC_W-1:0] in_count_reg;
  reg out_valid_reg;
  reg [15:0] out_angle_reg;
  reg [SC_W-1:0] out_sc_reg;

  reg [4:0] in_lane_phase[0:LANES];
  reg [10:0] in_lane_grid[0:LANES];
  reg [4:0] out_lane_phase[0:LANES];
  reg [10:0] out_lane_grid[0:LANES];

  always @(*) begin
    in_lane_phase[0]  = in_phase_reg;
    in_lane_grid[0]   = in_grid_reg;
    out_lane_phase[0] = out_phase_reg;
    out_lane_grid[0]  = out_grid_reg;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (in_lane_phase[lane] + 5'd1 == q_reg) begin
        in_lane_phase[lane+1] = 5'd0;
        in_lane_grid[lane+1]  = in_lane_grid[lane] + 11'd1;
      end else begin
        in_lane_phase[lane+1] = in_lane_phase[lane] + 5'd1;
        in_lane_grid[lane+1]  = in_lane_grid[lane];
      end
      if (out_lane_phase[lane] + 5'd1 == q_reg) begin
        out_lane_phase[lane+1] = 5'd0;
        out_lane_grid[lane+1]  = out_lane_grid[lane] + 11'd1;
      end else begin
        out_lane_phase[lane+1] = out_lane_phase[lane] + 5'd1;
        out_lane_grid[lane+1]  = out_lane_grid[lane];
      end
    end
  end

  wire out_start = v_valid_reg && (in_count_reg == DELAY[SC_W-1:0] - LANES[SC_W-1:0]);

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
    end else if (start) begin
      out_valid_reg <= 1'b0;
    end else if (out_start) begin
      out_valid_reg <= 1'b1;
    end else if (out_valid_reg && (out_count_reg + LANES[SC_W-1:0] == num_values_reg)) begin
      out_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (start) begin
      in_phase_reg  <= phase_init[4:0];
      in_grid_reg   <= grid_init;
      in_count_reg  <= {SC_W{1'b0}};
      out_phase_reg <= phase_init[4:0];
      out_grid_reg  <= grid_init;
      out_count_reg <= {SC_W{1'b0}};
      out_angle_reg <= 16'd0;
      out_sc_reg    <= {SC_W{1'b0}};
    end else begin
      if (v_valid_reg) begin
        in_phase_reg <= in_lane_phase[LANES];
        in_grid_reg  <= in_lane_grid[LANES];
        in_count_reg <= in_count_reg + LANES[SC_W-1:0];
      end
      if (out_valid_reg) begin
        out_phase_reg <= out_lane_phase[LANES];
        out_grid_reg  <= out_lane_grid[LANES];
        out_count_reg <= out_count_reg + LANES[SC_W-1:0];
        out_angle_reg <= out_angle_reg + ramp_reg * LANES[15:0];
        out_sc_reg    <= out_sc_reg + LANES[SC_W-1:0];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Projection: products of every lane and slot
  // --------------------------------------------------------------------------

  reg                  p1_valid_reg;
  reg                  p2_valid_reg;
  reg                  p3_valid_reg;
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
    end else begin
      p1_valid_reg <= v_valid_reg;
      p2_valid_reg <= p1_valid_reg;
      p3_valid_reg <= p2_valid_reg;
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

      wire [6:0] tap_index = {2'd0, in_lane_phase[LANE]} + q_multiple_reg[SLOT];
      wire       use_tap = tap_index <= half2_reg;
      wire [5:0] grid = in_lane_grid[LANE][5:0] - SLOT[5:0];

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
        if (v_valid_reg) begin
          tap_reg     <= use_tap ? tap_at(tap_index) : 16'sd0;
          value_i_reg <= v_reg[LANE*32+:16];
          value_q_reg <= v_reg[LANE*32+16+:16];
          use_reg     <= use_tap;
          first_reg   <= tap_index == 7'd0;
          last_reg    <= tap_index == half2_reg;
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

  // A lane reaches every accumulator at most once
  always @(*) begin
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      route_i[entry]        = 32'sd0;
      route_q[entry]        = 32'sd0;
      route_touch[entry]    = 1'b0;
      route_restart[entry]  = 1'b0;
      route_complete[entry] = 1'b0;
      route_grid[entry]     = 6'd0;
      for (item = 0; item < ITEMS; item = item + 1) begin
        if (p3_use_reg[item] && (p3_grid_reg[item][2:0] == entry[2:0])) begin
          route_i[entry]        = route_i[entry] + {{7{p3_term_i_reg[item][24]}}, p3_term_i_reg[item]};
          route_q[entry]        = route_q[entry] + {{7{p3_term_q_reg[item][24]}}, p3_term_q_reg[item]};
          route_touch[entry]    = 1'b1;
          route_restart[entry]  = route_restart[entry] | p3_first_reg[item];
          route_complete[entry] = route_complete[entry] | p3_last_reg[item];
          route_grid[entry]     = p3_grid_reg[item];
        end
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

  // Accumulators restart on a grid point's first tap and close on its last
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
      next_i[entry] = (p4_restart_reg[entry] ? 32'sd0 : accumulator_i_reg[entry]) + p4_sum_i_reg[entry];
      next_q[entry] = (p4_restart_reg[entry] ? 32'sd0 : accumulator_q_reg[entry]) + p4_sum_q_reg[entry];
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
    if (start) begin
      for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
        accumulator_i_reg[entry] <= 32'sd0;
        accumulator_q_reg[entry] <= 32'sd0;
      end
    end else if (p4_valid_reg) begin
      for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
        if (p4_touch_reg[entry]) begin
          accumulator_i_reg[entry] <= next_i[entry];
          accumulator_q_reg[entry] <= next_q[entry];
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
  // Re-expansion: every lane sums up to five coefficients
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
      e1_valid_reg     <= out_valid_reg;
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

      wire [6:0] tap_index = {2'd0, out_lane_phase[LANE]} + q_multiple_reg[SLOT];
      wire       use_tap = tap_index <= half2_reg;
      wire [5:0] grid = out_lane_grid[LANE][5:0] - SLOT[5:0];

      reg [15:0] tap_reg;
      reg [35:0] coefficient_reg;
      reg        use_reg;
      reg [ 1:0] use_d_reg;
      wire signed [33:0] product_i;
      wire signed [33:0] product_q;

      // Operands hold while no output is valid
      always @(posedge clk) begin
        if (out_valid_reg) begin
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

  // Three-level sum of the five terms of a lane
  function automatic [29:0] widen(input signed [26:0] term);
    begin
      widen = {{3{term[26]}}, term};
    end
  endfunction

  reg signed [29:0] e5_pair_i_reg[0:LANES*3-1];
  reg signed [29:0] e5_pair_q_reg[0:LANES*3-1];
  reg signed [29:0] e6_pair_i_reg[0:LANES*2-1];
  reg signed [29:0] e6_pair_q_reg[0:LANES*2-1];
  reg signed [29:0] e7_sum_i_reg [0:LANES-1];
  reg signed [29:0] e7_sum_q_reg [0:LANES-1];

  always @(posedge clk) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      e5_pair_i_reg[lane*3]   <= widen(e4_term_i_reg[lane*SLOTS]) + widen(e4_term_i_reg[lane*SLOTS+1]);
      e5_pair_q_reg[lane*3]   <= widen(e4_term_q_reg[lane*SLOTS]) + widen(e4_term_q_reg[lane*SLOTS+1]);
      e5_pair_i_reg[lane*3+1] <= widen(e4_term_i_reg[lane*SLOTS+2]) + widen(e4_term_i_reg[lane*SLOTS+3]);
      e5_pair_q_reg[lane*3+1] <= widen(e4_term_q_reg[lane*SLOTS+2]) + widen(e4_term_q_reg[lane*SLOTS+3]);
      e5_pair_i_reg[lane*3+2] <= widen(e4_term_i_reg[lane*SLOTS+4]);
      e5_pair_q_reg[lane*3+2] <= widen(e4_term_q_reg[lane*SLOTS+4]);
      e6_pair_i_reg[lane*2]   <= e5_pair_i_reg[lane*3] + e5_pair_i_reg[lane*3+1];
      e6_pair_q_reg[lane*2]   <= e5_pair_q_reg[lane*3] + e5_pair_q_reg[lane*3+1];
      e6_pair_i_reg[lane*2+1] <= e5_pair_i_reg[lane*3+2];
      e6_pair_q_reg[lane*2+1] <= e5_pair_q_reg[lane*3+2];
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
  reg [32*LANES-1:0] e8_value_reg;
  always @(posedge clk) begin
    if (e_late_valid_reg[3]) begin
      for (lane = 0; lane < LANES; lane = lane + 1)
        e8_value_reg[lane*32+:32] <= {smoothed(e7_sum_q_reg[lane]), smoothed(e7_sum_i_reg[lane])};
    end
  end

  // e8 is valid eight cycles after the output cursor
  wire e8_valid = e_late_valid_reg[4];

  // --------------------------------------------------------------------------
  // Averaged input delayed to meet its smoothed value
  // --------------------------------------------------------------------------
  reg [33*LANES-1:0] v_line_reg[0:V_DELAY-1];
  integer stage;

  always @(posedge clk) begin
    if (running_reg) begin
      for (lane = 0; lane < LANES; lane = lane + 1)
        v_line_reg[0][lane*33+:33] <= {v_alloc_reg[lane], v_reg[lane*32+:32]};
      for (stage = 1; stage < V_DELAY; stage = stage + 1) v_line_reg[stage] <= v_line_reg[stage-1];
    end
  end

  // --------------------------------------------------------------------------
  // Derotation and write-back
  // --------------------------------------------------------------------------
  reg [15:0] angle_line_reg[0:7];
  reg [SC_W-1:0] sc_line_reg[0:11];
  reg [3:0] rotate_valid_reg;

  always @(posedge clk) begin
    angle_line_reg[0] <= out_angle_reg;
    sc_line_reg[0]    <= out_sc_reg;
    for (stage = 1; stage < 8; stage = stage + 1) angle_line_reg[stage] <= angle_line_reg[stage-1];
    for (stage = 1; stage < 12; stage = stage + 1) sc_line_reg[stage] <= sc_line_reg[stage-1];
  end

  always @(posedge clk) begin
    if (!rst_n) rotate_valid_reg <= 4'd0;
    else rotate_valid_reg <= {rotate_valid_reg[2:0], e8_valid};
  end

  wire [32*LANES-1:0] rotated;
  wire [ 4*LANES-1:0] lane_angles;

  generate
    for (g_lane = 0; g_lane < LANES; g_lane = g_lane + 1) begin : g_rotate
      wire [15:0] lane_angle = angle_line_reg[7] + ramp_reg * g_lane[15:0];

      assign lane_angles[g_lane*4+:4] = lane_angle[3:0];

      mrx_ffit_ml_rotate u_rotate (
          .clk        (clk),
          .enable     (e8_valid),
          .conjugate  (1'b1),
          .angle_index(lane_angle[15:4]),
          .data_in    (e8_value_reg[g_lane*32+:32]),
          .data_out   (rotated[g_lane*32+:32])
      );
    end
  endgenerate

  wire [SC_W-1:0] rotated_sc = sc_line_reg[11];
  reg [159:0] pack_reg;
  reg [159:0] pending_word_reg;
  reg [ADDR_W-1:0] pending_addr_reg;
  reg pending_reg;
  reg [159:0] pack_next;
  reg [1:0] field;
  reg word_complete;

  always @(*) begin
    pack_next = pack_reg;
    word_complete = 1'b0;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      field = rotated_sc[1:0] + lane[1:0];
      pack_next[field*40+:40] = {
        {4{rotated[lane*32+31]}}, rotated[lane*32+16+:16], {4{rotated[lane*32+15]}}, rotated[lane*32+:16]
      };
      if (field == 2'd3) word_complete = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_reg <= 1'b0;
    end else if (rotate_valid_reg[3] && word_complete) begin
      pending_reg <= 1'b1;
    end else if (write_slot) begin
      pending_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rotate_valid_reg[3]) pack_reg <= pack_next;
    if (rotate_valid_reg[3] && word_complete) begin
      pending_word_reg <= pack_next;
      pending_addr_reg <= rotated_sc[ADDR_W+1:2];
    end
  end

  assign ram_req_valid = read_real | (write_slot & pending_reg);
  assign ram_req_write = !read_real;
  assign ram_req_addr  = read_real ? read_word_reg[ADDR_W-1:0] : pending_addr_reg;
  assign ram_req_wdata = pending_word_reg;

  // --------------------------------------------------------------------------
  // Residual of the smoothing
  // --------------------------------------------------------------------------
  wire [33*LANES-1:0] v_late = v_line_reg[V_DELAY-1];
  reg signed [15:0] d_i_reg[0:LANES-1];
  reg signed [15:0] d_q_reg[0:LANES-1];
  reg [30:0] square_i_reg[0:LANES-1];
  reg [30:0] square_q_reg[0:LANES-1];
  reg [31:0] square_sum_reg[0:LANES-1];
  reg [32:0] lane_sum_reg;
  reg [3:0] r_valid_reg;
  reg [31:0] residual_low_reg;
  reg [15:0] residual_high_reg;
  reg residual_carry_reg;

  function automatic [15:0] difference(input [15:0] a, input [15:0] b);
    reg signed [16:0] full;
    begin
      full = $signed({a[15], a}) - $signed({b[15], b});
      if (full > 17'sd32767) difference = 16'h7fff;
      else if (full < -17'sd32768) difference = 16'h8000;
      else difference = full[15:0];
    end
  endfunction

  // A square of a 16-bit value fits 31 bits (the top bits are zero or sign)
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [30:0] square(input signed [15:0] value);
    reg signed [31:0] full;
    begin
      full   = value * value;
      square = full[30:0];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  wire [32:0] low_sum = {1'b0, residual_low_reg} + (r_valid_reg[3] ? {1'b0, lane_sum_reg[31:0]} : 33'd0);

  always @(posedge clk) begin
    if (!rst_n) r_valid_reg <= 4'd0;
    else r_valid_reg <= {r_valid_reg[2:0], e8_valid};
  end

  always @(posedge clk) begin
    if (e8_valid) begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        d_i_reg[lane] <= v_late[lane*33+32] ? difference(v_late[lane*33+:16], e8_value_reg[lane*32+:16]) : 16'sd0;
        d_q_reg[lane] <= v_late[lane*33+32] ? difference(v_late[lane*33+16+:16], e8_value_reg[lane*32+16+:16]) : 16'sd0;
      end
    end
    if (r_valid_reg[0]) begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        square_i_reg[lane] <= square(d_i_reg[lane]);
        square_q_reg[lane] <= square(d_q_reg[lane]);
      end
    end
    for (lane = 0; lane < LANES; lane = lane + 1)
      square_sum_reg[lane] <= {1'b0, square_i_reg[lane]} + {1'b0, square_q_reg[lane]};
    lane_sum_reg <= (LANES > 1) ? {1'b0, square_sum_reg[0]} + {1'b0, square_sum_reg[LANES-1]} :
        {1'b0, square_sum_reg[0]};
  end

  // Residual sum split at bit 32, the carry enters the high part a cycle later
  always @(posedge clk) begin
    if (start) begin
      residual_low_reg   <= 32'd0;
      residual_high_reg  <= 16'd0;
      residual_carry_reg <= 1'b0;
    end else begin
      residual_low_reg   <= low_sum[31:0];
      residual_carry_reg <= low_sum[32];
      residual_high_reg  <= residual_high_reg + {15'd0, residual_carry_reg} +
          {15'd0, r_valid_reg[3] & lane_sum_reg[32]};
    end
  end

  always @(posedge clk) begin
    if (flushing_reg && flush_reg == FLUSH_CYCLES[5:0]) residual <= {residual_high_reg, residual_low_reg};
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused = ^{unused_average, f_sc_reg[0], lane_angles, rotated_sc[SC_W-1:ADDR_W+2]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
