// ============================================================================
// mrx_cp_window_harness.sv : exactly-once harness for window FIFO and interleaver
// ============================================================================

`include "mrx_defs.vh"

module mrx_cp_window_harness (
    input wire        clk,
    input wire        go,
    input wire        open_request,
    input wire        size_select,
    input wire [ 1:0] mask_select,
    input wire [31:0] data,
    input wire        ready,
    input wire        track_now,
    input wire        abort
);

  localparam integer NUM_ANT = 2;
  localparam integer FFT_LOG2_MAX = 4;
  localparam integer QUEUE_LOG2 = 2;
  localparam integer Q = QUEUE_LOG2;
  localparam integer PTR_W = FFT_LOG2_MAX;

  // --------------------------------------------------------------------------
  // Reset in the first cycle
  // --------------------------------------------------------------------------
  reg  init_reg = 1'b1;
  wire rst_n = ~init_reg;

  always @(posedge clk) init_reg <= 1'b0;

  // --------------------------------------------------------------------------
  // Marked beats: antenna 0 then antenna 1 for every sample
  // --------------------------------------------------------------------------
  reg next_ant_reg;
  reg win_open_reg;
  reg [3:0] win_pos_reg;
  reg [3:0] win_last_reg;
  reg [3:0] win_seq_reg;
  reg [1:0] win_mask_reg;
  reg [Q-1:0] win_entry_reg;
  reg [3:0] seq_reg;
  reg smp_old_reg;
  reg smp_last_reg;
  reg [3:0] smp_pos_reg;
  reg [3:0] smp_seq_old_reg;
  reg [1:0] smp_mask_old_reg;
  reg smp_new_reg;
  reg [3:0] smp_seq_new_reg;
  reg [1:0] smp_mask_new_reg;
  reg [Q-1:0] smp_entry_reg;

  wire queue_full;
  wire [Q-1:0] queue_tail;
  wire [Q:0] queue_level;

  wire first_beat = go & ~next_ant_reg;
  wire may_open = ~win_open_reg | (win_pos_reg == win_last_reg);
  wire [1:0] new_mask = (mask_select == 2'b00) ? 2'b11 : mask_select;
  wire open_now = first_beat & open_request & may_open & ~queue_full;

  wire cls_old = first_beat ? win_open_reg : smp_old_reg;
  wire cls_last = first_beat ? (win_open_reg & (win_pos_reg == win_last_reg)) : smp_last_reg;
  wire [3:0] cls_pos = first_beat ? win_pos_reg : smp_pos_reg;
  wire [3:0] cls_seq_old = first_beat ? win_seq_reg : smp_seq_old_reg;
  wire [1:0] cls_mask_old = first_beat ? win_mask_reg : smp_mask_old_reg;
  wire cls_new = first_beat ? open_now : smp_new_reg;
  wire [3:0] cls_seq_new = first_beat ? seq_reg : smp_seq_new_reg;
  wire [1:0] cls_mask_new = first_beat ? new_mask : smp_mask_new_reg;
  wire [Q-1:0] cls_entry = first_beat ? queue_tail : smp_entry_reg;

  wire beat_ant = next_ant_reg;
  wire beat_wr_old = go & cls_old & cls_mask_old[beat_ant];
  wire beat_wr_new = go & cls_new & cls_mask_new[beat_ant];

  // The lanes and the interleaver never branch on sample data, so for the
  // exactly-once proof the tracked beat carries a payload of 1 and every
  // other beat 0. A sample lost, duplicated or misplaced then shows as a 1
  // missing from its position or appearing at another.
  wire track_old;
  wire track_new;
`ifdef ONE_BIT_PAYLOAD
  wire [31:0] payload = {31'd0, track_old | track_new};
`else
  wire [31:0] payload = data;
`endif

  always @(posedge clk) begin
    if (!rst_n) begin
      next_ant_reg <= 1'b0;
      win_open_reg <= 1'b0;
      win_pos_reg <= 4'd0;
      win_last_reg <= 4'd3;
      win_seq_reg <= 4'd0;
      win_mask_reg <= 2'b00;
      win_entry_reg <= {Q{1'b0}};
      seq_reg <= 4'd0;
      smp_old_reg <= 1'b0;
      smp_last_reg <= 1'b0;
      smp_pos_reg <= 4'd0;
      smp_seq_old_reg <= 4'd0;
      smp_mask_old_reg <= 2'b00;
      smp_new_reg <= 1'b0;
      smp_seq_new_reg <= 4'd0;
      smp_mask_new_reg <= 2'b00;
      smp_entry_reg <= {Q{1'b0}};
    end else if (go) begin
      next_ant_reg <= ~next_ant_reg;
      if (first_beat) begin
        smp_old_reg <= cls_old;
        smp_last_reg <= cls_last;
        smp_pos_reg <= cls_pos;
        smp_seq_old_reg <= cls_seq_old;
        smp_mask_old_reg <= cls_mask_old;
        smp_new_reg <= cls_new;
        smp_seq_new_reg <= cls_seq_new;
        smp_mask_new_reg <= cls_mask_new;
        smp_entry_reg <= cls_entry;
        if (win_open_reg) begin
          win_pos_reg <= win_pos_reg + 1'b1;
          if (cls_last) win_open_reg <= 1'b0;
        end
        if (open_now) begin
          win_open_reg <= 1'b1;
          win_pos_reg <= 4'd1;
          win_last_reg <= size_select ? 4'd7 : 4'd3;
          win_seq_reg <= seq_reg;
          win_mask_reg <= new_mask;
          win_entry_reg <= queue_tail;
          seq_reg <= seq_reg + 1'b1;
        end
      end
    end
  end

  // Descriptor of a new window
  reg [`MRX_DESC_W-1:0] cap_desc;
  always @* begin
    cap_desc = {`MRX_DESC_W{1'b0}};
    cap_desc[`MRX_DESC_FFT_LOG2] = size_select ? 4'd3 : 4'd2;
    cap_desc[`MRX_DESC_SYMBOL] = {4'd0, seq_reg};
    cap_desc[`MRX_DESC_ANT_MASK] = {2'b00, new_mask};
  end

  // --------------------------------------------------------------------------
  // Lanes and interleaver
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

  // The framer drops an open window when the next sample shows that a lane
  // missed one, so the request comes with the first beat of a sample.
  wire [           1:0] miss_valid = {1'b0, abort & first_beat & win_open_reg};
  wire [       2*Q-1:0] miss_entry = {{Q{1'b0}}, win_entry_reg};

  genvar a;
  generate
    for (a = 0; a < NUM_ANT; a = a + 1) begin : g_lane
      mrx_cp_lane #(
          .FFT_LOG2_MAX(FFT_LOG2_MAX),
          .QUEUE_LOG2  (QUEUE_LOG2),
          .PTR_W       (PTR_W)
      ) u_lane (
          .clk           (clk),
          .rst_n         (rst_n),
          .beat_valid    (go & (beat_ant == a)),
          .beat_data     (payload),
          .beat_mag      (payload[15:0]),
          .beat_wr_old   (beat_wr_old),
          .beat_close    (cls_last),
          .beat_wr_new   (beat_wr_new),
          .beat_entry_new(cls_entry),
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

  wire                   out_valid;
  wire                   out_sof;
  wire                   out_eof;
  wire                   out_marker;
  wire [            1:0] out_ant;
  wire [`MRX_DESC_W-1:0] out_desc;
  wire [           15:0] out_peak;
  wire [           31:0] out_data;
  wire [            1:0] new_drops;
  wire                   window_issued;
  wire                   marker_issued;
  wire                   issue_busy;

  mrx_cp_interleave #(
      .NUM_ANT     (NUM_ANT),
      .FFT_LOG2_MAX(FFT_LOG2_MAX),
      .QUEUE_LOG2  (QUEUE_LOG2),
      .PTR_W       (PTR_W)
  ) u_interleave (
      .clk           (clk),
      .rst_n         (rst_n),
      .cap_valid     (open_now),
      .cap_desc      (cap_desc),
      .cap_mask      (new_mask),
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
      .cp_fft_valid  (out_valid),
      .fft_cp_ready  (ready),
      .cp_fft_sof    (out_sof),
      .cp_fft_eof    (out_eof),
      .cp_fft_marker (out_marker),
      .cp_fft_ant    (out_ant),
      .cp_fft_desc   (out_desc),
      .cp_fft_peak   (out_peak),
      .cp_fft_data   (out_data),
      .new_drops     (new_drops),
      .window_issued (window_issued),
      .marker_issued (marker_issued),
      .busy          (issue_busy)
  );

  // --------------------------------------------------------------------------
  // Tracked sample
  // --------------------------------------------------------------------------
  reg tracked_reg;
  reg [3:0] t_seq_reg;
  reg t_ant_reg;
  reg [3:0] t_pos_reg;
  reg [31:0] t_data_reg;
  reg t_seen_reg;
  reg t_dropped_reg;

  // An old-window beat counts only while its lane still holds the window. A
  // beat tracked in its old window and also written into a new one has a twin
  // there, at position 0.
  reg twin_reg;
  reg [3:0] twin_seq_reg;
  reg twin_seen_reg;
  reg twin_dropped_reg;

  assign track_old = track_now & ~tracked_reg & beat_wr_old & open_valid[beat_ant] &
      ~discard[beat_ant];
  assign track_new = track_now & ~tracked_reg & ~beat_wr_old & beat_wr_new;

  // Output position
  reg stream_reg;
  reg [3:0] o_pos_reg;
  reg [3:0] o_last_reg;
  reg [3:0] o_seq_reg;
  reg [1:0] o_ant_reg;

  wire accept = out_valid & out_sof & ready;
  wire accept_window = accept & ~out_marker;
  wire accept_marker = accept & out_marker;
  wire [3:0] out_seq = out_desc[11:8];
  wire [3:0] out_last = (out_desc[`MRX_DESC_FFT_LOG2] == 4'd3) ? 4'd7 : 4'd3;
  wire data_beat = accept_window | stream_reg;
  wire [3:0] beat_seq = accept_window ? out_seq : o_seq_reg;
  wire [1:0] beat_out_ant = accept_window ? out_ant : o_ant_reg;
  wire [3:0] beat_pos = accept_window ? 4'd0 : o_pos_reg;
  wire       hit = tracked_reg & data_beat & (beat_seq == t_seq_reg) &
      (beat_out_ant == {1'b0, t_ant_reg}) & (beat_pos == t_pos_reg);
  wire passed = tracked_reg & accept & (out_seq == t_seq_reg + 1'b1);
  wire twin_hit = twin_reg & data_beat & (beat_seq == twin_seq_reg) &
      (beat_out_ant == {1'b0, t_ant_reg}) & (beat_pos == 4'd0);
  wire twin_passed = twin_reg & accept & (out_seq == twin_seq_reg + 1'b1);

  always @(posedge clk) begin
    if (!rst_n) begin
      tracked_reg <= 1'b0;
      t_seq_reg <= 4'd0;
      t_ant_reg <= 1'b0;
      t_pos_reg <= 4'd0;
      t_data_reg <= 32'd0;
      t_seen_reg <= 1'b0;
      t_dropped_reg <= 1'b0;
      twin_reg <= 1'b0;
      twin_seq_reg <= 4'd0;
      twin_seen_reg <= 1'b0;
      twin_dropped_reg <= 1'b0;
      stream_reg <= 1'b0;
      o_pos_reg <= 4'd0;
      o_last_reg <= 4'd0;
      o_seq_reg <= 4'd0;
      o_ant_reg <= 2'd0;
    end else begin
      if (track_old || track_new) begin
        tracked_reg <= 1'b1;
        t_seq_reg   <= track_old ? cls_seq_old : cls_seq_new;
        t_ant_reg   <= beat_ant;
        t_pos_reg   <= track_old ? cls_pos : 4'd0;
        t_data_reg  <= payload;
        twin_reg    <= track_old & beat_wr_new;
        twin_seq_reg <= cls_seq_new;
      end
      if (hit) t_seen_reg <= 1'b1;
      if (accept_marker && tracked_reg && out_seq == t_seq_reg) t_dropped_reg <= 1'b1;
      if (twin_hit) twin_seen_reg <= 1'b1;
      if (accept_marker && twin_reg && out_seq == twin_seq_reg) twin_dropped_reg <= 1'b1;

      if (accept_window) begin
        stream_reg <= 1'b1;
        o_pos_reg  <= 4'd1;
        o_last_reg <= out_last;
        o_seq_reg  <= out_seq;
        o_ant_reg  <= out_ant;
      end else if (stream_reg) begin
        o_pos_reg <= o_pos_reg + 1'b1;
        if (o_pos_reg == o_last_reg) stream_reg <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // History for stability
  // --------------------------------------------------------------------------
  reg held_reg = 1'b0;
  reg [`MRX_DESC_W+52:0] held_payload_reg;
  wire [`MRX_DESC_W+52:0] link_payload = {
    out_sof, out_eof, out_marker, out_ant, out_desc, out_peak, out_data
  };

  always @(posedge clk) begin
    held_reg <= rst_n & out_valid & out_sof & ~ready;
    held_payload_reg <= link_payload;
  end

  // --------------------------------------------------------------------------
  // Pointer invariants of the lanes and the queue
  // --------------------------------------------------------------------------
  // These are checked with the properties, bounded and unbounded.
  // They rule out unreachable pointer states early, which the unbounded
  // engine would otherwise have to exclude one by one.
  localparam integer LANE_WORDS = 1 << (PTR_W - 1);
  localparam integer ENTRIES = 1 << Q;

  generate
    for (a = 0; a < NUM_ANT; a = a + 1) begin : g_lane_invariant
      wire [PTR_W-1:0] used = g_lane[a].u_lane.wr_ptr_reg - g_lane[a].u_lane.free_ptr_reg;
      wire [PTR_W-1:0] committed = g_lane[a].u_lane.commit_ptr_reg -
          g_lane[a].u_lane.free_ptr_reg;
      wire [PTR_W-1:0] fetched = g_lane[a].u_lane.fetch_ptr_reg - g_lane[a].u_lane.free_ptr_reg;
      wire [PTR_W-1:0] window = g_lane[a].u_lane.wr_ptr_reg - g_lane[a].u_lane.start_ptr_reg;
      wire [2:0] in_flight = {2'b00, g_lane[a].u_lane.pend1_reg} +
          {2'b00, g_lane[a].u_lane.pend2_reg} + {2'b00, g_lane[a].u_lane.pend3_reg};

      always @(posedge clk) begin
        if (rst_n) begin
          assert (used <= LANE_WORDS);
          assert (committed <= used);
          assert (fetched <= committed);
          assert (fetched == in_flight);
          assert (g_lane[a].u_lane.count_reg + in_flight <= 3'd4);
          assert (g_lane[a].u_lane.tail_reg == g_lane[a].u_lane.head_reg +
                  g_lane[a].u_lane.count_reg[1:0]);
          if (g_lane[a].u_lane.open_reg) begin
            assert (g_lane[a].u_lane.start_ptr_reg == g_lane[a].u_lane.commit_ptr_reg);
            assert (window <= used);
          end
        end
      end
    end
  endgenerate

  wire [Q:0] queued = u_interleave.tail_reg - u_interleave.head_reg;
  wire [Q:0] uncollected = u_interleave.tail_reg - u_interleave.collect_reg;
  wire [2:0] entry_pending = {2'b00, u_interleave.fetch_pend1_reg} +
      {2'b00, u_interleave.fetch_pend2_reg} + {2'b00, u_interleave.fetch_pend3_reg} +
      {2'b00, u_interleave.next_valid_reg};

  always @(posedge clk) begin
    if (rst_n) begin
      assert (queued <= ENTRIES);
      assert (uncollected <= queued);
      assert (entry_pending <= 3'd1);
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n) begin
      // The tracked sample appears once, with its data, at its antenna and index
`ifdef ONE_BIT_PAYLOAD
      if (hit) assert (out_data[0]);
`else
      if (hit) assert (out_data == t_data_reg);
`endif
      if (hit) assert (!t_seen_reg);

      // By the next symbol it has appeared, unless its symbol was dropped whole
      if (passed) assert (t_seen_reg || hit || t_dropped_reg);
      if (t_dropped_reg) assert (!t_seen_reg);

      // Its twin in a second window obeys the same rules
      if (twin_hit) assert (!twin_seen_reg);
      if (twin_passed) assert (twin_seen_reg || twin_hit || twin_dropped_reg);
      if (twin_dropped_reg) assert (!twin_seen_reg);
`ifdef ONE_BIT_PAYLOAD
      // No other position of the link carries it
      if (data_beat && out_data[0]) assert (hit || twin_hit);
`endif
`ifndef SKIP_STABLE
      // A window streams on consecutive clocks and the held payload is stable
      if (stream_reg) assert (out_valid && !out_sof);
      if (stream_reg) assert (out_eof == (o_pos_reg == o_last_reg));
      if (held_reg) assert (out_valid && link_payload == held_payload_reg);
`endif

      // The tracked sample reaches the FFT link, or leaves in a marker, within the depth
      cover (hit);
      cover (passed && t_dropped_reg);
    end
  end

endmodule
