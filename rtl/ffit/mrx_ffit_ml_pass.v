// ============================================================================
// mrx_ffit_ml_pass.v : ML smoothing pass over one sub-bank
// ============================================================================

module mrx_ffit_ml_pass #(
    parameter integer LANES    = 2,
    parameter integer ADDR_W   = 10,
    parameter integer NUM_TAPS = 65,
    parameter integer WORD_W   = 152
) (
    input  wire                   clk,
    input  wire                   rst_n,
    // job, taken while ready
    input  wire                   start,
    input  wire                   start_tag,
    output wire                   ready,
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
    // sub-bank port, read data three cycles after a granted read
    output wire                   ram_req_valid,
    output wire                   ram_req_tag,
    output wire                   ram_req_write,
    output wire [       ADDR_W-1:0] ram_req_addr,
    output wire [       WORD_W-1:0] ram_req_wdata,
    input  wire                   ram_req_grant,
    input  wire [       WORD_W-1:0] ram_rd_data,
    // result
    output wire                   busy,
    output reg                    done,
    output reg                    done_tag,
    output wire [             47:0] residual,
    output wire                   overflow
);

  localparam integer WORD_PERIOD = 4 / LANES;
  localparam integer DELAY = 80;
  localparam integer PAD_WORDS = DELAY / 4;
  localparam integer DELAY_ITEMS = DELAY / LANES;
  localparam integer READ_LATENCY = 3;
  localparam integer LATE_STAGES = 8;
  localparam integer SC_W = 14;
  localparam integer LAST_PHASE = WORD_PERIOD - 1;
  localparam integer WRITE_DEPTH = 16;
  localparam integer VALUE_W = WORD_W / 4;
  localparam integer PART_W = VALUE_W / 2;
  localparam integer SLOTS = 7;

  // --------------------------------------------------------------------------
  // Job registers
  // --------------------------------------------------------------------------
  reg [  ADDR_W:0] num_words_reg;
  reg [       5:0] cluster_size_reg;
  reg [       9:0] num_clusters_reg;
  reg [       4:0] q_reg;
  reg [       6:0] half2_reg;
  reg [       6:0] q_multiple_reg    [0:SLOTS-1];
  reg [      15:0] recip_reg;
  reg [      15:0] ramp_reg;
  reg [SC_W-1:0] num_values_reg;
  reg [      11:0] first_sc_reg;
  reg [       4:0] phase_init_reg;
  reg [      10:0] grid_init_reg;
  integer          slot;

  // K <= 3Q, so floor(K/Q) is 0 to 3
  wire [6:0] q_wide = {2'd0, q};
  wire [6:0] q_double = {1'b0, q, 1'b0};
  wire [6:0] q_triple = q_wide + q_double;
  wire [6:0] half_wide = {1'b0, half};
  /* verilator lint_off UNUSEDSIGNAL */
  // The remainder is below Q, so its top bits are zero
  wire [6:0] phase_init = (half_wide >= q_triple) ? half_wide - q_triple :
      (half_wide >= q_double) ? half_wide - q_double : (half_wide >= q_wide) ? half_wide - q_wide : half_wide;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [10:0] grid_init = (half_wide >= q_triple) ? 11'd3 : (half_wide >= q_double) ? 11'd2 :
      (half_wide >= q_wide) ? 11'd1 : 11'd0;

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
      first_sc_reg     <= first_sc;
      phase_init_reg   <= phase_init[4:0];
      grid_init_reg    <= grid_init;
    end
  end


  // --------------------------------------------------------------------------
  // Read schedule: write-backs first, reads at most one per WORD_PERIOD
  // --------------------------------------------------------------------------
  // The port is shared with accumulation into the other bank, which always
  // wins. A lost cycle only delays the stream, because every later stage
  // advances with the values that arrive and the output cursor moves in step
  // with the input. Reads past the first PAD_WORDS of a job each bring one
  // write-back word, and they are issued only while the write queue has room
  // for every word still owed, so the queue never overflows.
  //
  // The next job may start once the last pad word is issued. Its values then
  // follow the pad, which keeps the two jobs apart by more than the filter
  // span, while the previous job's last outputs and write-backs complete.
  reg  [  ADDR_W:0] read_word_reg;
  reg               reading_reg;
  reg               read_tag_reg;
  reg  [       1:0] spacing_reg;
  reg  [       5:0] owed_reg;
  reg  [SC_W-1:0] out_count_reg;
  wire              write_valid;
  wire [       4:0] write_level;
  wire              read_priming = read_word_reg < PAD_WORDS[ADDR_W:0];
  wire              read_credit = read_priming | (owed_reg + {1'b0, write_level} < WRITE_DEPTH[5:0]);
  wire              read_want = reading_reg & (spacing_reg == 2'd0) & read_credit;
  wire              read_real = read_word_reg < num_words_reg;
  wire              read_last = read_word_reg == num_words_reg + PAD_WORDS[ADDR_W:0] - 1'b1;
  wire              write_issue = write_valid & ram_req_grant;
  wire              read_issue = read_want & (!read_real | (!write_valid & ram_req_grant));
  wire              push_word;

  always @(posedge clk) begin
    if (!rst_n) begin
      reading_reg   <= 1'b0;
      read_tag_reg  <= 1'b0;
      spacing_reg   <= 2'd0;
      owed_reg      <= 6'd0;
      read_word_reg <= {(ADDR_W + 1) {1'b0}};
    end else begin
      if (start) begin
        reading_reg   <= 1'b1;
        read_tag_reg  <= start_tag;
        read_word_reg <= {(ADDR_W + 1) {1'b0}};
      end else if (read_issue) begin
        read_word_reg <= read_word_reg + 1'b1;
        if (read_last) reading_reg <= 1'b0;
      end

      if (read_issue) spacing_reg <= LAST_PHASE[1:0];
      else if (spacing_reg != 2'd0) spacing_reg <= spacing_reg - 2'd1;

      owed_reg <= owed_reg + {5'd0, read_issue & !read_priming} - {5'd0, push_word};
    end
  end

  assign ready = !reading_reg;

  // --------------------------------------------------------------------------
  // Arrival and unpacking
  // --------------------------------------------------------------------------
  reg [READ_LATENCY-1:0] arrive_valid_reg;
  reg [READ_LATENCY-1:0] arrive_pad_reg;
  reg [READ_LATENCY-1:0] arrive_first_reg;
  reg [READ_LATENCY-1:0] arrive_tag_reg;
  reg [      WORD_W-1:0] word_reg;
  reg                    word_first_reg;
  reg                    word_tag_reg;
  reg [             1:0] unpack_reg;
  reg                    feeding_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      arrive_valid_reg <= {READ_LATENCY{1'b0}};
      arrive_pad_reg   <= {READ_LATENCY{1'b0}};
      arrive_first_reg <= {READ_LATENCY{1'b0}};
      feeding_reg      <= 1'b0;
      unpack_reg       <= 2'd0;
    end else begin
      arrive_valid_reg <= {arrive_valid_reg[READ_LATENCY-2:0], read_issue};
      arrive_pad_reg   <= {arrive_pad_reg[READ_LATENCY-2:0], read_issue & !read_real};
      arrive_first_reg <= {arrive_first_reg[READ_LATENCY-2:0], read_issue & (read_word_reg == {(ADDR_W + 1) {1'b0}})};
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
    arrive_tag_reg <= {arrive_tag_reg[READ_LATENCY-2:0], read_tag_reg};
    if (arrive_valid_reg[READ_LATENCY-1]) begin
      word_reg       <= arrive_pad_reg[READ_LATENCY-1] ? {WORD_W{1'b0}} : ram_rd_data;
      word_first_reg <= arrive_first_reg[READ_LATENCY-1];
      word_tag_reg   <= arrive_tag_reg[READ_LATENCY-1];
    end
  end

  // --------------------------------------------------------------------------
  // Feed stage: raw sums and allocation cursor of every lane
  // --------------------------------------------------------------------------
  reg                   f_valid_reg;
  reg                   f_first_reg;
  reg                   f_tag_reg;
  reg        [VALUE_W*LANES-1:0] f_raw_reg;
  reg signed [  SC_W:0] rel_reg       [0:LANES-1];
  reg        [       5:0] position_reg  [0:LANES-1];
  reg        [       9:0] cluster_reg   [0:LANES-1];
  reg        [SC_W-1:0] f_sc_reg      [0:LANES-1];
  integer                 lane;

  wire feed_now = feeding_reg;
  wire feed_first = feeding_reg & (unpack_reg == 2'd0) & word_first_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      f_valid_reg <= 1'b0;
      f_first_reg <= 1'b0;
    end else begin
      f_valid_reg <= feed_now;
      f_first_reg <= feed_first;
    end
  end

  always @(posedge clk) begin
    if (feed_now) f_tag_reg <= word_tag_reg;
  end

  // Values 2u and 2u + 1 of the word with two lanes, value u with one
  wire [1:0] first_value = (LANES > 1) ? {unpack_reg[0], 1'b0} : unpack_reg;

  genvar g_feed;
  generate
    for (g_feed = 0; g_feed < LANES; g_feed = g_feed + 1) begin : g_feed_lane
      wire [1:0] value_index = first_value + g_feed[1:0];

      always @(posedge clk) begin
        if (feed_now) f_raw_reg[g_feed*VALUE_W+:VALUE_W] <= word_reg[value_index*VALUE_W+:VALUE_W];
      end
    end
  endgenerate

  // Lane cursors restart with a job's first values and advance by LANES
  // subcarriers per cycle, wrapping at S
  always @(posedge clk) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (feed_first) begin
        rel_reg[lane]      <= $signed({{(SC_W - 1) {1'b0}}, lane[0]}) -
            $signed({{(SC_W - 11) {1'b0}}, first_sc_reg});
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
  reg  [             1:0] a_first_reg;
  reg  [             1:0] a_tag_reg;
  reg                     v_first_reg;
  reg                     v_tag_reg;
  wire [36*2*LANES+LANES*2-1:0] unused_average;
  reg                     v_valid_reg;
  reg  [    32*LANES-1:0] v_reg;
  reg  [       LANES-1:0] v_alloc_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      a_valid_reg <= 2'd0;
      a_first_reg <= 2'd0;
      v_valid_reg <= 1'b0;
      v_first_reg <= 1'b0;
    end else begin
      a_valid_reg <= {a_valid_reg[0], f_valid_reg};
      a_first_reg <= {a_first_reg[0], f_valid_reg & f_first_reg};
      v_valid_reg <= a_valid_reg[1];
      v_first_reg <= a_first_reg[1];
    end
  end

  always @(posedge clk) begin
    a_tag_reg <= {a_tag_reg[0], f_tag_reg};
    if (a_valid_reg[1]) v_tag_reg <= a_tag_reg[1];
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
          .a      ({f_raw_reg[g_lane*VALUE_W+PART_W-1], f_raw_reg[g_lane*VALUE_W+:PART_W]}),
          .b      ({1'b0, recip_reg}),
          .product(product_i)
      );

      mrx_mul_split #(
          .A_W(20),
          .B_W(17)
      ) u_mul_q (
          .clk    (clk),
          .enable (f_valid_reg | a_valid_reg[0]),
          .a      ({f_raw_reg[g_lane*VALUE_W+VALUE_W-1], f_raw_reg[g_lane*VALUE_W+PART_W+:PART_W]}),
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
  reg primed_reg;
  reg out_tag_reg;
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

  // The output cursor moves only with an input value, DELAY values behind it.
  // It restarts when a job's input reaches DELAY values and stops after the
  // job's last value, so the pad outputs between two jobs never leave.
  wire restart_in = a_valid_reg[1] & a_first_reg[1];
  wire prime_now = v_valid_reg && (in_count_reg == DELAY[SC_W-1:0] - LANES[SC_W-1:0]);
  wire out_last = out_valid_reg && (out_count_reg + LANES[SC_W-1:0] == num_values_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
      primed_reg    <= 1'b0;
    end else begin
      if (prime_now) primed_reg <= 1'b1;
      else if (out_last) primed_reg <= 1'b0;
      out_valid_reg <= a_valid_reg[1] & ((primed_reg & !out_last) | prime_now);
    end
  end

  always @(posedge clk) begin
    if (restart_in) begin
      in_phase_reg <= phase_init_reg;
      in_grid_reg  <= grid_init_reg;
      in_count_reg <= {SC_W{1'b0}};
    end else if (v_valid_reg) begin
      in_phase_reg <= in_lane_phase[LANES];
      in_grid_reg  <= in_lane_grid[LANES];
      in_count_reg <= in_count_reg + LANES[SC_W-1:0];
    end

    if (prime_now) begin
      out_phase_reg <= phase_init_reg;
      out_grid_reg  <= grid_init_reg;
      out_count_reg <= {SC_W{1'b0}};
      out_angle_reg <= 16'd0;
      out_sc_reg    <= {SC_W{1'b0}};
      out_tag_reg   <= v_tag_reg;
    end else if (out_valid_reg) begin
      out_phase_reg <= out_lane_phase[LANES];
      out_grid_reg  <= out_lane_grid[LANES];
      out_count_reg <= out_count_reg + LANES[SC_W-1:0];
      out_angle_reg <= out_angle_reg + ramp_reg * LANES[15:0];
      out_sc_reg    <= out_sc_reg + LANES[SC_W-1:0];
    end
  end

  // --------------------------------------------------------------------------
  // Projection and re-expansion
  // --------------------------------------------------------------------------
  wire                e8_valid;
  wire [32*LANES-1:0] e8_value_reg;
  wire [ 5*LANES-1:0] in_phase_flat;
  wire [ 6*LANES-1:0] in_grid_flat;
  wire [ 5*LANES-1:0] out_phase_flat;
  wire [ 6*LANES-1:0] out_grid_flat;

  genvar g_cursor;
  generate
    for (g_cursor = 0; g_cursor < LANES; g_cursor = g_cursor + 1) begin : g_cursor_lane
      assign in_phase_flat[g_cursor*5+:5]  = in_lane_phase[g_cursor];
      assign in_grid_flat[g_cursor*6+:6]   = in_lane_grid[g_cursor][5:0];
      assign out_phase_flat[g_cursor*5+:5] = out_lane_phase[g_cursor];
      assign out_grid_flat[g_cursor*6+:6]  = out_lane_grid[g_cursor][5:0];
    end
  endgenerate

  wire [7*SLOTS-1:0] q_multiple_flat;

  genvar g_multiple;
  generate
    for (g_multiple = 0; g_multiple < SLOTS; g_multiple = g_multiple + 1) begin : g_multiples
      assign q_multiple_flat[g_multiple*7+:7] = q_multiple_reg[g_multiple];
    end
  endgenerate

  mrx_ffit_ml_filter #(
      .LANES   (LANES),
      .NUM_TAPS(NUM_TAPS),
      .SLOTS   (SLOTS)
  ) u_filter (
      .clk       (clk),
      .rst_n     (rst_n),
      .half2     (half2_reg),
      .q_multiple(q_multiple_flat),
      .taps      (taps),
      .v_valid   (v_valid_reg),
      .v_first   (v_first_reg),
      .v_value   (v_reg),
      .in_phase  (in_phase_flat),
      .in_grid   (in_grid_flat),
      .out_valid (out_valid_reg),
      .out_phase (out_phase_flat),
      .out_grid  (out_grid_flat),
      .e8_valid  (e8_valid),
      .e8_value  (e8_value_reg)
  );

  // --------------------------------------------------------------------------
  // Averaged input delayed to meet its smoothed value
  // --------------------------------------------------------------------------
  // DELAY_ITEMS input values behind, then the fixed latency of the filter.
  // The line is one vector, so synthesis keeps it a shift register.
  localparam integer ITEM_W = 33 * LANES;

  reg     [DELAY_ITEMS*ITEM_W-1:0] item_line_reg;
  reg     [            ITEM_W-1:0] item_now;
  reg     [            ITEM_W-1:0] late_line_reg [0:LATE_STAGES-1];
  integer                          stage;

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) item_now[lane*33+:33] = {v_alloc_reg[lane], v_reg[lane*32+:32]};
  end

  always @(posedge clk) begin
    if (v_valid_reg) item_line_reg <= {item_line_reg[(DELAY_ITEMS-1)*ITEM_W-1:0], item_now};
    late_line_reg[0] <= item_line_reg[(DELAY_ITEMS-1)*ITEM_W+:ITEM_W];
    for (stage = 1; stage < LATE_STAGES; stage = stage + 1) late_line_reg[stage] <= late_line_reg[stage-1];
  end

  // --------------------------------------------------------------------------
  // Derotation and write-back
  // --------------------------------------------------------------------------
  reg [15:0] angle_line_reg[0:7];
  reg [SC_W-1:0] sc_line_reg[0:11];
  reg [11:0] tag_line_reg;
  reg [3:0] rotate_valid_reg;

  always @(posedge clk) begin
    angle_line_reg[0] <= out_angle_reg;
    sc_line_reg[0]    <= out_sc_reg;
    tag_line_reg      <= {tag_line_reg[10:0], out_tag_reg};
    for (stage = 1; stage < 8; stage = stage + 1) angle_line_reg[stage] <= angle_line_reg[stage-1];
    for (stage = 1; stage < 12; stage = stage + 1) sc_line_reg[stage] <= sc_line_reg[stage-1];
  end

  // First and last smoothed values of a job
  wire e8_first = e8_valid & (sc_line_reg[7] == {SC_W{1'b0}});
  wire e8_last = e8_valid & (sc_line_reg[7] == num_values_reg - LANES[SC_W-1:0]);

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
  reg [WORD_W-1:0] pack_reg;
  reg [WORD_W-1:0] pack_next;
  reg [1:0] field;
  reg word_complete;

  always @(*) begin
    pack_next = pack_reg;
    word_complete = 1'b0;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      field = rotated_sc[1:0] + lane[1:0];
      pack_next[field*VALUE_W+:VALUE_W] = {
        {(PART_W - 16) {rotated[lane*32+31]}},
        rotated[lane*32+16+:16],
        {(PART_W - 16) {rotated[lane*32+15]}},
        rotated[lane*32+:16]
      };
      if (field == 2'd3) word_complete = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rotate_valid_reg[3]) pack_reg <= pack_next;
  end

  assign push_word = rotate_valid_reg[3] & word_complete;

  // Write-back queue
  wire                     write_space;
  wire [ADDR_W+WORD_W:0]   write_head;

  mrx_fifo #(
      .DATA_W (ADDR_W + WORD_W + 1),
      .DEPTH  (WRITE_DEPTH),
      .LEVEL_W(5)
  ) u_writes (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(push_word),
      .s_ready(write_space),
      .s_data ({tag_line_reg[11], rotated_sc[ADDR_W+1:2], pack_next}),
      .m_valid(write_valid),
      .m_ready(write_issue),
      .m_data (write_head),
      .level  (write_level)
  );

  assign ram_req_valid = write_valid | (read_want & read_real);
  assign ram_req_tag   = write_valid ? write_head[ADDR_W+WORD_W] : read_tag_reg;
  assign ram_req_write = write_valid;
  assign ram_req_addr  = write_valid ? write_head[WORD_W+:ADDR_W] : read_word_reg[ADDR_W-1:0];
  assign ram_req_wdata = write_head[WORD_W-1:0];

  // --------------------------------------------------------------------------
  // Residual of the smoothing
  // --------------------------------------------------------------------------
  wire residual_valid;

  mrx_ffit_ml_residual #(
      .LANES(LANES)
  ) u_residual (
      .clk           (clk),
      .rst_n         (rst_n),
      .e8_valid      (e8_valid),
      .e8_first      (e8_first),
      .e8_last       (e8_last),
      .e8_value_reg  (e8_value_reg),
      .v_late        (late_line_reg[LATE_STAGES-1]),
      .residual      (residual),
      .residual_valid(residual_valid)
  );

  // --------------------------------------------------------------------------
  // Job end: every word written back and the residual captured
  // --------------------------------------------------------------------------
  // Jobs end in start order. A second end of either kind before the oldest
  // job has ended would lose that job, and is flagged.
  reg  [ADDR_W:0] written_reg;
  reg             written_all_reg;
  reg             written_tag_reg;
  reg             residual_ready_reg;
  reg  [     1:0] open_reg;
  wire            write_last = write_issue & (written_reg == num_words_reg - 1'b1);
  wire            end_now = written_all_reg & residual_ready_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      written_reg        <= {(ADDR_W + 1) {1'b0}};
      written_all_reg    <= 1'b0;
      written_tag_reg    <= 1'b0;
      residual_ready_reg <= 1'b0;
      open_reg           <= 2'd0;
      done               <= 1'b0;
      done_tag           <= 1'b0;
    end else begin
      if (write_issue) written_reg <= write_last ? {(ADDR_W + 1) {1'b0}} : written_reg + 1'b1;
      if (write_last) written_tag_reg <= write_head[ADDR_W+WORD_W];
      written_all_reg    <= write_last | (written_all_reg & !end_now);
      residual_ready_reg <= residual_valid | (residual_ready_reg & !end_now);
      open_reg           <= open_reg + {1'b0, start} - {1'b0, end_now};
      done               <= end_now;
      if (end_now) done_tag <= written_tag_reg;
    end
  end

  assign busy     = (open_reg != 2'd0);
  assign overflow = (push_word & !write_space) | (write_last & written_all_reg & !end_now) |
      (residual_valid & residual_ready_reg & !end_now);

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused = ^{unused_average, f_sc_reg[0], lane_angles, rotated_sc[SC_W-1:ADDR_W+2]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
