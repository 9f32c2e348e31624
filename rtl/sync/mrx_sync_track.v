// ============================================================================
// mrx_sync_track.v : symbol tracking with timing and frequency loops
// ============================================================================

module mrx_sync_track (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        run,
    input  wire        start,
    input  wire [31:0] start_index,
    input  wire [ 3:0] start_fft_log2,
    input  wire [ 1:0] start_guard,
    input  wire [31:0] start_correction,
    input  wire [11:0] cp_half,
    input  wire [11:0] xc_half,
    input  wire [ 3:0] freq_p_shift,
    input  wire [ 3:0] freq_i_shift,
    input  wire [ 7:0] step_limit,
    input  wire [ 7:0] lost_limit,
    input  wire [ 8:0] act_num_symbols,
    input  wire [ 3:0] srch_fft_log2,
    input  wire [ 1:0] srch_guard,
    input  wire        srch_bank,
    input  wire [15:0] srch_frame_offset,
    input  wire [ 8:0] srch_seq_len,
    input  wire        fe_valid,
    input  wire [31:0] fe_index,
    output reg         cp_arm,
    output reg  [31:0] cp_origin,
    output reg  [23:0] cp_window,
    output reg  [ 3:0] cp_fft_log2,
    output reg  [ 1:0] cp_guard,
    output wire        cp_sample_enable,
    input  wire        cp_done,
    input  wire        cp_found,
    input  wire [31:0] cp_peak_index,
    input  wire [15:0] cp_peak_angle,
    output reg         xc_arm,
    output reg  [31:0] xc_start,
    output reg  [23:0] xc_window,
    output reg         xc_bank,
    output reg  [ 8:0] xc_seq_len,
    output reg         xc_freq_start,
    input  wire        xc_done,
    input  wire        xc_freq_done,
    input  wire        xc_found,
    input  wire [31:0] xc_peak_index,
    output reg         step_valid,
    output reg  [ 1:0] step,
    output reg         nco_valid,
    output reg  [31:0] nco_delta,
    output reg         lost,
    output wire        active,
    output wire [31:0] status_time,
    output wire [31:0] status_count,
    output wire [31:0] status_freq,
    output wire [31:0] status_symbol,
    output wire [31:0] status_xc
);

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------
  localparam integer SMALL_W = 16;
  localparam [1:0] STEP_NONE = 2'b00;
  localparam [1:0] STEP_LATE = 2'b01;
  localparam [1:0] STEP_EARLY = 2'b11;
  localparam [3:0] SHIFT_OFF = 4'd15;
  localparam signed [17:0] ACC_MAX = 18'sd32767;
  localparam signed [17:0] ACC_MIN = -18'sd32768;

  function automatic [SMALL_W-1:0] fft_length(input [3:0] log2);
    fft_length = {{(SMALL_W - 1) {1'b0}}, 1'b1} << log2;
  endfunction

  function automatic [SMALL_W-1:0] guard_length(input [3:0] log2, input [1:0] guard);
    guard_length = {{(SMALL_W - 1) {1'b0}}, 1'b1} << (log2 - {2'd0, guard} - 4'd2);
  endfunction

  function automatic [SMALL_W-1:0] step_extend(input [1:0] value);
    step_extend = {{(SMALL_W - 2) {value[1]}}, value};
  endfunction

  // --------------------------------------------------------------------------
  // Symbol copy
  // --------------------------------------------------------------------------
  reg                active_reg;
  reg                entered_reg;
  reg  [       31:0] cur_start_reg;
  reg  [       15:0] cur_symbol_reg;
  reg  [        3:0] cur_log2_reg;
  reg  [        1:0] cur_guard_reg;
  reg  [        8:0] cur_pos_reg;
  reg  [        8:0] cur_num_reg;
  reg  [        1:0] cur_step_reg;
  reg  [        1:0] next_step_reg;
  reg  [        3:0] held_log2_reg;
  reg  [        1:0] held_guard_reg;
  reg                held_bank_reg;
  reg  [       15:0] held_offset_reg;
  reg  [        8:0] held_seq_len_reg;

  wire               cur_last = entered_reg & (cur_pos_reg + 9'd1 == cur_num_reg);
  wire [        3:0] next_log2 = cur_last ? held_log2_reg : cur_log2_reg;
  wire [        1:0] next_guard = cur_last ? held_guard_reg : cur_guard_reg;
  wire [SMALL_W-1:0] cur_n = fft_length(cur_log2_reg);
  wire [SMALL_W-1:0] cur_g = guard_length(cur_log2_reg, cur_guard_reg);
  wire [SMALL_W-1:0] next_g = guard_length(next_log2, next_guard);
  wire [SMALL_W-1:0] half = {{(SMALL_W - 12) {1'b0}}, cp_half};

  // Lengths and window bounds, one add per stage
  reg  [SMALL_W-1:0] cur_length_reg;
  reg  [SMALL_W-1:0] prefix_end_reg;
  reg  [SMALL_W-1:0] copy_start_reg;
  reg  [SMALL_W-1:0] copy_end_reg;
  reg  [SMALL_W-1:0] next_prefix_end_reg;
  reg  [       31:0] next_start_reg;
  reg  [       31:0] prefix_low_reg;
  reg  [       31:0] prefix_high_reg;
  reg  [       31:0] copy_low_reg;
  reg  [       31:0] copy_high_reg;
  reg  [       31:0] next_low_reg;
  reg  [       31:0] next_high_reg;

  always @(posedge clk) begin
    cur_length_reg      <= (cur_n | cur_g) + step_extend(cur_step_reg);
    prefix_end_reg      <= cur_g + half;
    copy_start_reg      <= cur_n - half;
    copy_end_reg        <= (cur_n | cur_g) + half;
    next_prefix_end_reg <= next_g + half;
    next_start_reg      <= cur_start_reg + {16'd0, cur_length_reg};
    prefix_low_reg      <= cur_start_reg - {20'd0, cp_half};
    prefix_high_reg     <= cur_start_reg + {16'd0, prefix_end_reg};
    copy_low_reg        <= cur_start_reg + {{16{copy_start_reg[SMALL_W-1]}}, copy_start_reg};
    copy_high_reg       <= cur_start_reg + {16'd0, copy_end_reg};
    next_low_reg        <= next_start_reg - {20'd0, cp_half};
    next_high_reg       <= next_start_reg + {16'd0, next_prefix_end_reg};
  end

  // Beats of the prefix and copy windows of this symbol and the prefix window
  // of the next one feed the CP autocorrelator
  // Only the signs of the distances are used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] prefix_low_distance = fe_index - prefix_low_reg;
  wire [31:0] prefix_high_distance = fe_index - prefix_high_reg;
  wire [31:0] copy_low_distance = fe_index - copy_low_reg;
  wire [31:0] copy_high_distance = fe_index - copy_high_reg;
  wire [31:0] next_low_distance = fe_index - next_low_reg;
  wire [31:0] next_high_distance = fe_index - next_high_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  wire in_prefix = ~prefix_low_distance[31] & prefix_high_distance[31];
  wire in_copy = ~copy_low_distance[31] & copy_high_distance[31];
  wire in_next = ~next_low_distance[31] & next_high_distance[31];

  // The bounds take three clocks to follow a new start
  reg [1:0] settle_reg;

  always @(posedge clk) begin
    if (!rst_n || start) settle_reg <= 2'd0;
    else if (settle_reg != 2'd3) settle_reg <= settle_reg + 2'd1;
  end

  assign cp_sample_enable = active_reg & (settle_reg == 2'd3) & (in_prefix | in_copy | in_next);

  wire enter = active_reg & fe_valid & ~entered_reg & (fe_index == cur_start_reg);
  // Every antenna's beat carries the index, so only the first one advances
  wire advance = active_reg & fe_valid & entered_reg & (fe_index == next_start_reg) &
                 (fe_index != cur_start_reg);

  // --------------------------------------------------------------------------
  // Search results
  // --------------------------------------------------------------------------
  reg cp_pending_reg;
  reg [15:0] search_symbol_reg;
  reg [31:0] search_expected_reg;
  reg [3:0] search_log2_reg;

  reg r1_valid_reg;
  reg r1_found_reg;
  reg [31:0] r1_peak_reg;
  reg [31:0] r1_expected_reg;
  reg [15:0] r1_angle_reg;
  reg [3:0] r1_log2_reg;
  reg [15:0] r1_symbol_reg;
  reg r1_xc_due_reg;
  reg [31:0] r1_target_start_reg;
  reg [15:0] r1_target_length_reg;

  // The next search is for the symbol after the measured one while the
  // tracker is still in it, otherwise for the symbol it is in
  wire follow = (cur_symbol_reg == search_symbol_reg);
  wire        target_last = follow ? (cur_last ? (act_num_symbols == 9'd1) :
                                      (cur_pos_reg + 9'd2 == cur_num_reg)) : cur_last;
  wire [15:0] target_symbol = follow ? cur_symbol_reg + 16'd1 : cur_symbol_reg;
  wire [31:0] target_start = follow ? next_start_reg : cur_start_reg;
  wire [3:0] target_log2 = follow ? next_log2 : cur_log2_reg;
  wire [1:0] target_guard = follow ? next_guard : cur_guard_reg;
  wire result = active_reg & cp_pending_reg & cp_done;

  always @(posedge clk) begin
    if (!rst_n || !run) r1_valid_reg <= 1'b0;
    else r1_valid_reg <= result;
  end

  always @(posedge clk) begin
    if (result) begin
      r1_found_reg         <= cp_found;
      r1_peak_reg          <= cp_peak_index;
      r1_expected_reg      <= search_expected_reg;
      r1_angle_reg         <= cp_peak_angle;
      r1_log2_reg          <= search_log2_reg;
      r1_symbol_reg        <= search_symbol_reg;
      r1_xc_due_reg        <= target_last;
      r1_target_start_reg  <= target_start;
      r1_target_length_reg <= fft_length(target_log2) | guard_length(target_log2, target_guard);
    end
  end

  // Timing error and frequency residual
  reg               r2_valid_reg;
  reg               r2_found_reg;
  reg signed [15:0] r2_error_reg;
  reg        [31:0] r2_residual_reg;
  // A search error lies within the window, so 16 bits hold it
  /* verilator lint_off UNUSEDSIGNAL */
  wire       [31:0] peak_distance = r1_peak_reg - r1_expected_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  wire       [ 4:0] residual_shift = 5'd16 - {1'b0, r1_log2_reg};

  always @(posedge clk) begin
    if (!rst_n || !run) r2_valid_reg <= 1'b0;
    else r2_valid_reg <= r1_valid_reg;
  end

  // The error is reset because TRACK_TIME reads it
  always @(posedge clk) begin
    if (!rst_n) r2_error_reg <= 16'sd0;
    else if (r1_valid_reg) r2_error_reg <= peak_distance[15:0];
  end

  always @(posedge clk) begin
    if (r1_valid_reg) begin
      r2_found_reg    <= r1_found_reg;
      r2_residual_reg <= {{16{r1_angle_reg[15]}}, r1_angle_reg} << residual_shift;
    end
  end

  // Accumulator and integrator
  reg signed [15:0] accumulator_reg;
  reg [1:0] last_step_reg;
  reg [31:0] integral_reg;
  reg r3_valid_reg;
  reg r3_found_reg;
  reg signed [17:0] r3_sum_reg;
  reg [31:0] r3_residual_reg;
  reg r4_valid_reg;
  reg r4_found_reg;
  reg [1:0] r4_step_reg;
  reg [31:0] r4_residual_reg;

  // The error less the step still in flight counts as one sample at most, so
  // an outlying peak, such as one found in an empty symbol, moves A by one.
  // Comparing e with d - 1 and d + 1 gives the sign of e - d without an add.
  reg signed [15:0] error_high;
  reg signed [15:0] error_low;

  always @* begin
    case (last_step_reg)
      STEP_LATE: begin
        error_high = 16'sd2;
        error_low  = 16'sd0;
      end
      STEP_EARLY: begin
        error_high = 16'sd0;
        error_low  = -16'sd2;
      end
      default: begin
        error_high = 16'sd1;
        error_low  = -16'sd1;
      end
    endcase
  end

  wire error_late = (r2_error_reg >= error_high);
  wire error_early = (r2_error_reg <= error_low);
  wire signed [17:0] error_sign = error_late ? 18'sd1 : (error_early ? -18'sd1 : 18'sd0);
  wire signed [17:0] sum_next = {{2{accumulator_reg[15]}}, accumulator_reg} + error_sign;
  wire signed [17:0] limit = {10'd0, step_limit};
  wire signed [17:0] sum_clipped = (r3_sum_reg > ACC_MAX) ? ACC_MAX :
                                   (r3_sum_reg < ACC_MIN) ? ACC_MIN : r3_sum_reg;
  // Both results lie inside the saturated range
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [17:0] sum_late = sum_clipped - limit;
  wire signed [17:0] sum_early = sum_clipped + limit;
  /* verilator lint_on UNUSEDSIGNAL */
  wire step_up = (step_limit != 8'd0) & (sum_clipped >= limit);
  wire step_down = (step_limit != 8'd0) & (sum_clipped <= -limit);
  wire [31:0] integral_term = $signed(r3_residual_reg) >>> freq_i_shift;
  wire [31:0] proportional_term = $signed(r4_residual_reg) >>> freq_p_shift;

  always @(posedge clk) begin
    if (!rst_n || !run) begin
      r3_valid_reg <= 1'b0;
      r4_valid_reg <= 1'b0;
    end else begin
      r3_valid_reg <= r2_valid_reg;
      r4_valid_reg <= r3_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (r2_valid_reg) begin
      r3_found_reg    <= r2_found_reg;
      r3_sum_reg      <= sum_next;
      r3_residual_reg <= r2_residual_reg;
    end
    if (r3_valid_reg) begin
      r4_found_reg    <= r3_found_reg;
      r4_residual_reg <= r3_residual_reg;
      if (!r3_found_reg) r4_step_reg <= STEP_NONE;
      else if (step_up) r4_step_reg <= STEP_LATE;
      else if (step_down) r4_step_reg <= STEP_EARLY;
      else r4_step_reg <= STEP_NONE;
    end
  end

  // --------------------------------------------------------------------------
  // Loop state
  // --------------------------------------------------------------------------
  // A step applies at the end of the symbol after the measured one, and is
  // dropped when the tracker has already left that symbol
  wire        step_now = r4_valid_reg & (r4_step_reg != STEP_NONE);
  wire        step_next_symbol = (cur_symbol_reg == r1_symbol_reg);
  wire        step_this_symbol = (cur_symbol_reg == r1_symbol_reg + 16'd1) & ~advance;
  wire        step_sent = step_now & (step_next_symbol | step_this_symbol);

  reg  [15:0] searches_reg;
  reg         accepted_reg;
  reg  [ 7:0] missed_reg;
  reg  [15:0] xc_searches_reg;
  reg  [15:0] xc_error_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg      <= 1'b0;
      entered_reg     <= 1'b0;
      cur_start_reg   <= 32'd0;
      cur_symbol_reg  <= 16'd0;
      cur_pos_reg     <= 9'd0;
      cur_num_reg     <= 9'd0;
      cur_step_reg    <= STEP_NONE;
      next_step_reg   <= STEP_NONE;
      accumulator_reg <= 16'sd0;
      last_step_reg   <= STEP_NONE;
      integral_reg    <= 32'd0;
      step_valid      <= 1'b0;
      step            <= STEP_NONE;
      nco_valid       <= 1'b0;
      nco_delta       <= 32'd0;
      searches_reg    <= 16'd0;
      accepted_reg    <= 1'b0;
    end else begin
      step_valid <= 1'b0;
      nco_valid  <= 1'b0;
      if (!run) active_reg <= 1'b0;
      else if (start) begin
        active_reg      <= 1'b1;
        entered_reg     <= 1'b0;
        cur_start_reg   <= start_index;
        cur_symbol_reg  <= 16'd0;
        cur_log2_reg    <= start_fft_log2;
        cur_guard_reg   <= start_guard;
        cur_pos_reg     <= 9'd0;
        cur_num_reg     <= 9'd0;
        cur_step_reg    <= STEP_NONE;
        next_step_reg   <= STEP_NONE;
        accumulator_reg <= 16'sd0;
        last_step_reg   <= STEP_NONE;
        integral_reg    <= start_correction;
      end else begin
        // Symbol boundaries
        if (enter) begin
          entered_reg <= 1'b1;
          cur_num_reg <= act_num_symbols;
        end
        if (advance) begin
          cur_start_reg  <= next_start_reg;
          cur_symbol_reg <= cur_symbol_reg + 16'd1;
          cur_step_reg   <= next_step_reg;
          next_step_reg  <= STEP_NONE;
          if (cur_last) begin
            cur_pos_reg   <= 9'd0;
            cur_num_reg   <= act_num_symbols;
            cur_log2_reg  <= held_log2_reg;
            cur_guard_reg <= held_guard_reg;
          end else cur_pos_reg <= cur_pos_reg + 9'd1;
        end

        // Timing loop
        if (r3_valid_reg) begin
          searches_reg <= searches_reg + 16'd1;
          accepted_reg <= r3_found_reg;
          if (r3_found_reg) begin
            if (step_up) accumulator_reg <= sum_late[15:0];
            else if (step_down) accumulator_reg <= sum_early[15:0];
            else accumulator_reg <= sum_clipped[15:0];
          end
        end
        if (r4_valid_reg) begin
          last_step_reg <= step_sent ? r4_step_reg : STEP_NONE;
          step_valid    <= step_sent;
          step          <= r4_step_reg;
          if (step_sent && step_next_symbol) begin
            if (advance) cur_step_reg <= r4_step_reg;
            else next_step_reg <= r4_step_reg;
          end else if (step_sent) cur_step_reg <= r4_step_reg;
        end

        // Frequency loop
        if (r3_valid_reg && r3_found_reg && freq_i_shift != SHIFT_OFF)
          integral_reg <= integral_reg + integral_term;
        if (r4_valid_reg && r4_found_reg) begin
          nco_valid <= 1'b1;
          nco_delta <= (freq_p_shift == SHIFT_OFF) ? integral_reg : integral_reg + proportional_term;
        end
      end
    end
  end

  // Search set of the next frame
  always @(posedge clk) begin
    if (result && target_last) begin
      held_log2_reg    <= srch_fft_log2;
      held_guard_reg   <= srch_guard;
      held_bank_reg    <= srch_bank;
      held_offset_reg  <= srch_frame_offset;
      held_seq_len_reg <= srch_seq_len;
    end
  end

  // --------------------------------------------------------------------------
  // Arming the next CP search
  // --------------------------------------------------------------------------
  reg                arm_request_reg;
  reg  [       31:0] arm_start_reg;
  reg  [       15:0] arm_symbol_reg;
  reg  [        3:0] arm_log2_reg;
  reg  [        1:0] arm_guard_reg;
  reg                arm_ready_reg;
  reg  [       31:0] arm_expected_reg;

  wire [SMALL_W-1:0] arm_n = fft_length(arm_log2_reg);
  wire [SMALL_W-1:0] arm_g = guard_length(arm_log2_reg, arm_guard_reg);
  wire [SMALL_W-1:0] arm_copy = arm_n - half;
  wire [SMALL_W-1:0] arm_last = (arm_n | arm_g) - 16'd1;

  always @(posedge clk) begin
    if (!rst_n || !run) begin
      arm_request_reg <= 1'b0;
      arm_ready_reg   <= 1'b0;
      cp_arm          <= 1'b0;
      cp_pending_reg  <= 1'b0;
    end else begin
      arm_request_reg <= start | result;
      arm_ready_reg   <= arm_request_reg;
      cp_arm          <= arm_ready_reg;
      if (arm_ready_reg) cp_pending_reg <= 1'b1;
      else if (result) cp_pending_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (start) begin
      arm_start_reg  <= start_index;
      arm_symbol_reg <= 16'd0;
      arm_log2_reg   <= start_fft_log2;
      arm_guard_reg  <= start_guard;
    end else if (result) begin
      arm_start_reg  <= target_start;
      arm_symbol_reg <= target_symbol;
      arm_log2_reg   <= target_log2;
      arm_guard_reg  <= target_guard;
    end
    if (arm_request_reg) begin
      cp_origin        <= arm_start_reg + {{16{arm_copy[SMALL_W-1]}}, arm_copy};
      arm_expected_reg <= arm_start_reg + {16'd0, arm_last};
    end
    if (arm_ready_reg) begin
      cp_window           <= {11'd0, cp_half, 1'b1};
      cp_fft_log2         <= arm_log2_reg;
      cp_guard            <= arm_guard_reg;
      search_symbol_reg   <= arm_symbol_reg;
      search_expected_reg <= arm_expected_reg;
      search_log2_reg     <= arm_log2_reg;
    end
  end

  // --------------------------------------------------------------------------
  // XC search of the next frame start
  // --------------------------------------------------------------------------
  reg         x1_valid_reg;
  reg  [15:0] x1_length_reg;
  reg  [17:0] x1_lead_reg;
  reg  [12:0] x1_span_reg;
  reg  [12:0] x1_ahead_reg;
  reg         x2_valid_reg;
  reg  [31:0] x2_frame_start_reg;
  reg         x3_valid_reg;
  reg  [31:0] xc_expected_reg;
  reg         x4_valid_reg;
  reg         xc_pending_reg;
  reg         xc_accept_reg;

  wire [ 1:0] sent_step = step_sent ? r4_step_reg : STEP_NONE;
  // The report keeps 16 bits of the distance to the expected peak
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] xc_distance = xc_peak_index - xc_expected_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  // A window that opens less than W + 64 periods after the last symbol
  // starts may already have begun when it is armed, so it is not searched
  wire [31:0] open_distance = xc_start - r1_target_start_reg;
  wire        window_ahead = ~open_distance[31] & (open_distance >= {19'd0, x1_ahead_reg});

  always @(posedge clk) begin
    if (!rst_n || !run) begin
      x1_valid_reg   <= 1'b0;
      x2_valid_reg   <= 1'b0;
      x3_valid_reg   <= 1'b0;
      x4_valid_reg   <= 1'b0;
      xc_arm         <= 1'b0;
      xc_pending_reg <= 1'b0;
      xc_accept_reg  <= 1'b0;
      xc_freq_start  <= 1'b0;
      lost           <= 1'b0;
      if (!rst_n) begin
        missed_reg      <= 8'd0;
        xc_searches_reg <= 16'd0;
        xc_error_reg    <= 16'd0;
      end
    end else begin
      x1_valid_reg  <= r4_valid_reg & r1_xc_due_reg & ~xc_pending_reg;
      x2_valid_reg  <= x1_valid_reg;
      x3_valid_reg  <= x2_valid_reg;
      x4_valid_reg  <= x3_valid_reg;
      xc_arm        <= x4_valid_reg & window_ahead;
      xc_freq_start <= 1'b0;
      lost          <= 1'b0;
      if (start) missed_reg <= 8'd0;
      if (x4_valid_reg && window_ahead) xc_pending_reg <= 1'b1;
      if (xc_pending_reg && xc_done) begin
        xc_freq_start <= 1'b1;
        xc_accept_reg <= 1'b1;
      end
      if (xc_accept_reg && xc_freq_done) begin
        xc_accept_reg   <= 1'b0;
        xc_pending_reg  <= 1'b0;
        xc_searches_reg <= xc_searches_reg + 16'd1;
        if (xc_found) begin
          missed_reg   <= 8'd0;
          xc_error_reg <= xc_distance[15:0];
        end else if (lost_limit != 8'd0 && missed_reg + 8'd1 == lost_limit) begin
          missed_reg <= 8'd0;
          lost       <= 1'b1;
        end else missed_reg <= missed_reg + 8'd1;
      end
    end
  end

  // Next frame start, expected peak and window start, with the held set
  always @(posedge clk) begin
    if (r4_valid_reg) begin
      x1_length_reg <= r1_target_length_reg + step_extend(sent_step);
      x1_lead_reg   <= 18'd256 - {9'd0, held_seq_len_reg} - {{2{held_offset_reg[15]}}, held_offset_reg};
      x1_span_reg <= {1'b0, xc_half} + 13'd255;
      x1_ahead_reg <= {1'b0, cp_half} + 13'd64;
    end
    if (x1_valid_reg) x2_frame_start_reg <= r1_target_start_reg + {16'd0, x1_length_reg};
    if (x2_valid_reg) xc_expected_reg <= x2_frame_start_reg + {{14{x1_lead_reg[17]}}, x1_lead_reg};
    if (x3_valid_reg) begin
      xc_start   <= xc_expected_reg - {19'd0, x1_span_reg};
      xc_window  <= {11'd0, xc_half, 1'b0} + 24'd256;
      xc_bank    <= held_bank_reg;
      xc_seq_len <= held_seq_len_reg;
    end
  end

  // --------------------------------------------------------------------------
  // Status
  // --------------------------------------------------------------------------
  assign active        = active_reg;
  assign status_time   = {accumulator_reg, r2_error_reg};
  assign status_count  = {6'd0, active_reg, accepted_reg, missed_reg, searches_reg};
  assign status_freq   = integral_reg;
  assign status_symbol = cur_start_reg;
  assign status_xc     = {xc_searches_reg, xc_error_reg};

endmodule
