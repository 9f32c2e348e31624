// ============================================================================
// mrx_cp.v : symbol framing, window FIFOs and antenna interleaver
// ============================================================================

`include "mrx_defs.vh"

module mrx_cp #(
    parameter integer NUM_ANT      = 4,
    parameter integer FFT_LOG2_MAX = 12,
    parameter integer QUEUE_LOG2   = `MRX_CP_QUEUE_LOG2
) (
    input wire               clk,
    input wire               rst_n,
    input wire [NUM_ANT-1:0] lane_rst_n,
    input wire               scan_enable,

    // Status
    output wire                         sts_framing,
    output wire                         sts_window_open,
    output wire [         QUEUE_LOG2:0] sts_queue_level,
    output wire [  `MRX_CP_COUNT_W-1:0] sts_late_starts,
    output wire [  `MRX_CP_COUNT_W-1:0] sts_dropped,
    output wire [  `MRX_CP_COUNT_W-1:0] sts_lost,
    output wire [     `MRX_COUNT_W-1:0] sts_windows,
    output wire [  `MRX_CP_COUNT_W-1:0] sts_markers,
    output wire [  `MRX_NUM_EVENTS-1:0] events,
    output wire [            NUM_ANT:0] gate_en,

    // fe link
    input wire               fe_valid,
    input wire [        1:0] fe_ant,
    input wire [       31:0] fe_index,
    input wire [       31:0] fe_data,
    input wire [NUM_ANT-1:0] fe_running,

    // sync link
    input  wire        sync_start_valid,
    input  wire [31:0] sync_start_index,
    input  wire        sync_step_valid,
    input  wire [ 1:0] sync_step,
    output wire        cp_framing,
    output wire        cp_frame_end,

    // ctl frame link
    output wire                   cp_frame_req,
    input  wire                   ctl_frame_ack,
    input  wire                   ctl_frame_ok,
    input  wire [`MRX_DESC_W-1:0] act_tmpl,
    input  wire [            8:0] act_num_symbols,
    input  wire                   act_continue,
    output wire                   sched_rd_en,
    output wire                   sched_rd_bank,
    output wire [            7:0] sched_rd_addr,
    input  wire [           15:0] sched_rd_data,
    output wire                   desc_capture_valid,
    output wire                   desc_capture_bank,

    // power manager
    input  wire [NUM_ANT-1:0] pm_ant_request,
    output wire [NUM_ANT-1:0] cp_ant_hold,
    output wire               cp_sym_start,

    // FFT link
    output wire                   cp_fft_valid,
    input  wire                   fft_cp_ready,
    output wire                   cp_fft_sof,
    output wire                   cp_fft_eof,
    output wire                   cp_fft_marker,
    output wire [            1:0] cp_fft_ant,
    output wire [`MRX_DESC_W-1:0] cp_fft_desc,
    output wire [           15:0] cp_fft_peak,
    output wire [           31:0] cp_fft_data
);

  // --------------------------------------------------------------------------
  // Geometry
  // --------------------------------------------------------------------------
  localparam integer Q = QUEUE_LOG2;
  localparam integer PTR_W = FFT_LOG2_MAX;

  // --------------------------------------------------------------------------
  // Clock gates
  // --------------------------------------------------------------------------
  wire               core_clk;
  wire [NUM_ANT-1:0] lane_clk;
  wire               core_enable;
  wire [NUM_ANT-1:0] lane_enable;

  mrx_clock_gate u_core_gate (
      .clk        (clk),
      .enable     (core_enable),
      .test_enable(scan_enable),
      .gated_clk  (core_clk)
  );

  // --------------------------------------------------------------------------
  // Framer
  // --------------------------------------------------------------------------
  wire                   queue_full;
  wire                   queue_spare;
  wire [          Q-1:0] queue_tail;
  wire [            Q:0] queue_level;
  wire                   cap_valid;
  wire [`MRX_DESC_W-1:0] cap_desc;
  wire [    NUM_ANT-1:0] cap_mask;
  wire                   beat_valid;
  wire [            1:0] beat_ant;
  wire [           31:0] beat_data;
  wire [           15:0] beat_mag;
  wire                   beat_wr_old;
  wire                   beat_close;
  wire                   beat_wr_new;
  wire [          Q-1:0] beat_entry_new;
  wire [            1:0] miss_valid;
  wire [        2*Q-1:0] miss_entry;
  wire                   late_start;
  wire                   armed_drop;
  wire                   lost_symbol;
  wire                   framer_busy;

  mrx_cp_framer #(
      .NUM_ANT     (NUM_ANT),
      .FFT_LOG2_MAX(FFT_LOG2_MAX),
      .QUEUE_LOG2  (QUEUE_LOG2)
  ) u_framer (
      .clk               (core_clk),
      .rst_n             (rst_n),
      .fe_valid          (fe_valid),
      .fe_ant            (fe_ant),
      .fe_index          (fe_index),
      .fe_data           (fe_data),
      .fe_running        (fe_running),
      .sync_start_valid  (sync_start_valid),
      .sync_start_index  (sync_start_index),
      .sync_step_valid   (sync_step_valid),
      .sync_step         (sync_step),
      .cp_framing        (cp_framing),
      .cp_frame_end      (cp_frame_end),
      .cp_frame_req      (cp_frame_req),
      .ctl_frame_ack     (ctl_frame_ack),
      .ctl_frame_ok      (ctl_frame_ok),
      .act_tmpl          (act_tmpl),
      .act_num_symbols   (act_num_symbols),
      .act_continue      (act_continue),
      .sched_rd_en       (sched_rd_en),
      .sched_rd_bank     (sched_rd_bank),
      .sched_rd_addr     (sched_rd_addr),
      .sched_rd_data     (sched_rd_data),
      .desc_capture_valid(desc_capture_valid),
      .desc_capture_bank (desc_capture_bank),
      .pm_ant_request    (pm_ant_request),
      .cp_ant_hold       (cp_ant_hold),
      .cp_sym_start      (cp_sym_start),
      .queue_full        (queue_full),
      .queue_spare       (queue_spare),
      .queue_tail        (queue_tail),
      .cap_valid         (cap_valid),
      .cap_desc          (cap_desc),
      .cap_mask          (cap_mask),
      .beat_valid        (beat_valid),
      .beat_ant          (beat_ant),
      .beat_data         (beat_data),
      .beat_mag          (beat_mag),
      .beat_wr_old       (beat_wr_old),
      .beat_close        (beat_close),
      .beat_wr_new       (beat_wr_new),
      .beat_entry_new    (beat_entry_new),
      .miss_valid        (miss_valid),
      .miss_entry        (miss_entry),
      .late_start        (late_start),
      .armed_drop        (armed_drop),
      .lost_symbol       (lost_symbol),
      .busy              (framer_busy)
  );

  // --------------------------------------------------------------------------
  // Window FIFO lanes
  // --------------------------------------------------------------------------
  wire [   NUM_ANT-1:0] close_valid;
  wire [ NUM_ANT*Q-1:0] close_entry;
  wire [NUM_ANT*16-1:0] close_peak;
  wire [   NUM_ANT-1:0] overflow_valid;
  wire [ NUM_ANT*Q-1:0] overflow_entry;
  wire [   NUM_ANT-1:0] open_valid;
  wire [ NUM_ANT*Q-1:0] open_entry;
  wire [   NUM_ANT-1:0] discard;
  wire [   NUM_ANT-1:0] rd_ready;
  wire [NUM_ANT*32-1:0] rd_data;
  wire [   NUM_ANT-1:0] rd_pop;
  wire [   NUM_ANT-1:0] rd_skip;
  wire [     PTR_W-1:0] rd_skip_words;
  wire [   NUM_ANT-1:0] lane_busy;
  wire [   NUM_ANT-1:0] lane_beat;

  genvar a;
  generate
    for (a = 0; a < NUM_ANT; a = a + 1) begin : g_lane
      assign lane_beat[a]   = beat_valid & (beat_ant == a) & (beat_wr_old | beat_wr_new);
      assign lane_enable[a] = ~lane_rst_n[a] | lane_busy[a] | lane_beat[a];

      mrx_clock_gate u_gate (
          .clk        (clk),
          .enable     (lane_enable[a]),
          .test_enable(scan_enable),
          .gated_clk  (lane_clk[a])
      );

      mrx_cp_lane #(
          .FFT_LOG2_MAX(FFT_LOG2_MAX),
          .QUEUE_LOG2  (QUEUE_LOG2),
          .PTR_W       (PTR_W)
      ) u_lane (
          .clk           (lane_clk[a]),
          .rst_n         (lane_rst_n[a]),
          .beat_valid    (beat_valid & (beat_ant == a)),
          .beat_data     (beat_data),
          .beat_mag      (beat_mag),
          .beat_wr_old   (beat_wr_old),
          .beat_close    (beat_close),
          .beat_wr_new   (beat_wr_new),
          .beat_entry_new(beat_entry_new),
          .discard       (discard[a]),
          .open_valid    (open_valid[a]),
          .open_entry    (open_entry[a*Q+:Q]),
          .close_valid   (close_valid[a]),
          .close_entry   (close_entry[a*Q+:Q]),
          .close_peak    (close_peak[a*16+:16]),
          .overflow_valid(overflow_valid[a]),
          .overflow_entry(overflow_entry[a*Q+:Q]),
          .rd_pop        (rd_pop[a]),
          .rd_skip       (rd_skip[a]),
          .rd_skip_words (rd_skip_words),
          .rd_ready      (rd_ready[a]),
          .rd_data       (rd_data[a*32+:32]),
          .busy          (lane_busy[a])
      );
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Window queue and interleaver
  // --------------------------------------------------------------------------
  wire [1:0] new_drops;
  wire       window_issued;
  wire       marker_issued;
  wire       issue_busy;

  mrx_cp_interleave #(
      .NUM_ANT     (NUM_ANT),
      .FFT_LOG2_MAX(FFT_LOG2_MAX),
      .QUEUE_LOG2  (QUEUE_LOG2),
      .PTR_W       (PTR_W)
  ) u_interleave (
      .clk           (core_clk),
      .rst_n         (rst_n),
      .cap_valid     (cap_valid),
      .cap_desc      (cap_desc),
      .cap_mask      (cap_mask),
      .queue_full    (queue_full),
      .queue_tail    (queue_tail),
      .queue_level   (queue_level),
      .close_valid   (close_valid),
      .close_entry   (close_entry),
      .close_peak    (close_peak),
      .overflow_valid(overflow_valid),
      .overflow_entry(overflow_entry),
      .open_valid    (open_valid),
      .open_entry    (open_entry),
      .discard       (discard),
      .rd_ready      (rd_ready),
      .rd_data       (rd_data),
      .rd_pop        (rd_pop),
      .rd_skip       (rd_skip),
      .rd_skip_words (rd_skip_words),
      .miss_valid    (miss_valid),
      .miss_entry    (miss_entry),
      .cp_fft_valid  (cp_fft_valid),
      .fft_cp_ready  (fft_cp_ready),
      .cp_fft_sof    (cp_fft_sof),
      .cp_fft_eof    (cp_fft_eof),
      .cp_fft_marker (cp_fft_marker),
      .cp_fft_ant    (cp_fft_ant),
      .cp_fft_desc   (cp_fft_desc),
      .cp_fft_peak   (cp_fft_peak),
      .cp_fft_data   (cp_fft_data),
      .new_drops     (new_drops),
      .window_issued (window_issued),
      .marker_issued (marker_issued),
      .busy          (issue_busy)
  );

  assign queue_spare = (queue_level < ((1 << Q) - 1));

  // --------------------------------------------------------------------------
  // Status counters
  // --------------------------------------------------------------------------
  reg  [15:0] late_count_reg;
  reg  [15:0] drop_count_reg;
  reg  [15:0] lost_count_reg;
  reg  [31:0] window_count_reg;
  reg  [15:0] marker_count_reg;
  reg  [ 2:0] drop_pending_reg;

  // Up to three drops and a lost symbol can meet in one cycle, and each one
  // leaves as its own CP_DROP pulse.
  wire        drop_pulse = (drop_pending_reg != 3'd0);
  wire [ 2:0] drop_arrivals = {1'b0, new_drops} + {2'b00, lost_symbol};

  always @(posedge core_clk) begin
    if (!rst_n) begin
      late_count_reg   <= 16'd0;
      drop_count_reg   <= 16'd0;
      lost_count_reg   <= 16'd0;
      window_count_reg <= 32'd0;
      marker_count_reg <= 16'd0;
      drop_pending_reg <= 3'd0;
    end else begin
      drop_pending_reg <= drop_pending_reg + drop_arrivals - {2'b00, drop_pulse};
      if (late_start) late_count_reg <= late_count_reg + 1'b1;
      drop_count_reg <= drop_count_reg + {14'd0, new_drops};
      if (lost_symbol) lost_count_reg <= lost_count_reg + 1'b1;
      if (window_issued) window_count_reg <= window_count_reg + 1'b1;
      if (marker_issued) marker_count_reg <= marker_count_reg + 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Gate enables, status and events
  // --------------------------------------------------------------------------
  assign core_enable = ~rst_n | fe_valid | sync_start_valid | ctl_frame_ack | framer_busy |
      issue_busy | drop_pulse | (|close_valid) | (|overflow_valid);

  assign gate_en = {lane_enable, core_enable};

  assign sts_framing = cp_framing;
  assign sts_window_open = |open_valid;
  assign sts_queue_level = queue_level;
  assign sts_late_starts = late_count_reg;
  assign sts_dropped = drop_count_reg;
  assign sts_lost = lost_count_reg;
  assign sts_windows = window_count_reg;
  assign sts_markers = marker_count_reg;

  // Every accepted frame ends with one FRAME_END, also one whose start passed
  reg [`MRX_NUM_EVENTS-1:0] event_bits;

  always @(*) begin
    event_bits                       = {`MRX_NUM_EVENTS{1'b0}};
    event_bits[`MRX_EVT_CP_DROP]     = drop_pulse;
    event_bits[`MRX_EVT_FRAME_END]   = cp_frame_end | armed_drop;
  end

  assign events = event_bits;

endmodule
