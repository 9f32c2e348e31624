// ============================================================================
// mrx_cp_interleave.v : window queue and antenna interleaver to the FFT
// ============================================================================

`include "mrx_defs.vh"

module mrx_cp_interleave #(
    parameter integer NUM_ANT      = 4,
    parameter integer FFT_LOG2_MAX = 12,
    parameter integer QUEUE_LOG2   = 6,
    parameter integer PTR_W        = FFT_LOG2_MAX
) (
    input wire clk,
    input wire rst_n,

    // descriptor capture
    input  wire                   cap_valid,
    input  wire [`MRX_DESC_W-1:0] cap_desc,
    input  wire [    NUM_ANT-1:0] cap_mask,
    output wire                   queue_full,
    output wire [ QUEUE_LOG2-1:0] queue_tail,
    output wire [   QUEUE_LOG2:0] queue_level,

    // lanes
    input  wire [           NUM_ANT-1:0] close_valid,
    input  wire [NUM_ANT*QUEUE_LOG2-1:0] close_entry,
    input  wire [        NUM_ANT*16-1:0] close_peak,
    input  wire [           NUM_ANT-1:0] overflow_valid,
    input  wire [NUM_ANT*QUEUE_LOG2-1:0] overflow_entry,
    input  wire [           NUM_ANT-1:0] open_valid,
    input  wire [NUM_ANT*QUEUE_LOG2-1:0] open_entry,
    output wire [           NUM_ANT-1:0] discard,
    input  wire [           NUM_ANT-1:0] rd_ready,
    input  wire [        NUM_ANT*32-1:0] rd_data,
    output wire [           NUM_ANT-1:0] rd_pop,
    output wire [           NUM_ANT-1:0] rd_skip,
    output wire [             PTR_W-1:0] rd_skip_words,

    // windows the framer drops for a missed sample
    input wire [             1:0] miss_valid,
    input wire [2*QUEUE_LOG2-1:0] miss_entry,

    // FFT link
    output wire                   cp_fft_valid,
    input  wire                   fft_cp_ready,
    output wire                   cp_fft_sof,
    output wire                   cp_fft_eof,
    output wire                   cp_fft_marker,
    output wire [            1:0] cp_fft_ant,
    output wire [`MRX_DESC_W-1:0] cp_fft_desc,
    output wire [           15:0] cp_fft_peak,
    output wire [           31:0] cp_fft_data,

    // status
    output wire [1:0] new_drops,
    output wire window_issued,
    output wire marker_issued,
    output wire busy
);

  // --------------------------------------------------------------------------
  // Geometry
  // --------------------------------------------------------------------------
  localparam integer Q = QUEUE_LOG2;
  localparam integer ENTRIES = 1 << Q;
  localparam integer CNT_W = FFT_LOG2_MAX + 1;
  localparam integer PEAKS_W = NUM_ANT * 16;
  localparam integer STATUS_W = PEAKS_W + NUM_ANT + 2;

  // Status word fields
  localparam integer ST_COMMIT_LSB = PEAKS_W;
  localparam integer ST_DROP = PEAKS_W + NUM_ANT;
  localparam integer ST_SEG = PEAKS_W + NUM_ANT + 1;

  // --------------------------------------------------------------------------
  // Queue pointers and entry flags
  // --------------------------------------------------------------------------
  reg     [        Q:0] tail_reg;
  reg     [        Q:0] collect_reg;
  reg     [        Q:0] head_reg;
  reg     [NUM_ANT-1:0] entry_mask_reg                     [0:ENTRIES-1];
  reg     [ENTRIES-1:0] entry_drop_reg;
  reg     [NUM_ANT-1:0] closed_reg;
  reg     [PEAKS_W-1:0] peaks_reg;
  reg                   prev_drop_reg;
  reg     [        1:0] new_drops_reg;

  wire    [      Q-1:0] collect_entry = collect_reg[Q-1:0];
  wire    [        Q:0] level = tail_reg - head_reg;

  // Collection of the oldest open entry
  reg     [NUM_ANT-1:0] closed_next;
  reg     [PEAKS_W-1:0] peaks_next;
  reg                   open_on_entry;
  reg                   close_on_entry;
  reg                   overflow_rise;
  reg     [      Q-1:0] overflow_at;
  reg     [        1:0] miss_rise;
  integer               a;
  integer               k;

  always @* begin
    closed_next = closed_reg;
    peaks_next = peaks_reg;
    open_on_entry = 1'b0;
    close_on_entry = 1'b0;
    overflow_rise = 1'b0;
    overflow_at = {Q{1'b0}};
    for (a = 0; a < NUM_ANT; a = a + 1) begin
      if (close_valid[a] && close_entry[a*Q+:Q] == collect_entry) begin
        closed_next[a] = 1'b1;
        peaks_next[a*16+:16] = close_peak[a*16+:16];
        close_on_entry = 1'b1;
      end
      if (open_valid[a] && open_entry[a*Q+:Q] == collect_entry) open_on_entry = 1'b1;
      if (overflow_valid[a] && !entry_drop_reg[overflow_entry[a*Q+:Q]]) begin
        overflow_rise = 1'b1;
        overflow_at   = overflow_entry[a*Q+:Q];
      end
    end

    // Lane beats are serial, so at most one lane overflows in a cycle
    miss_rise[0] = miss_valid[0] && !entry_drop_reg[miss_entry[0+:Q]] &&
        !(overflow_rise && overflow_at == miss_entry[0+:Q]);
    miss_rise[1] = miss_valid[1] && !entry_drop_reg[miss_entry[Q+:Q]] &&
        !(overflow_rise && overflow_at == miss_entry[Q+:Q]);
  end

  wire collect_pending = (collect_reg != tail_reg);
  wire collect_dropped = entry_drop_reg[collect_entry];
  wire finish_drop = collect_pending & collect_dropped & ~open_on_entry & ~close_on_entry;
  wire finish_full = collect_pending & ~collect_dropped &
      (closed_next == entry_mask_reg[collect_entry]);
  wire finish = finish_drop | finish_full;
  wire [STATUS_W-1:0] status_word = {
    ~collect_dropped & prev_drop_reg, collect_dropped, closed_next, peaks_next
  };

  always @(posedge clk) begin
    if (!rst_n) begin
      tail_reg <= {(Q + 1) {1'b0}};
      collect_reg <= {(Q + 1) {1'b0}};
      entry_drop_reg <= {ENTRIES{1'b0}};
      closed_reg <= {NUM_ANT{1'b0}};
      peaks_reg <= {PEAKS_W{1'b0}};
      prev_drop_reg <= 1'b0;
      new_drops_reg <= 2'd0;
    end else begin
      new_drops_reg <= {1'b0, overflow_rise} + {1'b0, miss_rise[0]} + {1'b0, miss_rise[1]};
      for (k = 0; k < NUM_ANT; k = k + 1) begin
        if (overflow_valid[k]) entry_drop_reg[overflow_entry[k*Q+:Q]] <= 1'b1;
      end
      for (k = 0; k < 2; k = k + 1) begin
        if (miss_valid[k]) entry_drop_reg[miss_entry[k*Q+:Q]] <= 1'b1;
      end
      if (cap_valid) begin
        tail_reg <= tail_reg + 1'b1;
        entry_drop_reg[tail_reg[Q-1:0]] <= (cap_mask == {NUM_ANT{1'b0}});
      end
      if (finish) begin
        collect_reg <= collect_reg + 1'b1;
        closed_reg <= {NUM_ANT{1'b0}};
        peaks_reg <= {PEAKS_W{1'b0}};
        prev_drop_reg <= collect_dropped;
      end else begin
        closed_reg <= closed_next;
        peaks_reg  <= peaks_next;
      end
    end
  end

  // Entry masks hold data only
  always @(posedge clk) begin
    if (cap_valid) entry_mask_reg[tail_reg[Q-1:0]] <= cap_mask;
  end

  genvar g;
  generate
    for (g = 0; g < NUM_ANT; g = g + 1) begin : g_abort
      assign discard[g] = open_valid[g] & entry_drop_reg[open_entry[g*Q+:Q]];
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Descriptor and status RAMs
  // --------------------------------------------------------------------------
  reg                    fetch_pend1_reg;
  reg                    fetch_pend2_reg;
  reg                    fetch_pend3_reg;
  wire                   fetch_entry;
  wire [`MRX_DESC_W-1:0] ram_desc;
  wire [   STATUS_W-1:0] ram_status;

  mrx_ram_1r1w #(
      .DATA_W(`MRX_DESC_W),
      .DEPTH (ENTRIES),
      .ADDR_W(Q)
  ) u_desc_ram (
      .clk      (clk),
      .wr_enable(cap_valid),
      .wr_addr  (tail_reg[Q-1:0]),
      .wr_data  (cap_desc),
      .rd_enable(fetch_entry),
      .rd_addr  (head_reg[Q-1:0]),
      .rd_data  (ram_desc)
  );

  mrx_ram_1r1w #(
      .DATA_W(STATUS_W),
      .DEPTH (ENTRIES),
      .ADDR_W(Q)
  ) u_status_ram (
      .clk      (clk),
      .wr_enable(finish),
      .wr_addr  (collect_entry),
      .wr_data  (status_word),
      .rd_enable(fetch_entry),
      .rd_addr  (head_reg[Q-1:0]),
      .rd_data  (ram_status)
  );

  // --------------------------------------------------------------------------
  // Issue of windows and markers
  // --------------------------------------------------------------------------
  reg                   next_valid_reg;
  reg [`MRX_DESC_W-1:0] next_desc_reg;
  reg [   STATUS_W-1:0] next_status_reg;

  reg                   cur_valid_reg;
  reg [`MRX_DESC_W-1:0] cur_desc_reg;
  reg [   STATUS_W-1:0] cur_status_reg;
  reg [    NUM_ANT-1:0] cur_left_reg;
  reg                   cur_stream_reg;
  reg [            1:0] cur_lane_reg;
  reg [      CNT_W-1:0] cur_count_reg;

  reg                   out_valid_reg;
  reg                   out_sof_reg;
  reg                   out_eof_reg;
  reg                   out_marker_reg;
  reg [            1:0] out_ant_reg;
  reg [`MRX_DESC_W-1:0] out_desc_reg;
  reg [           15:0] out_peak_reg;
  reg [           31:0] out_data_reg;
  reg                   window_issued_reg;
  reg                   marker_issued_reg;

  assign fetch_entry = ~next_valid_reg & ~fetch_pend1_reg & ~fetch_pend2_reg & ~fetch_pend3_reg &
      (head_reg != collect_reg);

  // Window length of the current symbol
  wire    [        3:0] cur_log2 = cur_desc_reg[`MRX_DESC_FFT_LOG2];
  wire    [  CNT_W-1:0] cur_n = {{(CNT_W - 1) {1'b0}}, 1'b1} << cur_log2;
  wire    [  CNT_W-1:0] cur_n_m1 = cur_n - 1'b1;
  wire    [  PTR_W-1:0] cur_words = {1'b0, cur_n[CNT_W-1:2]};
  wire                  cur_drop = cur_status_reg[ST_DROP];
  wire    [NUM_ANT-1:0] cur_commit = cur_status_reg[ST_COMMIT_LSB+:NUM_ANT];

  // Lowest lane still to issue
  reg     [        1:0] pick;
  reg     [NUM_ANT-1:0] pick_onehot;
  reg                   pick_ready;
  integer               p;
  always @* begin
    pick = 2'd0;
    pick_onehot = {NUM_ANT{1'b0}};
    pick_ready = 1'b0;
    for (p = NUM_ANT - 1; p >= 0; p = p - 1) begin
      if (cur_left_reg[p]) begin
        pick = p[1:0];
        pick_onehot = {NUM_ANT{1'b0}};
        pick_onehot[p] = 1'b1;
        pick_ready = rd_ready[p];
      end
    end
  end

  wire out_hold = out_valid_reg & out_sof_reg & ~fft_cp_ready;
  wire load = ~out_hold;
  wire beat_data = load & cur_stream_reg;
  wire beat_marker = load & ~cur_stream_reg & cur_valid_reg & cur_drop;
  wire beat_sof = load & ~cur_stream_reg & cur_valid_reg & ~cur_drop &
      (cur_left_reg != {NUM_ANT{1'b0}}) & pick_ready;
  wire last_data = beat_data & (cur_count_reg == {{(CNT_W - 1) {1'b0}}, 1'b1});
  wire symbol_done = beat_marker | (last_data & (cur_left_reg == {NUM_ANT{1'b0}}));
  wire take_next = next_valid_reg & (~cur_valid_reg | symbol_done);
  wire [1:0] pop_lane = cur_stream_reg ? cur_lane_reg : pick;

  // Popped sample, selected by compare so a lane number past NUM_ANT reads zero
  reg [31:0] pop_data;
  integer s;
  always @* begin
    pop_data = 32'd0;
    for (s = 0; s < NUM_ANT; s = s + 1) begin
      if (pop_lane == s[1:0]) pop_data = rd_data[s*32+:32];
    end
  end

  genvar l;
  generate
    for (l = 0; l < NUM_ANT; l = l + 1) begin : g_lane_cmd
      assign rd_pop[l]  = (beat_data | beat_sof) & (pop_lane == l);
      assign rd_skip[l] = beat_marker & cur_commit[l];
    end
  endgenerate

  assign rd_skip_words = cur_words;

  // Marker and window descriptors
  reg [`MRX_DESC_W-1:0] sof_desc;
  reg [`MRX_DESC_W-1:0] marker_desc;
  always @* begin
    sof_desc = cur_desc_reg;
    sof_desc[`MRX_DESC_SEG_START] = cur_desc_reg[`MRX_DESC_SEG_START] | cur_status_reg[ST_SEG];
    marker_desc = cur_desc_reg;
    marker_desc[`MRX_DESC_DROP] = 1'b1;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      head_reg <= {(Q + 1) {1'b0}};
      fetch_pend1_reg <= 1'b0;
      fetch_pend2_reg <= 1'b0;
      fetch_pend3_reg <= 1'b0;
      next_valid_reg <= 1'b0;
      cur_valid_reg <= 1'b0;
      cur_left_reg <= {NUM_ANT{1'b0}};
      cur_stream_reg <= 1'b0;
      cur_lane_reg <= 2'd0;
      cur_count_reg <= {CNT_W{1'b0}};
      out_valid_reg <= 1'b0;
      out_sof_reg <= 1'b0;
      out_eof_reg <= 1'b0;
      out_marker_reg <= 1'b0;
      out_ant_reg <= 2'd0;
      out_peak_reg <= 16'd0;
      out_data_reg <= 32'd0;
      window_issued_reg <= 1'b0;
      marker_issued_reg <= 1'b0;
    end else begin
      fetch_pend1_reg <= fetch_entry;
      fetch_pend2_reg <= fetch_pend1_reg;
      fetch_pend3_reg <= fetch_pend2_reg;
      if (fetch_entry) head_reg <= head_reg + 1'b1;
      if (fetch_pend3_reg) next_valid_reg <= 1'b1;
      else if (take_next) next_valid_reg <= 1'b0;

      window_issued_reg <= out_valid_reg & out_sof_reg & ~out_marker_reg & fft_cp_ready;
      marker_issued_reg <= out_valid_reg & out_marker_reg & fft_cp_ready;

      // Current symbol
      if (take_next) begin
        cur_valid_reg <= 1'b1;
        cur_left_reg  <= next_status_reg[ST_COMMIT_LSB+:NUM_ANT];
      end else if (symbol_done) begin
        cur_valid_reg <= 1'b0;
      end
      if (beat_sof) begin
        cur_left_reg   <= cur_left_reg & ~pick_onehot;
        cur_lane_reg   <= pick;
        cur_count_reg  <= cur_n_m1;
        cur_stream_reg <= 1'b1;
      end else if (beat_data) begin
        cur_count_reg <= cur_count_reg - 1'b1;
        if (last_data) cur_stream_reg <= 1'b0;
      end

      // Output beat
      if (load) begin
        out_valid_reg <= beat_data | beat_sof | beat_marker;
        out_sof_reg <= beat_sof | beat_marker;
        out_eof_reg <= last_data | beat_marker;
        out_marker_reg <= beat_marker;
        if (beat_sof) begin
          out_ant_reg  <= pick;
          out_peak_reg <= cur_status_reg[pick*16+:16];
        end else if (beat_marker) begin
          out_ant_reg  <= 2'd0;
          out_peak_reg <= 16'd0;
        end
        if (beat_sof || beat_data) out_data_reg <= pop_data;
        else if (beat_marker) out_data_reg <= 32'd0;
      end
    end
  end

  // Descriptor payloads hold data only
  always @(posedge clk) begin
    if (fetch_pend3_reg) begin
      next_desc_reg   <= ram_desc;
      next_status_reg <= ram_status;
    end
    if (take_next) begin
      cur_desc_reg   <= next_desc_reg;
      cur_status_reg <= next_status_reg;
    end
    if (beat_sof) out_desc_reg <= sof_desc;
    else if (beat_marker) out_desc_reg <= marker_desc;
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  assign queue_full = (level == ENTRIES[Q:0]);
  assign queue_tail = tail_reg[Q-1:0];
  assign queue_level = level;
  assign cp_fft_valid = out_valid_reg;
  assign cp_fft_sof = out_sof_reg;
  assign cp_fft_eof = out_eof_reg;
  assign cp_fft_marker = out_marker_reg;
  assign cp_fft_ant = out_ant_reg;
  assign cp_fft_desc = out_desc_reg;
  assign cp_fft_peak = out_peak_reg;
  assign cp_fft_data = out_data_reg;
  assign new_drops = new_drops_reg;
  assign window_issued = window_issued_reg;
  assign marker_issued = marker_issued_reg;
  assign busy = (tail_reg != head_reg) | fetch_pend1_reg | fetch_pend2_reg | fetch_pend3_reg |
      next_valid_reg | cur_valid_reg | out_valid_reg | (new_drops_reg != 2'd0) |
      window_issued_reg | marker_issued_reg;

endmodule
