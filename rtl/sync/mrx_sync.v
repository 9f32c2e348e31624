// ============================================================================
// mrx_sync.v : frame acquisition and tracking by CP and sequence
// ============================================================================

`include "mrx_defs.vh"

module mrx_sync #(
    parameter integer NUM_ANT      = 4,
    parameter integer FFT_LOG2_MAX = 12
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         scan_enable,
    input  wire                            cfg_framing_en,
    input  wire                            cfg_track_en,
    input  wire [   `MRX_SYNC_SHIFT_W-1:0] cfg_cp_shift,
    input  wire [   `MRX_SYNC_SHIFT_W-1:0] cfg_cp_metric_shift,
    input  wire [   `MRX_SYNC_SHIFT_W-1:0] cfg_xc_shift,
    input  wire [             NUM_ANT-1:0] cfg_ant_mask,
    input  wire [ `MRX_SYNC_PERIODS_W-1:0] cfg_cp_window,
    input  wire [ `MRX_SYNC_SYMBOLS_W-1:0] cfg_cp_symbols,
    input  wire [  `MRX_SYNC_THRESH_W-1:0] cfg_cp_thresh,
    input  wire [ `MRX_SYNC_PERIODS_W-1:0] cfg_xc_start,
    input  wire [ `MRX_SYNC_PERIODS_W-1:0] cfg_xc_window,
    input  wire [  `MRX_SYNC_THRESH_W-1:0] cfg_xc_thresh,
    input  wire [ `MRX_SYNC_PERIODS_W-1:0] cfg_frame_timeout,
    input  wire [    `MRX_SYNC_HALF_W-1:0] cfg_track_cp_window,
    input  wire [    `MRX_SYNC_HALF_W-1:0] cfg_track_xc_window,
    input  wire [    `MRX_SYNC_GAIN_W-1:0] cfg_freq_p,
    input  wire [    `MRX_SYNC_GAIN_W-1:0] cfg_freq_i,
    input  wire [   `MRX_SYNC_LIMIT_W-1:0] cfg_step_limit,
    input  wire [   `MRX_SYNC_LIMIT_W-1:0] cfg_track_lost,
    output wire [   `MRX_SYNC_STATE_W-1:0] sts_state,
    output wire [`MRX_SYNC_ATTEMPTS_W-1:0] sts_attempts,
    output wire [        `MRX_INDEX_W-1:0] sts_cp_peak,
    output wire [        `MRX_ANGLE_W-1:0] sts_cp_magnitude,
    output wire [        `MRX_ANGLE_W-1:0] sts_cp_angle,
    output wire [        `MRX_INDEX_W-1:0] sts_xc_peak,
    output wire [                    31:0] sts_xc_metric,
    output wire [  `MRX_SYNC_ENERGY_W-1:0] sts_xc_energy,
    output wire [        `MRX_ANGLE_W-1:0] sts_coarse_angle,
    output wire [                    15:0] sts_integer_offset,
    output wire [     `MRX_NCO_FREQ_W-1:0] sts_correction,
    output wire [        `MRX_INDEX_W-1:0] sts_start,
    output wire [                    31:0] sts_track_time,
    output wire [   `MRX_SYNC_TRACK_W-1:0] sts_track_count,
    output wire [                    31:0] sts_track_freq,
    output wire [        `MRX_INDEX_W-1:0] sts_track_symbol,
    output wire [                    31:0] sts_track_xc,
    output wire [  `MRX_NUM_EVENTS-1:0] events,
    output wire [                  1:0] gate_en,
    input  wire                         tbl_req_valid,
    input  wire                         tbl_req_write,
    input  wire                         tbl_req_bank,
    input  wire [    `MRX_TBL_ID_W-1:0] tbl_req_id,
    input  wire [  `MRX_TBL_ADDR_W-1:0] tbl_req_addr,
    input  wire [                 31:0] tbl_req_wdata,
    output wire                         tbl_rsp_valid,
    output wire [                 31:0] tbl_rsp_rdata,
    input  wire                         fe_valid,
    input  wire [       `MRX_ANT_W-1:0] fe_ant,
    input  wire [     `MRX_INDEX_W-1:0] fe_index,
    input  wire [    `MRX_SAMPLE_W-1:0] fe_data,
    input  wire [          NUM_ANT-1:0] fe_running,
    input  wire [                  3:0] srch_fft_log2,
    input  wire [                  1:0] srch_guard,
    input  wire                         srch_bank,
    input  wire [                 15:0] srch_frame_offset,
    input  wire [                  8:0] srch_seq_len,
    input  wire                         cp_framing,
    // Frame ends are seen through cp_framing falling
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                         cp_frame_end,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [                  8:0] act_num_symbols,
    output reg                          sync_start_valid,
    output reg  [     `MRX_INDEX_W-1:0] sync_start_index,
    output wire                         sync_step_valid,
    output wire [                  1:0] sync_step,
    output reg                          sync_nco_valid,
    output reg  [                 31:0] sync_nco_delta
);

  // --------------------------------------------------------------------------
  // Control words
  // --------------------------------------------------------------------------
  localparam integer SEQ_TAPS = 256;

  wire               framing_enable = cfg_framing_en;
  wire               track_enable = cfg_track_en;
  wire [        3:0] cp_sample_shift = cfg_cp_shift;
  wire [        3:0] cp_metric_shift = cfg_cp_metric_shift;
  wire [        3:0] xc_sample_shift = cfg_xc_shift;
  wire [NUM_ANT-1:0] ant_mask = cfg_ant_mask;
  wire [       23:0] cp_window = cfg_cp_window;
  wire [       15:0] cp_threshold = cfg_cp_thresh;
  wire [       23:0] xc_start_offset = cfg_xc_start;
  wire [       23:0] xc_window = cfg_xc_window;
  wire [       15:0] xc_threshold = cfg_xc_thresh;
  wire [       23:0] frame_timeout = cfg_frame_timeout;
  wire [       11:0] track_cp_half = cfg_track_cp_window;
  wire [       11:0] track_xc_half = cfg_track_xc_window;
  wire [        3:0] freq_p_shift = cfg_freq_p;
  wire [        3:0] freq_i_shift = cfg_freq_i;
  wire [        7:0] step_limit = cfg_step_limit;
  wire [        7:0] lost_limit = cfg_track_lost;

  // --------------------------------------------------------------------------
  // Acquisition states
  // --------------------------------------------------------------------------
  localparam [3:0] STATE_IDLE = 4'd0;
  localparam [3:0] STATE_START = 4'd1;
  localparam [3:0] STATE_CP = 4'd2;
  localparam [3:0] STATE_XC = 4'd3;
  localparam [3:0] STATE_FREQ = 4'd4;
  localparam [3:0] STATE_ROUND = 4'd5;
  localparam [3:0] STATE_APPLY = 4'd6;
  localparam [3:0] STATE_WAIT = 4'd7;
  localparam [3:0] STATE_FRAMING = 4'd8;

  reg [3:0] state_reg;
  reg [3:0] fft_log2_reg;
  reg [1:0] guard_reg;
  reg bank_reg;
  reg [15:0] frame_offset_reg;
  reg [8:0] seq_len_reg;
  reg [31:0] correction_reg;
  reg [31:0] xc_start_reg;
  reg [15:0] integer_offset_reg;
  reg [15:0] coarse_angle_reg;
  reg [15:0] attempts_reg;
  reg found_event_reg;
  reg cp_arm_reg;
  reg xc_arm_reg;
  reg freq_start_reg;
  reg timeout_reg;

  wire cp_busy;
  wire cp_done;
  wire cp_found;
  wire [31:0] cp_peak_index;
  wire [15:0] cp_peak_magnitude;
  wire [15:0] cp_peak_angle;
  wire [31:0] cp_done_index;
  wire xc_busy;
  wire xc_done;
  wire [31:0] xc_peak_index;
  wire [31:0] xc_peak_metric;
  wire [17:0] xc_peak_energy;
  wire xc_freq_done;
  wire xc_found;
  wire [15:0] xc_coarse_angle;
  // The CP gate opens on cp_in_beat_reg, so the autocorrelator's own take
  // signal is not used here
  /* verilator lint_off UNUSEDSIGNAL */
  wire cp_taking;
  /* verilator lint_on UNUSEDSIGNAL */
  wire track_active;
  wire track_cp_arm;
  wire [31:0] track_cp_origin;
  wire [23:0] track_cp_window;
  wire [3:0] track_cp_fft_log2;
  wire [1:0] track_cp_guard;
  wire track_cp_sample_enable;
  wire track_xc_arm;
  wire [31:0] track_xc_start;
  wire [23:0] track_xc_window;
  wire track_xc_bank;
  wire [8:0] track_xc_seq_len;
  wire track_xc_freq_start;
  wire track_nco_valid;
  wire [31:0] track_nco_delta;
  wire track_lost;
  wire [31:0] track_status_time;
  wire [31:0] track_status_count;
  wire [31:0] track_status_freq;
  wire [31:0] track_status_symbol;
  wire [31:0] track_status_xc;

  // Fractional offset is angle/2pi subcarriers, so the frequency word moves
  // by angle * 2^(16 - log2 N)
  // Products are formed wide and cut to the 32-bit frequency word
  /* verilator lint_off UNUSEDSIGNAL */
  wire [47:0] fraction_wide = {{32{cp_peak_angle[15]}}, cp_peak_angle} << (5'd16 - {1'b0, fft_log2_reg});

  // Coarse offset is angle * N / 2^21 subcarriers, rounded half up
  wire [4:0] coarse_shift = 5'd21 - {1'b0, fft_log2_reg};
  wire signed [16:0] coarse_biased = $signed(
      {coarse_angle_reg[15], coarse_angle_reg}
  ) + $signed(
      17'd1 << (coarse_shift - 5'd1)
  );
  wire signed [16:0] coarse_integer = coarse_biased >>> coarse_shift;
  wire [47:0] integer_wide = {{32{integer_offset_reg[15]}}, integer_offset_reg} << (6'd32 - {2'd0, fft_log2_reg});
  /* verilator lint_on UNUSEDSIGNAL */
  wire [31:0] sequence_end = xc_peak_index - SEQ_TAPS + {23'd0, seq_len_reg};
  wire [31:0] start_distance = fe_index - sync_start_index;

  // XC_PEAK is registered, because the add would otherwise end at the port
  reg [31:0] xc_peak_status_reg;
  always @(posedge clk) begin
    if (!rst_n) xc_peak_status_reg <= 32'd0;
    else xc_peak_status_reg <= sequence_end;
  end

  // Armed only in WAIT, because the APPLY cycle still compares against the
  // start index of the previous attempt
  wire wait_timeout = (state_reg == STATE_WAIT) & fe_valid & ~start_distance[31] &
      (start_distance > {8'd0, frame_timeout});

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg          <= STATE_IDLE;
      correction_reg     <= 32'd0;
      sync_nco_valid     <= 1'b0;
      sync_nco_delta     <= 32'd0;
      sync_start_valid   <= 1'b0;
      found_event_reg    <= 1'b0;
      cp_arm_reg         <= 1'b0;
      xc_arm_reg         <= 1'b0;
      freq_start_reg     <= 1'b0;
      attempts_reg       <= 16'd0;
      timeout_reg        <= 1'b0;
      coarse_angle_reg   <= 16'd0;
      integer_offset_reg <= 16'd0;
      sync_start_index   <= 32'd0;
    end else begin
      sync_nco_valid   <= 1'b0;
      sync_start_valid <= 1'b0;
      found_event_reg  <= 1'b0;
      cp_arm_reg       <= 1'b0;
      xc_arm_reg       <= 1'b0;
      freq_start_reg   <= 1'b0;
      timeout_reg      <= wait_timeout;
      if (track_nco_valid) begin
        correction_reg <= track_nco_delta;
        sync_nco_valid <= 1'b1;
        sync_nco_delta <= track_nco_delta;
      end
      if (!framing_enable) state_reg <= STATE_IDLE;
      else begin
        case (state_reg)
          STATE_IDLE: state_reg <= STATE_START;
          STATE_START: begin
            correction_reg <= 32'd0;
            sync_nco_valid <= 1'b1;
            sync_nco_delta <= 32'd0;
            cp_arm_reg     <= 1'b1;
            attempts_reg   <= attempts_reg + 1'b1;
            state_reg      <= STATE_CP;
          end
          STATE_CP:
          if (cp_done) begin
            if (cp_found) begin
              correction_reg <= correction_reg + fraction_wide[31:0];
              sync_nco_valid <= 1'b1;
              sync_nco_delta <= correction_reg + fraction_wide[31:0];
              xc_start_reg   <= cp_done_index + {8'd0, xc_start_offset};
              xc_arm_reg     <= 1'b1;
              state_reg      <= STATE_XC;
            end else state_reg <= STATE_START;
          end
          STATE_XC:
          if (xc_done) begin
            freq_start_reg <= 1'b1;
            state_reg      <= STATE_FREQ;
          end
          STATE_FREQ:
          if (xc_freq_done) begin
            if (xc_found) begin
              coarse_angle_reg <= xc_coarse_angle;
              state_reg        <= STATE_ROUND;
            end else state_reg <= STATE_START;
          end
          STATE_ROUND: begin
            integer_offset_reg <= coarse_integer[15:0];
            state_reg          <= STATE_APPLY;
          end
          STATE_APPLY: begin
            correction_reg   <= correction_reg + integer_wide[31:0];
            sync_nco_valid   <= 1'b1;
            sync_nco_delta   <= correction_reg + integer_wide[31:0];
            sync_start_valid <= 1'b1;
            sync_start_index <= sequence_end + {{16{frame_offset_reg[15]}}, frame_offset_reg};
            found_event_reg  <= 1'b1;
            state_reg        <= STATE_WAIT;
          end
          STATE_WAIT:
          if (cp_framing) state_reg <= STATE_FRAMING;
          else if (timeout_reg) state_reg <= STATE_START;
          STATE_FRAMING: if (!cp_framing) state_reg <= STATE_START;
          default: state_reg <= STATE_IDLE;
        endcase
      end
    end
  end

  // Search set held for one attempt. SEQ_LEN resets to SEQ_TAPS, so that
  // XC_PEAK reads zero beside the reset peak index.
  always @(posedge clk) begin
    if (!rst_n) seq_len_reg <= SEQ_TAPS[8:0];
    else if (state_reg == STATE_START) seq_len_reg <= srch_seq_len;
  end

  always @(posedge clk) begin
    if (state_reg == STATE_START) begin
      fft_log2_reg     <= srch_fft_log2;
      guard_reg        <= srch_guard;
      bank_reg         <= srch_bank;
      frame_offset_reg <= srch_frame_offset;
    end
  end

  // --------------------------------------------------------------------------
  // CP autocorrelator inputs, one clock late
  // --------------------------------------------------------------------------
  // Every input of the CP autocorrelator passes one register on the free
  // clock, so it runs exactly as before, a clock later. Its gate then opens
  // on cp_in_beat_reg, the lane and window test of the beat taken a clock early,
  // instead of on the window test of the beat itself.
  localparam integer ANT_BITS = (NUM_ANT > 2) ? 2 : 1;

  wire [NUM_ANT-1:0] cp_lanes = ant_mask & fe_running;
  wire cp_beat = ((state_reg == STATE_CP) | track_active) & fe_valid &
      cp_lanes[fe_ant[ANT_BITS-1:0]] & (~track_active | track_cp_sample_enable);

  reg                     cp_in_arm_reg;
  reg                     cp_in_beat_reg;
  reg                     cp_in_valid_reg;
  reg                     cp_in_enable_reg;
  reg                     cp_in_track_reg;
  reg                     cp_in_sample_reg;
  reg [             31:0] cp_in_origin_reg;
  reg [              3:0] cp_in_fft_log2_reg;
  reg [              1:0] cp_in_guard_reg;
  reg [             23:0] cp_in_window_reg;
  reg [      NUM_ANT-1:0] cp_in_ant_mask_reg;
  reg [   `MRX_ANT_W-1:0] cp_in_ant_reg;
  reg [ `MRX_INDEX_W-1:0] cp_in_index_reg;
  reg [`MRX_SAMPLE_W-1:0] cp_in_data_reg;
  reg [      NUM_ANT-1:0] cp_in_running_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      cp_in_arm_reg    <= 1'b0;
      cp_in_beat_reg   <= 1'b0;
      cp_in_valid_reg  <= 1'b0;
      cp_in_enable_reg <= 1'b0;
      cp_in_track_reg  <= 1'b0;
      cp_in_sample_reg <= 1'b0;
    end else begin
      cp_in_arm_reg    <= cp_arm_reg | track_cp_arm;
      cp_in_beat_reg   <= cp_beat;
      cp_in_valid_reg  <= fe_valid;
      cp_in_enable_reg <= (state_reg == STATE_CP) | track_active;
      cp_in_track_reg  <= track_active;
      cp_in_sample_reg <= track_cp_sample_enable;
    end
  end

  always @(posedge clk) begin
    cp_in_origin_reg   <= track_cp_origin;
    cp_in_fft_log2_reg <= track_active ? track_cp_fft_log2 : fft_log2_reg;
    cp_in_guard_reg    <= track_active ? track_cp_guard : guard_reg;
    cp_in_window_reg   <= track_active ? track_cp_window : cp_window;
    cp_in_ant_mask_reg <= ant_mask;
    if (fe_valid) begin
      cp_in_ant_reg     <= fe_ant;
      cp_in_index_reg   <= fe_index;
      cp_in_data_reg    <= fe_data;
      cp_in_running_reg <= fe_running;
    end
  end

  // --------------------------------------------------------------------------
  // Clock gates
  // --------------------------------------------------------------------------
  wire xc_arm = xc_arm_reg | track_xc_arm;
  wire freq_start = freq_start_reg | track_xc_freq_start;
  wire cp_enable = ~rst_n | cp_in_arm_reg | cp_busy | cp_in_beat_reg;
  wire xc_enable = ~rst_n | xc_arm | xc_busy | freq_start;
  wire cp_gated_clk;
  wire xc_gated_clk;

  mrx_clock_gate u_cp_gate (
      .clk        (clk),
      .enable     (cp_enable),
      .test_enable(scan_enable),
      .gated_clk  (cp_gated_clk)
  );

  mrx_clock_gate u_xc_gate (
      .clk        (clk),
      .enable     (xc_enable),
      .test_enable(scan_enable),
      .gated_clk  (xc_gated_clk)
  );

  assign gate_en = {xc_enable, cp_enable};

  // --------------------------------------------------------------------------
  // Correlators
  // --------------------------------------------------------------------------
  mrx_sync_cp #(
      .NUM_ANT     (NUM_ANT),
      .FFT_LOG2_MAX(FFT_LOG2_MAX)
  ) u_cp (
      .clk           (cp_gated_clk),
      .rst_n         (rst_n),
      .arm           (cp_in_arm_reg),
      .enable        (cp_in_enable_reg),
      .track         (cp_in_track_reg),
      .origin        (cp_in_origin_reg),
      .sample_enable (cp_in_sample_reg),
      .fft_log2      (cp_in_fft_log2_reg),
      .guard         (cp_in_guard_reg),
      .sample_shift  (cp_sample_shift),
      .metric_shift  (cp_metric_shift),
      .window_length (cp_in_window_reg),
      .symbols       (cfg_cp_symbols),
      .threshold     (cp_threshold),
      .ant_mask      (cp_in_ant_mask_reg),
      .fe_valid      (cp_in_valid_reg),
      .fe_ant        (cp_in_ant_reg),
      .fe_index      (cp_in_index_reg),
      .fe_data       (cp_in_data_reg),
      .fe_running    (cp_in_running_reg),
      .taking        (cp_taking),
      .busy          (cp_busy),
      .done          (cp_done),
      .found         (cp_found),
      .peak_index    (cp_peak_index),
      .peak_magnitude(cp_peak_magnitude),
      .peak_angle    (cp_peak_angle),
      .done_index    (cp_done_index)
  );

  mrx_sync_xc #(
      .NUM_ANT(NUM_ANT)
  ) u_xc (
      .clk          (xc_gated_clk),
      .intake_clk   (clk),
      .rst_n        (rst_n),
      .arm          (xc_arm),
      .enable       ((state_reg == STATE_XC) | track_active),
      .start_index  (track_active ? track_xc_start : xc_start_reg),
      .bank         (track_active ? track_xc_bank : bank_reg),
      .seq_len      (track_active ? track_xc_seq_len : seq_len_reg),
      .sample_shift (xc_sample_shift),
      .window_length(track_active ? track_xc_window : xc_window),
      .threshold    (xc_threshold),
      .ant_mask     (ant_mask),
      .fe_valid     (fe_valid),
      .fe_ant       (fe_ant),
      .fe_index     (fe_index),
      .fe_data      (fe_data),
      .fe_running   (fe_running),
      .freq_start   (freq_start),
      .tbl_req_valid(tbl_req_valid),
      .tbl_req_write(tbl_req_write),
      .tbl_req_bank (tbl_req_bank),
      .tbl_req_id   (tbl_req_id),
      .tbl_req_addr (tbl_req_addr),
      .tbl_req_wdata(tbl_req_wdata),
      .tbl_rsp_valid(tbl_rsp_valid),
      .tbl_rsp_rdata(tbl_rsp_rdata),
      .busy         (xc_busy),
      .done         (xc_done),
      .peak_index   (xc_peak_index),
      .peak_metric  (xc_peak_metric),
      .peak_energy  (xc_peak_energy),
      .freq_done    (xc_freq_done),
      .found        (xc_found),
      .coarse_angle (xc_coarse_angle)
  );

  // --------------------------------------------------------------------------
  // Tracking
  // --------------------------------------------------------------------------
  wire track_run = framing_enable & track_enable &
                   ((state_reg == STATE_WAIT) | (state_reg == STATE_FRAMING));

  mrx_sync_track u_track (
      .clk              (clk),
      .rst_n            (rst_n),
      .run              (track_run),
      .start            (sync_start_valid),
      .start_index      (sync_start_index),
      .start_fft_log2   (fft_log2_reg),
      .start_guard      (guard_reg),
      .start_correction (correction_reg),
      .cp_half          (track_cp_half),
      .xc_half          (track_xc_half),
      .freq_p_shift     (freq_p_shift),
      .freq_i_shift     (freq_i_shift),
      .step_limit       (step_limit),
      .lost_limit       (lost_limit),
      .act_num_symbols  (act_num_symbols),
      .srch_fft_log2    (srch_fft_log2),
      .srch_guard       (srch_guard),
      .srch_bank        (srch_bank),
      .srch_frame_offset(srch_frame_offset),
      .srch_seq_len     (srch_seq_len),
      .fe_valid         (fe_valid),
      .fe_index         (fe_index),
      .cp_arm           (track_cp_arm),
      .cp_origin        (track_cp_origin),
      .cp_window        (track_cp_window),
      .cp_fft_log2      (track_cp_fft_log2),
      .cp_guard         (track_cp_guard),
      .cp_sample_enable (track_cp_sample_enable),
      .cp_done          (cp_done),
      .cp_found         (cp_found),
      .cp_peak_index    (cp_peak_index),
      .cp_peak_angle    (cp_peak_angle),
      .xc_arm           (track_xc_arm),
      .xc_start         (track_xc_start),
      .xc_window        (track_xc_window),
      .xc_bank          (track_xc_bank),
      .xc_seq_len       (track_xc_seq_len),
      .xc_freq_start    (track_xc_freq_start),
      .xc_done          (xc_done),
      .xc_freq_done     (xc_freq_done),
      .xc_found         (xc_found),
      .xc_peak_index    (xc_peak_index),
      .step_valid       (sync_step_valid),
      .step             (sync_step),
      .nco_valid        (track_nco_valid),
      .nco_delta        (track_nco_delta),
      .lost             (track_lost),
      .active           (track_active),
      .status_time      (track_status_time),
      .status_count     (track_status_count),
      .status_freq      (track_status_freq),
      .status_symbol    (track_status_symbol),
      .status_xc        (track_status_xc)
  );

  // --------------------------------------------------------------------------
  // Status and events
  // --------------------------------------------------------------------------
  assign sts_state          = state_reg;
  assign sts_attempts       = attempts_reg;
  assign sts_cp_peak        = cp_peak_index;
  assign sts_cp_magnitude   = cp_peak_magnitude;
  assign sts_cp_angle       = cp_peak_angle;
  assign sts_xc_peak        = xc_peak_status_reg;
  assign sts_xc_metric      = xc_peak_metric;
  assign sts_xc_energy      = xc_peak_energy;
  assign sts_coarse_angle   = coarse_angle_reg;
  assign sts_integer_offset = integer_offset_reg;
  assign sts_correction     = correction_reg;
  assign sts_start          = sync_start_index;
  assign sts_track_time     = track_status_time;
  assign sts_track_count    = track_status_count[`MRX_SYNC_TRACK_W-1:0];
  assign sts_track_freq     = track_status_freq;
  assign sts_track_symbol   = track_status_symbol;
  assign sts_track_xc       = track_status_xc;

  // The top of the count word is padding
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_track_count = ^track_status_count[31:`MRX_SYNC_TRACK_W];
  /* verilator lint_on UNUSEDSIGNAL */

  assign events = {
    {(`MRX_NUM_EVENTS - `MRX_EVT_SYNC_FOUND - 1) {1'b0}},
    found_event_reg,
    {(`MRX_EVT_SYNC_FOUND - `MRX_EVT_SYNC_LOST - 1) {1'b0}},
    track_lost,
    {`MRX_EVT_SYNC_LOST{1'b0}}
  };

endmodule
