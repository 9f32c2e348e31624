// ============================================================================
// mrx_ls.v : raw pilot estimates, pilot history and CPE
// ============================================================================

`include "mrx_defs.vh"

module mrx_ls #(
    parameter integer NUM_ANT      = 4,
    parameter integer NUM_LAYER    = 2,
    parameter integer FFT_LOG2_MAX = 12,
    parameter integer SLOT_W       = FFT_LOG2_MAX - 3
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    scan_enable,
    output wire [     `MRX_COUNT_W-1:0] sts_pilots,
    output wire [     `MRX_COUNT_W-1:0] sts_cpes,
    output wire [`MRX_LS_WAITING_W-1:0] sts_waiting,
    output wire [            31:0] events,
    output wire [             0:0] gate_en,
    // link from mrx_map
    input  wire                    map_ls_valid,
    input  wire [             1:0] map_ls_type,
    input  wire [             1:0] map_ls_ant,
    input  wire [ `MRX_DESC_W-1:0] map_ls_desc,
    input  wire                    map_ls_first,
    input  wire [      SLOT_W-1:0] map_ls_slot,
    input  wire [FFT_LOG2_MAX+1:0] map_ls_base,
    input  wire [             5:0] map_ls_stride,
    input  wire                    map_ls_layer,
    input  wire [             2:0] map_ls_seq,
    input  wire [            31:0] map_ls_data,
    output reg                     ls_map_hist_free,
    // link to mrx_tfit
    output reg                     ls_tfit_valid,
    output reg                     ls_tfit_open,
    output reg                     ls_tfit_pilot,
    output reg  [ `MRX_DESC_W-1:0] ls_tfit_desc,
    output reg  [             1:0] ls_tfit_ant,
    output reg  [      SLOT_W-1:0] ls_tfit_slot,
    input  wire                    tfit_hist_rd_en,
    input  wire [             1:0] tfit_hist_rd_ant,
    input  wire [      SLOT_W-1:0] tfit_hist_rd_slot,
    input  wire [             8:0] tfit_hist_rd_cluster,
    output wire [           127:0] ls_hist_rd_data,
    input  wire                    tfit_hist_free,
    input  wire                    tfit_ls_valid,
    input  wire [             1:0] tfit_ls_ant,
    input  wire [            31:0] tfit_ls_fit,
    input  wire [            31:0] tfit_ls_raw,
    input  wire                    tfit_ls_last,
    input  wire                    tfit_ls_empty,
    // link to mrx_eq
    output wire                    ls_eq_cpe_valid,
    input  wire                    eq_ls_cpe_ready,
    output wire [            15:0] ls_eq_cpe_angle,
    output wire [            31:0] ls_eq_cpe_phasor,
    // ML link to mrx_ffit and its CPE sums
    output reg                     ls_ffit_valid,
    output reg  [             1:0] ls_ffit_type,
    output reg  [             1:0] ls_ffit_ant,
    output reg                     ls_ffit_first,
    output reg                     ls_ffit_layer,
    output reg  [ `MRX_DESC_W-1:0] ls_ffit_desc,
    output reg  [            31:0] ls_ffit_raw,
    input  wire                    ffit_ls_cpe_valid,
    input  wire [            36:0] ffit_ls_cpe_x,
    input  wire [            36:0] ffit_ls_cpe_y,
    // history read flow control to mrx_tfit
    output wire                    ls_hist_rd_ready
);

  localparam integer PTR_W = FFT_LOG2_MAX + 2;
  localparam integer NOTE_W = 1 + `MRX_DESC_W + 2 + SLOT_W;
  localparam integer NOTE_DEPTH = 8;

  localparam [1:0] BEAT_PILOT = 2'd0;
  localparam [1:0] BEAT_START = 2'd1;
  localparam [1:0] BEAT_END = 2'd2;
  localparam [1:0] BEAT_MARKER = 2'd3;

  // --------------------------------------------------------------------------
  // Clock gate
  // --------------------------------------------------------------------------
  wire gated_clk;
  wire gate_enable;
  wire gate_wake;
  wire gate_busy;

  mrx_clock_gate_hold u_gate (
      .clk        (clk),
      .rst_n      (rst_n),
      .wake       (gate_wake),
      .pulse      (1'b0),
      .busy       (gate_busy),
      .test_enable(scan_enable),
      .gated_clk  (gated_clk),
      .enable     (gate_enable)
  );

  assign gate_en[0] = gate_enable;

  // --------------------------------------------------------------------------
  // Beat intake
  // --------------------------------------------------------------------------
  reg                   in_valid_reg;
  reg [            1:0] in_type_reg;
  reg [            1:0] in_ant_reg;
  reg [`MRX_DESC_W-1:0] in_desc_reg;
  reg                   in_first_reg;
  reg [     SLOT_W-1:0] in_slot_reg;
  reg [      PTR_W-1:0] in_base_reg;
  reg [            5:0] in_stride_reg;
  reg                   in_layer_reg;
  reg [            2:0] in_seq_reg;
  reg [           31:0] in_data_reg;

  always @(posedge gated_clk) begin
    if (!rst_n) in_valid_reg <= 1'b0;
    else in_valid_reg <= map_ls_valid;
  end

  always @(posedge gated_clk) begin
    if (map_ls_valid) begin
      in_type_reg   <= map_ls_type;
      in_ant_reg    <= map_ls_ant;
      in_first_reg  <= map_ls_first;
      in_slot_reg   <= map_ls_slot;
      in_base_reg   <= map_ls_base;
      in_stride_reg <= map_ls_stride;
    end
    // Multiplier operands of the raw estimate change only with a pilot
    if (map_ls_valid && map_ls_type == BEAT_PILOT) begin
      in_layer_reg <= map_ls_layer;
      in_seq_reg   <= map_ls_seq;
      in_data_reg  <= map_ls_data;
    end
    if (map_ls_valid && map_ls_type != BEAT_PILOT) in_desc_reg <= map_ls_desc;
  end

  wire in_pilot = in_valid_reg & (in_type_reg == BEAT_PILOT);
  wire in_start = in_valid_reg & (in_type_reg == BEAT_START);
  wire in_note = in_valid_reg & ((in_type_reg == BEAT_END) | (in_type_reg == BEAT_MARKER));
  wire in_notice = in_note | in_start;
  wire in_marker = in_valid_reg & (in_type_reg == BEAT_MARKER);
  wire in_data_symbol = (in_desc_reg[`MRX_DESC_KIND] == `MRX_KIND_DATA) & ~in_desc_reg[`MRX_DESC_DROP];
  wire in_preamble = (in_desc_reg[`MRX_DESC_KIND] == `MRX_KIND_PREAMBLE);
  wire in_ml = (in_desc_reg[`MRX_DESC_FIT_MODE] == `MRX_FIT_ML);

  // --------------------------------------------------------------------------
  // Frame state
  // --------------------------------------------------------------------------
  reg [PTR_W-1:0] frame_base_reg;
  reg [PTR_W-1:0] frame_count_reg;
  reg [1:0] frame_ant_reg;
  reg [15:0] rboost0_reg;
  reg [15:0] rboost1_reg;
  reg        frame_ml_reg;

  always @(posedge gated_clk) begin
    if (in_start) begin
      frame_base_reg  <= in_base_reg;
      frame_count_reg <= {PTR_W{1'b0}};
      frame_ant_reg   <= in_ant_reg;
      rboost0_reg     <= in_desc_reg[`MRX_DESC_RBOOST0];
      rboost1_reg     <= in_desc_reg[`MRX_DESC_RBOOST1];
      frame_ml_reg    <= in_ml;
    end else if (in_pilot) begin
      frame_count_reg <= frame_count_reg + {{(PTR_W - 1) {1'b0}}, 1'b1};
    end
  end

  wire [PTR_W-1:0] pilot_addr = frame_base_reg + frame_count_reg;
  wire [     15:0] pilot_rboost = (in_layer_reg && NUM_LAYER > 1) ? rboost1_reg : rboost0_reg;

  // --------------------------------------------------------------------------
  // Raw estimate
  // --------------------------------------------------------------------------
  localparam integer TAG_W = 5 + 1 + 2 + PTR_W;

  wire             raw_valid;
  wire [     31:0] raw_data;
  wire [TAG_W-1:0] raw_tag;

  // Frames of FIT_MODE 2 also go to mrx_ffit, START included: ML, START, MARKER, first, layer
  wire             ml_start = in_start & in_ml;
  wire             ml_beat = in_start | in_note ? in_ml : frame_ml_reg;
  wire [      4:0] ml_tag = {ml_beat, in_start, in_marker, in_first_reg, in_layer_reg & (NUM_LAYER > 1)};
  wire [      1:0] tag_ant = (in_start | in_marker) ? in_ant_reg : frame_ant_reg;

  wire             raw_busy;
  wire             note_valid;

  // A notice of a fitted frame that finds no pilot ahead of it leaves at
  // once instead of sending its token through u_raw. This saves the token's
  // five cycles of an open gate at every START and END of a sparse frame.
  // ML notices always take the token, because their beats carry it to mrx_ffit.
  wire             note_direct = in_notice & !ml_beat & !raw_busy & !note_valid;

  mrx_ls_raw #(
      .TAG_W(TAG_W)
  ) u_raw (
      .clk      (gated_clk),
      .rst_n    (rst_n),
      .in_valid (in_pilot | (in_notice & !note_direct)),
      .in_data  (in_data_reg),
      .in_seq   (in_seq_reg),
      .in_rboost(pilot_rboost),
      .in_tag   ({ml_tag, in_notice, tag_ant, pilot_addr}),
      .out_valid(raw_valid),
      .out_raw  (raw_data),
      .out_tag  (raw_tag),
      .busy     (raw_busy)
  );

  wire              raw_note = raw_valid & raw_tag[TAG_W-6];
  wire              raw_start = raw_valid & raw_tag[TAG_W-1] & raw_tag[TAG_W-2];
  wire              raw_write = raw_valid & ~raw_tag[TAG_W-6] & ~raw_tag[TAG_W-2];
  wire [       1:0] raw_ant = raw_tag[PTR_W+:2];
  wire [ PTR_W-1:0] raw_addr = raw_tag[PTR_W-1:0];

  // --------------------------------------------------------------------------
  // Frame notices
  // --------------------------------------------------------------------------
  // Ready and level are observed by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire              note_ready;
  wire [       3:0] note_level;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [NOTE_W-1:0] note_data;
  wire [SLOT_W-1:0] note_slot = in_marker ? {SLOT_W{1'b0}} : in_slot_reg;
  wire              note_open = note_data[NOTE_W-1];

  // START, END and MARKER wait here while their token follows the pilots before them through u_raw
  mrx_fifo #(
      .DATA_W (NOTE_W),
      .DEPTH  (NOTE_DEPTH),
      .LEVEL_W(4)
  ) u_notes (
      .clk    (gated_clk),
      .rst_n  (rst_n),
      .s_valid(in_notice & !note_direct),
      .s_ready(note_ready),
      .s_data ({in_start, in_desc_reg, in_ant_reg, note_slot}),
      .m_valid(note_valid),
      .m_ready(raw_note),
      .m_data (note_data),
      .level  (note_level)
  );

  // A frame is announced at its START and reported at its END, and every
  // history write is counted, so mrx_tfit can read clusters of an open frame
  always @(posedge gated_clk) begin
    if (!rst_n) begin
      ls_tfit_valid <= 1'b0;
      ls_tfit_open  <= 1'b0;
      ls_tfit_pilot <= 1'b0;
    end else begin
      ls_tfit_valid <= (raw_note & !note_open) | (note_direct & !in_start);
      ls_tfit_open  <= (raw_note & note_open) | (note_direct & in_start);
      ls_tfit_pilot <= raw_write;
    end
  end

  always @(posedge gated_clk) begin
    if (note_direct) begin
      ls_tfit_desc <= in_desc_reg;
      ls_tfit_ant  <= in_ant_reg;
      ls_tfit_slot <= note_slot;
    end else if (raw_note) begin
      ls_tfit_desc <= note_data[NOTE_W-2-:`MRX_DESC_W];
      ls_tfit_ant  <= note_data[SLOT_W+:2];
      ls_tfit_slot <= note_data[SLOT_W-1:0];
    end
  end

  // --------------------------------------------------------------------------
  // ML link: beats leave with their raw estimate, descriptors from the queues
  // --------------------------------------------------------------------------
  wire [`MRX_DESC_W-1:0] start_desc;
  /* verilator lint_off UNUSEDSIGNAL */
  // Observed by the bound checker only
  wire                   start_desc_valid;
  wire                   start_desc_ready;
  wire [            2:0] start_desc_level;
  /* verilator lint_on UNUSEDSIGNAL */

  mrx_fifo #(
      .DATA_W (`MRX_DESC_W),
      .DEPTH  (4),
      .LEVEL_W(3)
  ) u_start_desc (
      .clk    (gated_clk),
      .rst_n  (rst_n),
      .s_valid(ml_start),
      .s_ready(start_desc_ready),
      .s_data (in_desc_reg),
      .m_valid(start_desc_valid),
      .m_ready(raw_start),
      .m_data (start_desc),
      .level  (start_desc_level)
  );

  wire raw_ml = raw_valid & raw_tag[TAG_W-1];

  always @(posedge gated_clk) begin
    if (!rst_n) ls_ffit_valid <= 1'b0;
    else ls_ffit_valid <= raw_ml;
  end

  always @(posedge gated_clk) begin
    if (raw_ml) begin
      ls_ffit_type  <= raw_tag[TAG_W-2] ? 2'd1 : raw_tag[TAG_W-3] ? 2'd3 : raw_tag[TAG_W-6] ? 2'd2 : 2'd0;
      ls_ffit_ant   <= raw_tag[PTR_W+:2];
      ls_ffit_first <= raw_tag[TAG_W-4];
      ls_ffit_layer <= raw_tag[TAG_W-5];
      ls_ffit_raw   <= raw_data;
      ls_ffit_desc  <= raw_tag[TAG_W-2] ? start_desc : note_data[NOTE_W-2-:`MRX_DESC_W];
    end
  end

  // --------------------------------------------------------------------------
  // History
  // --------------------------------------------------------------------------
  wire hist_busy;
  wire hist_request;

  mrx_ls_hist #(
      .NUM_ANT     (NUM_ANT),
      .FFT_LOG2_MAX(FFT_LOG2_MAX),
      .PTR_W       (PTR_W),
      .SLOT_W      (SLOT_W)
  ) u_hist (
      .clk          (gated_clk),
      .free_clk     (clk),
      .rst_n        (rst_n),
      .meta_write   (in_start & in_first_reg),
      .meta_slot    (in_slot_reg),
      .meta_base    (in_base_reg),
      .meta_stride  (in_stride_reg),
      .meta_preamble(in_preamble),
      .wr_valid     (raw_write),
      .wr_ant       (raw_ant),
      .wr_addr      (raw_addr),
      .wr_data      (raw_data),
      .wr_close     (raw_note | note_direct),
      .rd_ready     (ls_hist_rd_ready),
      .rd_en        (tfit_hist_rd_en),
      .rd_ant       (tfit_hist_rd_ant),
      .rd_slot      (tfit_hist_rd_slot),
      .rd_cluster   (tfit_hist_rd_cluster),
      .rd_data      (ls_hist_rd_data),
      .request      (hist_request),
      .busy         (hist_busy)
  );

  always @(posedge gated_clk) begin
    if (!rst_n) ls_map_hist_free <= 1'b0;
    else ls_map_hist_free <= tfit_hist_free;
  end

  // --------------------------------------------------------------------------
  // Common phase error
  // --------------------------------------------------------------------------
  wire symbol_admit = in_start & in_first_reg & in_data_symbol;
  wire [3:0] symbol_mask = in_desc_reg[`MRX_DESC_ANT_MASK];

  // The first cluster of the highest antenna spans the stride of the slot, as
  // the slot table holds it
  wire [2:0] symbol_window = (in_stride_reg > 6'd4) ? 3'd4 : in_stride_reg[2:0];

  wire [8:0] symbols_waiting;
  wire       cpe_busy;
  /* verilator lint_off UNUSEDSIGNAL */
  // Protocol errors of mrx_tfit and mrx_map, observed by the bound checker
  wire       orphan_beat;
  wire       queue_overflow;
  /* verilator lint_on UNUSEDSIGNAL */

  mrx_ls_cpe u_cpe (
      .clk           (gated_clk),
      .rst_n         (rst_n),
      .symbol_valid  (symbol_admit),
      .symbol_mask   (symbol_mask),
      .symbol_linear (in_desc_reg[`MRX_DESC_FIT_MODE] == `MRX_FIT_LINEAR),
      .symbol_ml     (in_ml),
      .symbol_window (symbol_window),
      .symbol_level  (symbols_waiting),
      .beat_valid    (tfit_ls_valid),
      .beat_ant      (tfit_ls_ant),
      .beat_fit      (tfit_ls_fit),
      .beat_raw      (tfit_ls_raw),
      .beat_last     (tfit_ls_last),
      .beat_empty    (tfit_ls_empty),
      .ml_valid      (ffit_ls_cpe_valid),
      .ml_x          (ffit_ls_cpe_x),
      .ml_y          (ffit_ls_cpe_y),
      .cpe_valid     (ls_eq_cpe_valid),
      .cpe_ready     (eq_ls_cpe_ready),
      .cpe_angle     (ls_eq_cpe_angle),
      .cpe_phasor    (ls_eq_cpe_phasor),
      .busy          (cpe_busy),
      .orphan_beat   (orphan_beat),
      .queue_overflow(queue_overflow)
  );

  // --------------------------------------------------------------------------
  // Counters, status and gate enable
  // --------------------------------------------------------------------------
  reg [31:0] pilots_count_reg;
  reg [31:0] cpe_count_reg;

  always @(posedge gated_clk) begin
    if (!rst_n) begin
      pilots_count_reg <= 32'd0;
      cpe_count_reg    <= 32'd0;
    end else begin
      if (raw_write) pilots_count_reg <= pilots_count_reg + 32'd1;
      if (ls_eq_cpe_valid & eq_ls_cpe_ready) cpe_count_reg <= cpe_count_reg + 32'd1;
    end
  end

  // A history read request is taken on clk and wakes the gate a cycle later,
  // when it is used
  assign gate_wake = map_ls_valid | hist_request | tfit_hist_free | ls_map_hist_free | tfit_ls_valid |
      ffit_ls_cpe_valid;

  // A CPE held for the equalizer keeps the gate open, because its ready is
  // decoded in mrx_eq
  assign gate_busy = in_valid_reg | raw_busy | note_valid | ls_tfit_valid | ls_tfit_open | ls_tfit_pilot |
      ls_ffit_valid | hist_busy | cpe_busy | ls_eq_cpe_valid;

  assign events = 32'd0;
  assign sts_pilots = pilots_count_reg;
  assign sts_cpes = cpe_count_reg;
  assign sts_waiting = symbols_waiting;

endmodule
