// ============================================================================
// mrx_sync_cp.v : cyclic-prefix autocorrelator and peak search
// ============================================================================

`include "mrx_defs.vh"

module mrx_sync_cp #(
    parameter integer NUM_ANT      = 4,
    parameter integer FFT_LOG2_MAX = 12
) (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire                           arm,
    input  wire                           enable,
    input  wire                           track,
    input  wire [                   31:0] origin,
    input  wire                           sample_enable,
    input  wire [                    3:0] fft_log2,
    input  wire [                    1:0] guard,
    input  wire [                    3:0] sample_shift,
    input  wire [                    3:0] metric_shift,
    input  wire [                   23:0] window_length,
    input  wire [`MRX_SYNC_SYMBOLS_W-1:0] symbols,
    input  wire [                   15:0] threshold,
    input  wire [            NUM_ANT-1:0] ant_mask,
    input  wire                           fe_valid,
    // The upper antenna bit is unused in a two-antenna build
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                    1:0] fe_ant,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [                   31:0] fe_index,
    input  wire [                   31:0] fe_data,
    input  wire [            NUM_ANT-1:0] fe_running,
    output wire                           taking,
    output wire                           busy,
    output reg                            done,
    output reg                            found,
    output reg  [                   31:0] peak_index,
    output reg  [                   15:0] peak_magnitude,
    output reg  [                   15:0] peak_angle,
    output reg  [                   31:0] done_index
);

  // --------------------------------------------------------------------------
  // Widths
  // --------------------------------------------------------------------------
  localparam integer ANT_BITS = (NUM_ANT > 2) ? 2 : 1;
  localparam integer SMALL_W = 8;
  localparam integer TERM_W = 2 * SMALL_W + 2;
  localparam integer SUM_W = 32;
  localparam integer TAG_W = 32 + 16 + 3;
  localparam integer INFLIGHT_W = 5;
  localparam integer PHASE_W = FFT_LOG2_MAX + 1;
  localparam integer ACCUM_ADDR_W = 8;
  localparam integer ACCUM_DEPTH = 1 << ACCUM_ADDR_W;
  localparam integer ACCUM_W = 16 + `MRX_SYNC_SYMBOLS_W;
  localparam integer SYMBOLS_W = `MRX_SYNC_SYMBOLS_W;

  // --------------------------------------------------------------------------
  // Geometry of the search set
  // --------------------------------------------------------------------------
  wire    [         4:0] guard_log2 = {1'b0, fft_log2} - {3'd0, guard} - 5'd2;
  wire    [        31:0] fft_size = 32'd1 << fft_log2;
  wire    [        31:0] guard_size = 32'd1 << guard_log2;
  wire    [ NUM_ANT-1:0] lanes = ant_mask & fe_running;
  wire    [ NUM_ANT-1:0] lowest_lane = lanes & ~(lanes - 1'b1);

  reg     [ANT_BITS-1:0] highest_ant;
  reg     [ANT_BITS-1:0] lowest_ant;
  integer                scan;

  always @(*) begin
    highest_ant = {ANT_BITS{1'b0}};
    lowest_ant  = {ANT_BITS{1'b0}};
    for (scan = 0; scan < NUM_ANT; scan = scan + 1) begin
      if (lanes[scan]) highest_ant = scan[ANT_BITS-1:0];
      if (lowest_lane[scan]) lowest_ant = scan[ANT_BITS-1:0];
    end
  end

  // N + G - 1 needs no carry, because G - 1 sits below the single bit of N
  reg  [31:0] span_reg;
  wire [31:0] period_last = fft_size | (guard_size - 32'd1);

  always @(posedge clk) begin
    span_reg <= period_last + {8'd0, window_length};
  end

  // Symbol periods summed per candidate, acquisition only
  wire                 accumulate = ~track & (symbols > {{(SYMBOLS_W - 1) {1'b0}}, 1'b1});
  wire [SYMBOLS_W-1:0] symbol_last = symbols - 1'b1;
  reg  [         31:0] extra_reg;
  reg  [         31:0] last_offset_reg;
  reg  [  PHASE_W-1:0] period_last_reg;

  always @(posedge clk) begin
    extra_reg <= accumulate ? (({28'd0, symbol_last} << fft_log2) + ({28'd0, symbol_last} << guard_log2)) :
        32'd0;
    last_offset_reg <= extra_reg + {8'd0, window_length} - 32'd1;
    period_last_reg <= period_last[PHASE_W-1:0];
  end

  // --------------------------------------------------------------------------
  // Reduced samples
  // --------------------------------------------------------------------------
  function automatic [SMALL_W-1:0] reduce(input [15:0] value, input [3:0] shift);
    reg signed [15:0] shifted;
    begin
      shifted = $signed(value) >>> shift;
      if (shifted > 16'sd127) reduce = 8'h7f;
      else if (shifted < -16'sd128) reduce = 8'h80;
      else reduce = shifted[SMALL_W-1:0];
    end
  endfunction

  // --------------------------------------------------------------------------
  // Intake
  // --------------------------------------------------------------------------
  // Offsets count from the origin, the first period whose product is summed.
  // Acquisition sets it from the first beat, tracking gets it from the
  // tracker together with its own sample windows.
  reg         armed_reg;
  reg  [31:0] origin_reg;
  reg  [31:0] end_reg;
  wire        is_lowest = (fe_ant[ANT_BITS-1:0] == lowest_ant);
  wire        is_highest = (fe_ant[ANT_BITS-1:0] == highest_ant);
  wire        lane_beat = enable & fe_valid & lanes[fe_ant[ANT_BITS-1:0]];
  wire [31:0] offset_now = fe_index - origin_reg;
  // Only the sign of the distance to the end is used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] end_distance = end_reg + ~fe_index;
  /* verilator lint_on UNUSEDSIGNAL */
  wire        acquire_take = armed_reg ? is_lowest : ~end_distance[31];
  wire        take = lane_beat & (track ? sample_enable : acquire_take);
  wire        first_now = armed_reg & (track ? (is_lowest & ~offset_now[31]) : 1'b1);

  // Beats carry the search they were taken for, so a beat still in the
  // pipeline when the next search is armed never counts as its candidate
  reg         search_tag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      armed_reg      <= 1'b0;
      search_tag_reg <= 1'b0;
    end else if (arm) begin
      armed_reg      <= 1'b1;
      search_tag_reg <= ~search_tag_reg;
    end else if (take && first_now) armed_reg <= 1'b0;
  end

  // The span of the accumulated periods is added one clock after the first
  // beat, because the search set may have been taken in the arming clock.
  // The end still lies more than N periods ahead at that point.
  reg extend_reg;

  always @(posedge clk) begin
    if (!rst_n) extend_reg <= 1'b0;
    else extend_reg <= take & armed_reg & ~track;
  end

  always @(posedge clk) begin
    if (arm && track) origin_reg <= origin;
    else if (take && armed_reg && !track) begin
      origin_reg <= fe_index + fft_size;
      end_reg    <= fe_index + span_reg;
    end else if (extend_reg) end_reg <= end_reg + extra_reg;
  end

  assign taking = take;

  // Stage 0
  reg                 s0_valid_reg;
  reg  [ SMALL_W-1:0] s0_i_reg;
  reg  [ SMALL_W-1:0] s0_q_reg;
  reg  [ANT_BITS-1:0] s0_ant_reg;
  reg  [        31:0] s0_index_reg;
  reg  [        31:0] s0_offset_reg;
  reg                 s0_last_reg;
  reg                 s0_first_reg;
  reg                 s0_tag_reg;
  wire [ SMALL_W-1:0] take_i = reduce(fe_data[15:0], sample_shift);
  wire [ SMALL_W-1:0] take_q = reduce(fe_data[31:16], sample_shift);

  always @(posedge clk) begin
    if (!rst_n) s0_valid_reg <= 1'b0;
    else s0_valid_reg <= take;
  end

  always @(posedge clk) begin
    if (take) begin
      s0_i_reg      <= take_i;
      s0_q_reg      <= take_q;
      s0_ant_reg    <= fe_ant[ANT_BITS-1:0];
      s0_index_reg  <= fe_index;
      s0_offset_reg <= (armed_reg && !track) ? (32'd0 - fft_size) : offset_now;
      s0_last_reg   <= is_highest;
      s0_first_reg  <= first_now;
      s0_tag_reg    <= search_tag_reg;
    end
  end

  // --------------------------------------------------------------------------
  // Delay lines
  // --------------------------------------------------------------------------
  // Each antenna keeps its reduced samples in a ring of 2 N_max, four to a
  // word of one single-port RAM, addressed by the index modulo the ring, so a
  // sample taken for one search serves the next one whatever its N and G.
  // Each taken sample makes at most one access in the take cycle, chosen by
  // its lane k mod 4. Lane 0 writes the gathered word, and lanes 1 to 3 read
  // the words of x(k-N), x(k-G) and x(k-N-G) for the next word.
  localparam integer WORD_ADDR_W = FFT_LOG2_MAX - 1;
  localparam integer SAMPLE_W = 2 * SMALL_W;
  localparam integer WORD_W = 4 * SAMPLE_W;

  wire [            1:0] take_lane = fe_index[1:0];
  wire [WORD_ADDR_W-1:0] take_word = fe_index[FFT_LOG2_MAX:2];
  wire [WORD_ADDR_W-1:0] n_words = fft_size[FFT_LOG2_MAX:2];
  wire [WORD_ADDR_W-1:0] g_words = guard_size[FFT_LOG2_MAX:2];

  // Words behind the taken word, by lane
  reg  [WORD_ADDR_W-1:0] lane_back_reg                        [0:3];
  reg                    guard_four_reg;

  always @(posedge clk) begin
    lane_back_reg[0] <= {{(WORD_ADDR_W - 1) {1'b0}}, 1'b1};
    lane_back_reg[1] <= n_words - 1'b1;
    lane_back_reg[2] <= g_words - 1'b1;
    lane_back_reg[3] <= n_words + g_words - 1'b1;
    guard_four_reg   <= (g_words == {{(WORD_ADDR_W - 1) {1'b0}}, 1'b1});
  end

  // Window-start fetch
  // A tracking search fetches the words of x(q-N) once an untaken beat lies
  // eight periods past q-N, so both words are complete in the RAM.
  reg  [31:0] fetch_from_reg;
  // The low bits of the distance are below the eight-period margin
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] fetch_distance = fe_index - fetch_from_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  wire        fetch_past = lane_beat & ~take & ~fetch_distance[31] & (|fetch_distance[30:3]);

  always @(posedge clk) begin
    if (arm && track) fetch_from_reg <= origin - fft_size;
  end

  wire [   WORD_ADDR_W-1:0] read_addr = take_word - lane_back_reg[take_lane];
  wire [NUM_ANT*WORD_W-1:0] line_word_n;
  wire [NUM_ANT*WORD_W-1:0] line_word_g;
  wire [NUM_ANT*WORD_W-1:0] line_word_ng;
  wire [       NUM_ANT-1:0] line_busy;
  reg                       s2_valid_reg;
  reg  [      ANT_BITS-1:0] s2_ant_reg;
  reg  [              31:0] s2_index_reg;

  genvar line;
  generate
    for (line = 0; line < NUM_ANT; line = line + 1) begin : g_line
      localparam integer LINE = line;
      wire is_line = (fe_ant[ANT_BITS-1:0] == LINE[ANT_BITS-1:0]);

      mrx_sync_cp_line #(
          .FFT_LOG2_MAX(FFT_LOG2_MAX),
          .SAMPLE_W    (SAMPLE_W)
      ) u_line (
          .clk            (clk),
          .rst_n          (rst_n),
          .take           (take & is_line),
          .idle           (~take),
          .take_lane      (take_lane),
          .take_word      (take_word),
          .read_addr      (read_addr),
          .take_sample    ({take_q, take_i}),
          .fetch_arm      (arm),
          .fetch_track    (track),
          .fetch_past     (fetch_past & is_line),
          .fetch_addr     (fetch_from_reg[FFT_LOG2_MAX:2]),
          .fetch_lane_zero(fetch_from_reg[1:0] == 2'd0),
          .stage_valid    (s2_valid_reg && (s2_ant_reg == LINE[ANT_BITS-1:0])),
          .stage_lane     (s2_index_reg[1:0]),
          .guard_four     (guard_four_reg),
          .word_n         (line_word_n[line*WORD_W+:WORD_W]),
          .word_g         (line_word_g[line*WORD_W+:WORD_W]),
          .word_ng        (line_word_ng[line*WORD_W+:WORD_W]),
          .busy           (line_busy[line])
      );
    end
  endgenerate

  // Stages 1 and 2
  reg                s1_valid_reg;
  reg [SAMPLE_W-1:0] s1_sample_reg;
  reg [SAMPLE_W-1:0] s2_sample_reg;
  reg [ANT_BITS-1:0] s1_ant_reg;
  reg [        31:0] s1_index_reg;
  reg                s1_last_reg;
  reg                s2_last_reg;
  reg                s1_first_reg;
  reg                s1_tag_reg;
  reg                s2_first_reg;
  reg                s2_tag_reg;
  reg                s1_add_reg;
  reg                s2_add_reg;
  reg                s1_sub_reg;
  reg                s2_sub_reg;
  reg [        31:0] s1_window_offset_reg;
  reg [        31:0] s2_window_offset_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
      s2_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= s0_valid_reg;
      s2_valid_reg <= s1_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (s0_valid_reg) begin
      s1_sample_reg        <= {s0_q_reg, s0_i_reg};
      s1_ant_reg           <= s0_ant_reg;
      s1_index_reg         <= s0_index_reg;
      s1_last_reg          <= s0_last_reg;
      s1_first_reg         <= s0_first_reg;
      s1_tag_reg           <= s0_tag_reg;
      s1_add_reg           <= ~s0_offset_reg[31];
      s1_sub_reg           <= ~s0_offset_reg[31] & (s0_offset_reg >= guard_size);
      s1_window_offset_reg <= s0_offset_reg - guard_size + 32'd1;
    end
    if (s1_valid_reg) begin
      s2_sample_reg        <= s1_sample_reg;
      s2_ant_reg           <= s1_ant_reg;
      s2_index_reg         <= s1_index_reg;
      s2_last_reg          <= s1_last_reg;
      s2_first_reg         <= s1_first_reg;
      s2_tag_reg           <= s1_tag_reg;
      s2_add_reg           <= s1_add_reg;
      s2_sub_reg           <= s1_sub_reg;
      s2_window_offset_reg <= s1_window_offset_reg;
    end
  end

  // Delayed samples of the stage-2 sample
  wire [          1:0] s2_lane = s2_index_reg[1:0];
  wire [   WORD_W-1:0] word_n = line_word_n[s2_ant_reg*WORD_W+:WORD_W];
  wire [   WORD_W-1:0] word_g = line_word_g[s2_ant_reg*WORD_W+:WORD_W];
  wire [   WORD_W-1:0] word_ng = line_word_ng[s2_ant_reg*WORD_W+:WORD_W];

  // Stage 3
  reg                  s3_valid_reg;
  reg  [4*SMALL_W-1:0] s3_new_reg;
  reg  [4*SMALL_W-1:0] s3_old_reg;
  reg  [         31:0] s3_index_reg;
  reg                  s3_last_reg;
  reg                  s3_first_reg;
  reg                  s3_tag_reg;
  reg                  s3_add_reg;
  reg                  s3_sub_reg;
  reg  [         31:0] s3_window_offset_reg;

  always @(posedge clk) begin
    if (!rst_n) s3_valid_reg <= 1'b0;
    else s3_valid_reg <= s2_valid_reg;
  end

  always @(posedge clk) begin
    if (s2_valid_reg) begin
      s3_new_reg <= {word_n[s2_lane*SAMPLE_W+:SAMPLE_W], s2_sample_reg};
      s3_old_reg <= {word_ng[s2_lane*SAMPLE_W+:SAMPLE_W], word_g[s2_lane*SAMPLE_W+:SAMPLE_W]};
      s3_index_reg <= s2_index_reg;
      s3_last_reg <= s2_last_reg;
      s3_first_reg <= s2_first_reg;
      s3_tag_reg <= s2_tag_reg;
      s3_add_reg <= s2_add_reg;
      s3_sub_reg <= s2_sub_reg;
      s3_window_offset_reg <= s2_window_offset_reg;
    end
  end

  // --------------------------------------------------------------------------
  // Products
  // --------------------------------------------------------------------------
  // The new pair is {x(k-N), x(k)} and the old pair {x(k-N-G), x(k-G)}, each
  // sample {Q, I}
  wire signed [SMALL_W-1:0] new_ai = s3_new_reg[SMALL_W-1:0];
  wire signed [SMALL_W-1:0] new_aq = s3_new_reg[2*SMALL_W-1:SMALL_W];
  wire signed [SMALL_W-1:0] new_bi = s3_new_reg[3*SMALL_W-1:2*SMALL_W];
  wire signed [SMALL_W-1:0] new_bq = s3_new_reg[4*SMALL_W-1:3*SMALL_W];
  wire signed [SMALL_W-1:0] old_ai = s3_old_reg[SMALL_W-1:0];
  wire signed [SMALL_W-1:0] old_aq = s3_old_reg[2*SMALL_W-1:SMALL_W];
  wire signed [SMALL_W-1:0] old_bi = s3_old_reg[3*SMALL_W-1:2*SMALL_W];
  wire signed [SMALL_W-1:0] old_bq = s3_old_reg[4*SMALL_W-1:3*SMALL_W];

  reg                       p_valid_reg;
  reg signed  [ TERM_W-1:0] p_new_reg                                  [0:7];
  reg signed  [ TERM_W-1:0] p_old_reg                                  [0:7];
  reg         [       31:0] p_index_reg;
  reg                       p_last_reg;
  reg                       p_first_reg;
  reg                       p_tag_reg;
  reg                       p_add_reg;
  reg                       p_sub_reg;
  reg         [       31:0] p_window_offset_reg;

  always @(posedge clk) begin
    if (!rst_n) p_valid_reg <= 1'b0;
    else p_valid_reg <= s3_valid_reg;
  end

  always @(posedge clk) begin
    if (s3_valid_reg) begin
      p_new_reg[0]        <= new_ai * new_bi;
      p_new_reg[1]        <= new_aq * new_bq;
      p_new_reg[2]        <= new_aq * new_bi;
      p_new_reg[3]        <= new_ai * new_bq;
      p_new_reg[4]        <= new_ai * new_ai;
      p_new_reg[5]        <= new_aq * new_aq;
      p_new_reg[6]        <= new_bi * new_bi;
      p_new_reg[7]        <= new_bq * new_bq;
      p_old_reg[0]        <= old_ai * old_bi;
      p_old_reg[1]        <= old_aq * old_bq;
      p_old_reg[2]        <= old_aq * old_bi;
      p_old_reg[3]        <= old_ai * old_bq;
      p_old_reg[4]        <= old_ai * old_ai;
      p_old_reg[5]        <= old_aq * old_aq;
      p_old_reg[6]        <= old_bi * old_bi;
      p_old_reg[7]        <= old_bq * old_bq;
      p_index_reg         <= s3_index_reg;
      p_last_reg          <= s3_last_reg;
      p_first_reg         <= s3_first_reg;
      p_tag_reg           <= s3_tag_reg;
      p_add_reg           <= s3_add_reg;
      p_sub_reg           <= s3_sub_reg;
      p_window_offset_reg <= s3_window_offset_reg;
    end
  end

  // Terms entering and leaving the sums
  reg                     t_valid_reg;
  reg signed [TERM_W-1:0] t_new_re_reg;
  reg signed [TERM_W-1:0] t_new_im_reg;
  reg signed [TERM_W-1:0] t_new_energy_reg;
  reg signed [TERM_W-1:0] t_old_re_reg;
  reg signed [TERM_W-1:0] t_old_im_reg;
  reg signed [TERM_W-1:0] t_old_energy_reg;
  reg        [      31:0] t_index_reg;
  reg                     t_last_reg;
  reg                     t_first_reg;
  reg                     t_tag_reg;
  reg        [      31:0] t_window_offset_reg;

  always @(posedge clk) begin
    if (!rst_n) t_valid_reg <= 1'b0;
    else t_valid_reg <= p_valid_reg;
  end

  always @(posedge clk) begin
    if (p_valid_reg) begin
      if (p_add_reg) begin
        t_new_re_reg     <= p_new_reg[0] + p_new_reg[1];
        t_new_im_reg     <= p_new_reg[2] - p_new_reg[3];
        t_new_energy_reg <= p_new_reg[4] + p_new_reg[5] + p_new_reg[6] + p_new_reg[7];
      end else begin
        t_new_re_reg     <= {TERM_W{1'b0}};
        t_new_im_reg     <= {TERM_W{1'b0}};
        t_new_energy_reg <= {TERM_W{1'b0}};
      end
      if (p_sub_reg) begin
        t_old_re_reg     <= p_old_reg[0] + p_old_reg[1];
        t_old_im_reg     <= p_old_reg[2] - p_old_reg[3];
        t_old_energy_reg <= p_old_reg[4] + p_old_reg[5] + p_old_reg[6] + p_old_reg[7];
      end else begin
        t_old_re_reg     <= {TERM_W{1'b0}};
        t_old_im_reg     <= {TERM_W{1'b0}};
        t_old_energy_reg <= {TERM_W{1'b0}};
      end
      t_index_reg         <= p_index_reg;
      t_last_reg          <= p_last_reg;
      t_first_reg         <= p_first_reg;
      t_tag_reg           <= p_tag_reg;
      t_window_offset_reg <= p_window_offset_reg;
    end
  end

  // Candidate m and symbol period l of the period at stage t. The counters
  // restart on every period before the first candidate, and acquisition
  // takes every period of its search, so they advance once per period.
  reg [PHASE_W-1:0] phase_reg;
  reg [SYMBOLS_W-1:0] symbol_reg;
  wire                     phase_counted = ~t_window_offset_reg[31] &
      (phase_reg[PHASE_W-1:ACCUM_ADDR_W] == {(PHASE_W - ACCUM_ADDR_W) {1'b0}}) &
      ({{(24 - PHASE_W) {1'b0}}, phase_reg} < window_length);
  wire symbol_first = (symbol_reg == {SYMBOLS_W{1'b0}});
  wire symbol_final = (symbol_reg == symbol_last);
  wire symbol_early = (symbol_reg < symbol_last);
  wire                     accum_read = accumulate & t_valid_reg & t_last_reg & phase_counted &
      ~symbol_first & (symbol_early | symbol_final);

  always @(posedge clk) begin
    if (!rst_n) begin
      phase_reg  <= {PHASE_W{1'b0}};
      symbol_reg <= {SYMBOLS_W{1'b0}};
    end else if (t_valid_reg && t_last_reg) begin
      if (t_window_offset_reg[31]) begin
        phase_reg  <= {PHASE_W{1'b0}};
        symbol_reg <= {SYMBOLS_W{1'b0}};
      end else if (phase_reg == period_last_reg) begin
        phase_reg <= {PHASE_W{1'b0}};
        if (symbol_reg != {SYMBOLS_W{1'b1}}) symbol_reg <= symbol_reg + 1'b1;
      end else phase_reg <= phase_reg + 1'b1;
    end
  end

  reg                    d_accum_first_reg;
  reg                    d_accum_write_reg;
  reg                    d_accum_in_reg;
  reg [ACCUM_ADDR_W-1:0] d_accum_addr_reg;

  always @(posedge clk) begin
    if (t_valid_reg) begin
      d_accum_first_reg <= symbol_first;
      d_accum_write_reg <= accumulate & phase_counted & symbol_early;
      d_accum_in_reg    <= phase_counted & symbol_final;
      d_accum_addr_reg  <= phase_reg[ACCUM_ADDR_W-1:0];
    end
  end

  reg                   d_valid_reg;
  reg signed [TERM_W:0] d_re_reg;
  reg signed [TERM_W:0] d_im_reg;
  reg signed [TERM_W:0] d_energy_reg;
  reg        [    31:0] d_index_reg;
  reg                   d_last_reg;
  reg                   d_first_reg;
  reg                   d_tag_reg;
  reg        [    31:0] d_window_offset_reg;

  always @(posedge clk) begin
    if (!rst_n) d_valid_reg <= 1'b0;
    else d_valid_reg <= t_valid_reg;
  end

  always @(posedge clk) begin
    if (t_valid_reg) begin
      d_re_reg            <= t_new_re_reg - t_old_re_reg;
      d_im_reg            <= t_new_im_reg - t_old_im_reg;
      d_energy_reg        <= t_new_energy_reg - t_old_energy_reg;
      d_index_reg         <= t_index_reg;
      d_last_reg          <= t_last_reg;
      d_first_reg         <= t_first_reg;
      d_tag_reg           <= t_tag_reg;
      d_window_offset_reg <= t_window_offset_reg;
    end
  end

  // --------------------------------------------------------------------------
  // Running sums over G samples and antennas
  // --------------------------------------------------------------------------
  reg sum_valid_reg;
  reg signed [SUM_W-1:0] sum_re_reg;
  reg signed [SUM_W-1:0] sum_im_reg;
  reg signed [SUM_W-1:0] sum_energy_reg;
  reg [31:0] sum_index_reg;
  reg [31:0] sum_window_offset_reg;
  reg sum_tag_reg;
  reg sum_accum_first_reg;
  reg sum_accum_write_reg;
  reg sum_accum_in_reg;
  reg [ACCUM_ADDR_W-1:0] sum_accum_addr_reg;

  wire signed [SUM_W-1:0] d_re_wide = {{(SUM_W - TERM_W - 1) {d_re_reg[TERM_W]}}, d_re_reg};
  wire signed [SUM_W-1:0] d_im_wide = {{(SUM_W - TERM_W - 1) {d_im_reg[TERM_W]}}, d_im_reg};
  wire signed [SUM_W-1:0] d_energy_wide = {
    {(SUM_W - TERM_W - 1) {d_energy_reg[TERM_W]}}, d_energy_reg
  };

  always @(posedge clk) begin
    if (!rst_n) sum_valid_reg <= 1'b0;
    else sum_valid_reg <= d_valid_reg & d_last_reg;
  end

  // The first beat of a search starts the sums from zero
  always @(posedge clk) begin
    if (d_valid_reg) begin
      sum_re_reg            <= (d_first_reg ? {SUM_W{1'b0}} : sum_re_reg) + d_re_wide;
      sum_im_reg            <= (d_first_reg ? {SUM_W{1'b0}} : sum_im_reg) + d_im_wide;
      sum_energy_reg        <= (d_first_reg ? {SUM_W{1'b0}} : sum_energy_reg) + d_energy_wide;
      sum_index_reg         <= d_index_reg;
      sum_window_offset_reg <= d_window_offset_reg;
      sum_tag_reg           <= d_tag_reg;
      sum_accum_first_reg   <= d_accum_first_reg;
      sum_accum_write_reg   <= d_accum_write_reg;
      sum_accum_in_reg      <= d_accum_in_reg;
      sum_accum_addr_reg    <= d_accum_addr_reg;
    end
  end

  // --------------------------------------------------------------------------
  // Metric
  // --------------------------------------------------------------------------
  function automatic [15:0] saturate16(input [SUM_W-1:0] value);
    begin
      if (!value[SUM_W-1] && value[SUM_W-2:15] != {(SUM_W - 16) {1'b0}}) saturate16 = 16'h7fff;
      else if (value[SUM_W-1] && value[SUM_W-2:15] != {(SUM_W - 16) {1'b1}}) saturate16 = 16'h8000;
      else saturate16 = value[15:0];
    end
  endfunction

  wire signed [SUM_W-1:0] scaled_re = sum_re_reg >>> metric_shift;
  wire signed [SUM_W-1:0] scaled_im = sum_im_reg >>> metric_shift;
  wire signed [SUM_W-1:0] scaled_energy = sum_energy_reg >>> (metric_shift + 5'd1);
  wire        [     15:0] energy_unsigned = (scaled_energy[SUM_W-1:16] != {(SUM_W - 16) {1'b0}}) ?
                                            16'hffff : scaled_energy[15:0];
  wire window_in = ~sum_window_offset_reg[31] & (sum_window_offset_reg < {8'd0, window_length});
  wire window_last = (sum_window_offset_reg == {8'd0, window_length} - 32'd1);

  reg scale_valid_reg;
  reg [15:0] scale_re_reg;
  reg [15:0] scale_im_reg;
  reg [15:0] scale_energy_reg;
  reg [31:0] scale_index_reg;
  reg scale_tag_reg;
  reg scale_in_reg;
  reg scale_last_reg;
  reg scale_first_reg;
  reg scale_write_reg;
  reg [ACCUM_ADDR_W-1:0] scale_addr_reg;

  always @(posedge clk) begin
    if (!rst_n) scale_valid_reg <= 1'b0;
    else scale_valid_reg <= sum_valid_reg;
  end

  always @(posedge clk) begin
    if (sum_valid_reg) begin
      scale_re_reg     <= saturate16(scaled_re);
      scale_im_reg     <= saturate16(scaled_im);
      scale_energy_reg <= energy_unsigned;
      scale_index_reg  <= sum_index_reg;
      scale_tag_reg    <= sum_tag_reg;
      scale_in_reg     <= accumulate ? sum_accum_in_reg : window_in;
      scale_last_reg   <= accumulate ? (sum_window_offset_reg == last_offset_reg) : window_last;
      scale_first_reg  <= ~accumulate | sum_accum_first_reg;
      scale_write_reg  <= sum_accum_write_reg;
      scale_addr_reg   <= sum_accum_addr_reg;
    end
  end

  // --------------------------------------------------------------------------
  // Sums of the earlier symbol periods
  // --------------------------------------------------------------------------
  // Each entry holds the running Ps and Es of one candidate, {E, Q, I}. A
  // read issued at stage t lands as its period reaches the accumulate stage,
  // and the next access to the entry comes a whole symbol period later.
  wire [3*ACCUM_W-1:0] accum_rdata;
  wire signed [ACCUM_W-1:0] accum_re = scale_first_reg ? {ACCUM_W{1'b0}} : accum_rdata[0+:ACCUM_W];
  wire signed [ACCUM_W-1:0] accum_im = scale_first_reg ? {ACCUM_W{1'b0}} : accum_rdata[ACCUM_W+:ACCUM_W];
  wire        [ACCUM_W-1:0] accum_energy = scale_first_reg ? {ACCUM_W{1'b0}} :
      accum_rdata[2*ACCUM_W+:ACCUM_W];
  wire signed [ACCUM_W-1:0] total_re = {{(ACCUM_W - 16) {scale_re_reg[15]}}, scale_re_reg} + accum_re;
  wire signed [ACCUM_W-1:0] total_im = {{(ACCUM_W - 16) {scale_im_reg[15]}}, scale_im_reg} + accum_im;
  wire [ACCUM_W-1:0] total_energy = {{(ACCUM_W - 16) {1'b0}}, scale_energy_reg} + accum_energy;

  mrx_ram_1r1w #(
      .DATA_W(3 * ACCUM_W),
      .DEPTH (ACCUM_DEPTH)
  ) u_accum (
      .clk      (clk),
      .wr_enable(scale_valid_reg & scale_write_reg),
      .wr_addr  (scale_addr_reg),
      .wr_data  ({total_energy, total_im, total_re}),
      .rd_enable(accum_read),
      .rd_addr  (phase_reg[ACCUM_ADDR_W-1:0]),
      .rd_data  (accum_rdata)
  );

  function automatic [15:0] saturate_total(input [ACCUM_W-1:0] value);
    begin
      if (!value[ACCUM_W-1] && value[ACCUM_W-2:15] != {(ACCUM_W - 16) {1'b0}})
        saturate_total = 16'h7fff;
      else if (value[ACCUM_W-1] && value[ACCUM_W-2:15] != {(ACCUM_W - 16) {1'b1}})
        saturate_total = 16'h8000;
      else saturate_total = value[15:0];
    end
  endfunction

  wire [15:0] energy_total = (total_energy[ACCUM_W-1:16] != {(ACCUM_W - 16) {1'b0}}) ? 16'hffff :
      total_energy[15:0];

  reg vector_valid_reg;
  reg [15:0] vector_re_reg;
  reg [15:0] vector_im_reg;
  reg [TAG_W-1:0] vector_tag_reg;

  always @(posedge clk) begin
    if (!rst_n) vector_valid_reg <= 1'b0;
    else vector_valid_reg <= scale_valid_reg;
  end

  always @(posedge clk) begin
    if (scale_valid_reg) begin
      vector_re_reg <= saturate_total(total_re);
      vector_im_reg <= saturate_total(total_im);
      vector_tag_reg <= {
        scale_tag_reg, scale_last_reg, scale_in_reg, energy_total, scale_index_reg
      };
    end
  end

  wire             polar_valid;
  wire [     15:0] polar_magnitude;
  wire [     15:0] polar_angle;
  wire [TAG_W-1:0] polar_tag;

  /* verilator lint_off PINCONNECTEMPTY */
  mrx_cordic #(
      .WIDTH  (16),
      .ANGLE_W(16),
      .STAGES (16),
      .TAG_W  (TAG_W)
  ) u_polar (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (vector_valid_reg),
      .in_vectoring(1'b1),
      .in_x        (vector_re_reg),
      .in_y        (vector_im_reg),
      .in_angle    (16'd0),
      .in_tag      (vector_tag_reg),
      .out_valid   (polar_valid),
      .out_x       (polar_magnitude),
      .out_y       (),
      .out_angle   (polar_angle),
      .out_tag     (polar_tag)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Threshold against half the energy
  reg        limit_valid_reg;
  reg [31:0] limit_reg;
  reg [15:0] limit_magnitude_reg;
  reg [15:0] limit_angle_reg;
  reg [31:0] limit_index_reg;
  reg        limit_in_reg;
  reg        limit_last_reg;
  reg        limit_tag_reg;

  always @(posedge clk) begin
    if (!rst_n) limit_valid_reg <= 1'b0;
    else limit_valid_reg <= polar_valid;
  end

  always @(posedge clk) begin
    if (polar_valid) begin
      limit_reg           <= polar_tag[47:32] * threshold;
      limit_magnitude_reg <= polar_magnitude;
      limit_angle_reg     <= polar_angle;
      limit_index_reg     <= polar_tag[31:0];
      limit_in_reg        <= polar_tag[48];
      limit_last_reg      <= polar_tag[49];
      limit_tag_reg       <= polar_tag[50];
    end
  end

  // --------------------------------------------------------------------------
  // Peak search
  // --------------------------------------------------------------------------
  reg seen_reg;
  wire limit_current = (limit_tag_reg == search_tag_reg);
  wire better = limit_current & limit_in_reg & (!seen_reg | (limit_magnitude_reg > peak_magnitude));

  always @(posedge clk) begin
    if (!rst_n || arm) begin
      seen_reg <= 1'b0;
      done     <= 1'b0;
      found    <= 1'b0;
    end else begin
      done <= limit_valid_reg & limit_last_reg & limit_current;
      if (limit_valid_reg && better) begin
        seen_reg <= 1'b1;
        found    <= ({limit_magnitude_reg, 16'd0} >= limit_reg);
      end
    end
  end

  // Peak, reset because status words read it
  always @(posedge clk) begin
    if (!rst_n) begin
      peak_index     <= 32'd0;
      peak_magnitude <= 16'd0;
      peak_angle     <= 16'd0;
    end else if (limit_valid_reg && better) begin
      peak_index     <= limit_index_reg;
      peak_magnitude <= limit_magnitude_reg;
      peak_angle     <= limit_angle_reg;
    end
  end

  always @(posedge clk) begin
    if (limit_valid_reg && limit_last_reg && limit_current) done_index <= limit_index_reg;
  end

  // --------------------------------------------------------------------------
  // Activity
  // --------------------------------------------------------------------------
  reg [INFLIGHT_W-1:0] inflight_reg;

  always @(posedge clk) begin
    if (!rst_n) inflight_reg <= {INFLIGHT_W{1'b0}};
    else
      inflight_reg <= inflight_reg + {{(INFLIGHT_W - 1) {1'b0}}, vector_valid_reg} -
                         {{(INFLIGHT_W - 1) {1'b0}}, polar_valid};
  end

  assign busy = arm | (|line_busy) | s0_valid_reg | s1_valid_reg | s2_valid_reg | s3_valid_reg |
                p_valid_reg | t_valid_reg | d_valid_reg | sum_valid_reg | scale_valid_reg |
                vector_valid_reg |
                (inflight_reg != {INFLIGHT_W{1'b0}}) | limit_valid_reg | done;

endmodule
