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
    // Words 7 and 12 to 15 are reserved
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`MRX_CFG_WORDS*32-1:0] cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [`MRX_CFG_WORDS*32-1:0] sts,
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
  localparam integer WORD_CTRL = 0;
  localparam integer WORD_CP_WINDOW = 1;
  localparam integer WORD_CP_THRESH = 2;
  localparam integer WORD_XC_START = 3;
  localparam integer WORD_XC_WINDOW = 4;
  localparam integer WORD_XC_THRESH = 5;
  localparam integer WORD_TIMEOUT = 6;
  localparam integer WORD_TRACK_CP = 8;
  localparam integer WORD_TRACK_XC = 9;
  localparam integer WORD_TRACK_GAIN = 10;
  localparam integer WORD_TRACK_LOST = 11;
  localparam integer SEQ_TAPS = 256;

  // Bits 3:2 and those above ANT_MASK are reserved
  /* verilator lint_off UNUSEDSIGNAL */
  wire [       31:0] ctrl_word = cfg[WORD_CTRL*32+:32];
  /* verilator lint_on UNUSEDSIGNAL */
  wire               framing_enable = ctrl_word[0];
  wire               track_enable = ctrl_word[1];
  wire [        3:0] cp_sample_shift = ctrl_word[7:4];
  wire [        3:0] cp_metric_shift = ctrl_word[11:8];
  wire [        3:0] xc_sample_shift = ctrl_word[15:12];
  wire [NUM_ANT-1:0] ant_mask = ctrl_word[16+:NUM_ANT];
  wire [       23:0] cp_window = cfg[WORD_CP_WINDOW*32+:24];
  wire [       15:0] cp_threshold = cfg[WORD_CP_THRESH*32+:16];
  wire [       23:0] xc_start_offset = cfg[WORD_XC_START*32+:24];
  wire [       23:0] xc_window = cfg[WORD_XC_WINDOW*32+:24];
  wire [       15:0] xc_threshold = cfg[WORD_XC_THRESH*32+:16];
  wire [       23:0] frame_timeout = cfg[WORD_TIMEOUT*32+:24];
  wire [       11:0] track_cp_half = cfg[WORD_TRACK_CP*32+:12];
  wire [       11:0] track_xc_half = cfg[WORD_TRACK_XC*32+:12];
  wire [        3:0] freq_p_shift = cfg[WORD_TRACK_GAIN*32+:4];
  wire [        3:0] freq_i_shift = cfg[WORD_TRACK_GAIN*32+4+:4];
  wire [        7:0] step_limit = cfg[WORD_TRACK_GAIN*32+8+:8];
  wire [        7:0] lost_limit = cfg[WORD_TRACK_LOST*32+:8];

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
  wire cp_taking;
  wire xc_taking;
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

  // Armed only in WAIT, because the APPLY cycle still compares against the
  // start index of the previous attempt
  wire wait_timeout = (state_reg == STATE_WAIT) & fe_valid & ~start_distance[31] &
      (start_distance > {8'd0, frame_timeout});

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg        <= STATE_IDLE;
      correction_reg   <= 32'd0;
      sync_nco_valid   <= 1'b0;
      sync_nco_delta   <= 32'd0;
      sync_start_valid <= 1'b0;
      found_event_reg  <= 1'b0;
      cp_arm_reg       <= 1'b0;
      xc_arm_reg       <= 1'b0;
      freq_start_reg   <= 1'b0;
      attempts_reg     <= 16'd0;
      timeout_reg      <= 1'b0;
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

  // Search set held for one attempt
  always @(posedge clk) begin
    if (state_reg == STATE_START) begin
      fft_log2_reg     <= srch_fft_log2;
      guard_reg        <= srch_guard;
      bank_reg         <= srch_bank;
      frame_offset_reg <= srch_frame_offset;
      seq_len_reg      <= srch_seq_len;
    end
  end

  // --------------------------------------------------------------------------
  // Clock gates
  // --------------------------------------------------------------------------
  wire cp_arm = cp_arm_reg | track_cp_arm;
  wire xc_arm = xc_arm_reg | track_xc_arm;
  wire freq_start = freq_start_reg | track_xc_freq_start;
  wire cp_enable = ~rst_n | cp_arm | cp_busy | cp_taking;
  wire xc_enable = ~rst_n | xc_arm | xc_busy | freq_start | xc_taking |
                   (tbl_req_valid & (tbl_req_id == `MRX_TBL_SYNC_SEQ));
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
      .arm           (cp_arm),
      .enable        ((state_reg == STATE_CP) | track_active),
      .track         (track_active),
      .origin        (track_cp_origin),
      .sample_enable (track_cp_sample_enable),
      .fft_log2      (track_active ? track_cp_fft_log2 : fft_log2_reg),
      .guard         (track_active ? track_cp_guard : guard_reg),
      .sample_shift  (cp_sample_shift),
      .metric_shift  (cp_metric_shift),
      .window_length (track_active ? track_cp_window : cp_window),
      .threshold     (cp_threshold),
      .ant_mask      (ant_mask),
      .fe_valid      (fe_valid),
      .fe_ant        (fe_ant),
      .fe_index      (fe_index),
      .fe_data       (fe_data),
      .fe_running    (fe_running),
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
      .taking       (xc_taking),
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
      .clk               (clk),
      .rst_n             (rst_n),
      .run               (track_run),
      .start             (sync_start_valid),
      .start_index       (sync_start_index),
      .start_fft_log2    (fft_log2_reg),
      .start_guard       (guard_reg),
      .start_correction  (correction_reg),
      .start_bank        (bank_reg),
      .start_frame_offset(frame_offset_reg),
      .start_seq_len     (seq_len_reg),
      .cp_half           (track_cp_half),
      .xc_half           (track_xc_half),
      .freq_p_shift      (freq_p_shift),
      .freq_i_shift      (freq_i_shift),
      .step_limit        (step_limit),
      .lost_limit        (lost_limit),
      .act_num_symbols   (act_num_symbols),
      .srch_fft_log2     (srch_fft_log2),
      .srch_guard        (srch_guard),
      .srch_bank         (srch_bank),
      .srch_frame_offset (srch_frame_offset),
      .srch_seq_len      (srch_seq_len),
      .fe_valid          (fe_valid),
      .fe_index          (fe_index),
      .cp_arm            (track_cp_arm),
      .cp_origin         (track_cp_origin),
      .cp_window         (track_cp_window),
      .cp_fft_log2       (track_cp_fft_log2),
      .cp_guard          (track_cp_guard),
      .cp_sample_enable  (track_cp_sample_enable),
      .cp_done           (cp_done),
      .cp_found          (cp_found),
      .cp_peak_index     (cp_peak_index),
      .cp_peak_angle     (cp_peak_angle),
      .xc_arm            (track_xc_arm),
      .xc_start          (track_xc_start),
      .xc_window         (track_xc_window),
      .xc_bank           (track_xc_bank),
      .xc_seq_len        (track_xc_seq_len),
      .xc_freq_start     (track_xc_freq_start),
      .xc_done           (xc_done),
      .xc_freq_done      (xc_freq_done),
      .xc_found          (xc_found),
      .xc_peak_index     (xc_peak_index),
      .step_valid        (sync_step_valid),
      .step              (sync_step),
      .nco_valid         (track_nco_valid),
      .nco_delta         (track_nco_delta),
      .lost              (track_lost),
      .active            (track_active),
      .status_time       (track_status_time),
      .status_count      (track_status_count),
      .status_freq       (track_status_freq),
      .status_symbol     (track_status_symbol),
      .status_xc         (track_status_xc)
  );

  // --------------------------------------------------------------------------
  // Status and events
  // --------------------------------------------------------------------------
  assign sts[0*32+:32] = {attempts_reg, 12'd0, state_reg};
  assign sts[1*32+:32] = cp_peak_index;
  assign sts[2*32+:32] = {cp_peak_angle, cp_peak_magnitude};
  assign sts[3*32+:32] = sequence_end;
  assign sts[4*32+:32] = xc_peak_metric;
  assign sts[5*32+:32] = {14'd0, xc_peak_energy};
  assign sts[6*32+:32] = {integer_offset_reg, coarse_angle_reg};
  assign sts[7*32+:32] = correction_reg;
  assign sts[8*32+:32] = sync_start_index;
  assign sts[9*32+:32] = track_status_time;
  assign sts[10*32+:32] = track_status_count;
  assign sts[11*32+:32] = track_status_freq;
  assign sts[12*32+:32] = track_status_symbol;
  assign sts[13*32+:32] = track_status_xc;
  assign sts[`MRX_CFG_WORDS*32-1:14*32] = {(`MRX_CFG_WORDS - 14) * 32{1'b0}};

  assign events = {
    {(`MRX_NUM_EVENTS - `MRX_EVT_SYNC_FOUND - 1) {1'b0}},
    found_event_reg,
    {(`MRX_EVT_SYNC_FOUND - `MRX_EVT_SYNC_LOST - 1) {1'b0}},
    track_lost,
    {`MRX_EVT_SYNC_LOST{1'b0}}
  };

endmodule
