// ============================================================================
// mrx_cp_checker.sv : bound assertions for mrx_cp and its lanes
// ============================================================================

module mrx_cp_checker #(
    parameter integer NUM_ANT      = 4,
    parameter integer FFT_LOG2_MAX = 12,
    parameter integer QUEUE_LOG2   = 6
) (
    input wire                  clk,
    input wire                  rst_n,
    input wire [     NUM_ANT:0] gate_en,
    input wire                  cap_valid,
    input wire [         175:0] cap_desc,
    input wire [   NUM_ANT-1:0] pm_ant_request,
    input wire [   NUM_ANT-1:0] cp_ant_hold,
    input wire                  cp_sym_start,
    input wire [   NUM_ANT-1:0] lane_busy,
    input wire [   NUM_ANT-1:0] lane_enable,
    input wire [QUEUE_LOG2-1:0] queue_tail,
    input wire                  queue_full,
    input wire [  QUEUE_LOG2:0] queue_level,
    input wire                  lost_symbol,
    input wire                  beat_valid,
    input wire [           1:0] beat_ant,
    input wire [          31:0] beat_data,
    input wire                  beat_wr_old,
    input wire                  beat_wr_new,
    input wire [QUEUE_LOG2-1:0] beat_entry_new,
    input wire [   NUM_ANT-1:0] open_valid,
    input wire [   NUM_ANT-1:0] discard,
    input wire                  fe_valid,
    input wire [          31:0] fe_index,
    input wire                  cp_framing,
    input wire                  cp_frame_req,
    input wire                  ctl_frame_ack,
    input wire                  sched_rd_en,
    input wire                  cp_fft_valid,
    input wire                  fft_cp_ready,
    input wire                  cp_fft_sof,
    input wire                  cp_fft_eof,
    input wire                  cp_fft_marker,
    input wire [           1:0] cp_fft_ant,
    input wire [         175:0] cp_fft_desc,
    input wire [          15:0] cp_fft_peak,
    input wire [          31:0] cp_fft_data
);

  // --------------------------------------------------------------------------
  // Window tracking on the FFT link
  // --------------------------------------------------------------------------
  localparam integer CNT_W = FFT_LOG2_MAX + 2;

  reg  [CNT_W-1:0] left_reg;
  reg  [     31:0] last_index_reg;
  reg              seen_reg;
  reg              req_open_reg;
  wire             accept_sof = cp_fft_valid & cp_fft_sof & fft_cp_ready & ~cp_fft_marker;
  wire [CNT_W-1:0] window_n = {{(CNT_W - 1) {1'b0}}, 1'b1} << cp_fft_desc[20:17];
  wire             streaming = (left_reg != {CNT_W{1'b0}});
  wire             new_index = fe_valid & seen_reg & (fe_index != last_index_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      left_reg <= {CNT_W{1'b0}};
      seen_reg <= 1'b0;
      last_index_reg <= 32'd0;
      req_open_reg <= 1'b0;
    end else begin
      if (accept_sof) left_reg <= window_n - 1'b1;
      else if (streaming) left_reg <= left_reg - 1'b1;
      if (fe_valid) begin
        seen_reg <= 1'b1;
        last_index_reg <= fe_index;
      end
      if (ctl_frame_ack) req_open_reg <= 1'b0;
      else if (cp_frame_req) req_open_reg <= 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // FFT link
  // --------------------------------------------------------------------------
  stable_while_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      cp_fft_valid && cp_fft_sof && !fft_cp_ready |=> cp_fft_valid &&
      $stable(
      {cp_fft_sof, cp_fft_eof, cp_fft_marker, cp_fft_ant, cp_fft_desc, cp_fft_peak, cp_fft_data}
  ));

  marker_is_single_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      cp_fft_valid && cp_fft_marker |-> cp_fft_sof && cp_fft_eof && cp_fft_desc[76]);

  window_is_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
      streaming |-> cp_fft_valid && !cp_fft_sof && !cp_fft_marker);

  eof_on_last_sample :
  assert property (@(posedge clk) disable iff (!rst_n)
      streaming |-> (cp_fft_eof == (left_reg == {{(CNT_W - 1) {1'b0}}, 1'b1})));

  no_beat_between_windows :
  assert property (@(posedge clk) disable iff (!rst_n) !streaming && cp_fft_valid |-> cp_fft_sof);

  window_antenna_in_mask :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept_sof |-> cp_fft_desc[65+cp_fft_ant] && !cp_fft_desc[76]);

  // --------------------------------------------------------------------------
  // Symbols in capture order
  // --------------------------------------------------------------------------
  // Every capture gets a sequence number, and the link numbers its symbols in
  // the order they start. A new symbol starts with a marker, a new descriptor
  // or an antenna that does not ascend.
  localparam integer Q = QUEUE_LOG2;
  localparam integer ENTRIES = 1 << Q;
  localparam integer SEQ_W = Q + 2;

  reg [SEQ_W-1:0] cap_seq_reg;
  reg [SEQ_W-1:0] link_seq_reg;
  reg [SEQ_W-1:0] seq_by_entry[0:ENTRIES-1];
  reg link_open_reg;
  reg [15:0] link_id_reg;
  reg [1:0] link_ant_reg;
  reg [SEQ_W-1:0] cur_seq_reg;
  reg [CNT_W-1:0] out_pos_reg;

  wire accept_head = cp_fft_valid & cp_fft_sof & fft_cp_ready;
  wire             symbol_start = accept_head & (~link_open_reg | cp_fft_marker |
      (cp_fft_desc[15:0] != link_id_reg) | (cp_fft_ant <= link_ant_reg));
  wire [SEQ_W-1:0] beat_seq = symbol_start ? link_seq_reg : cur_seq_reg;
  wire [SEQ_W-1:0] outstanding = cap_seq_reg - link_seq_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      cap_seq_reg   <= {SEQ_W{1'b0}};
      link_seq_reg  <= {SEQ_W{1'b0}};
      link_open_reg <= 1'b0;
      link_id_reg   <= 16'd0;
      link_ant_reg  <= 2'd0;
      cur_seq_reg   <= {SEQ_W{1'b0}};
      out_pos_reg   <= {CNT_W{1'b0}};
    end else begin
      if (cap_valid) cap_seq_reg <= cap_seq_reg + 1'b1;
      if (symbol_start) begin
        link_seq_reg <= link_seq_reg + 1'b1;
        cur_seq_reg  <= link_seq_reg;
      end
      if (accept_head) begin
        link_open_reg <= ~cp_fft_marker;
        link_id_reg   <= cp_fft_desc[15:0];
        link_ant_reg  <= cp_fft_ant;
      end
      if (accept_sof) out_pos_reg <= {{(CNT_W - 1) {1'b0}}, 1'b1};
      else if (streaming) out_pos_reg <= out_pos_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (cap_valid) seq_by_entry[queue_tail] <= cap_seq_reg;
  end

  // --------------------------------------------------------------------------
  // Tracked sample
  // --------------------------------------------------------------------------
  // A marked beat is picked by a free-running LFSR whenever no sample is
  // tracked, and followed until the symbol after its own starts on the link.
  // A beat of an old window counts only while its lane still holds the window,
  // because a dropped window can be sent as a marker before its last beat.
  reg [15:0] lfsr_reg;
  reg [Q-1:0] lane_entry_reg[0:NUM_ANT-1];
  reg [CNT_W-1:0] lane_pos_reg[0:NUM_ANT-1];
  reg tracked_reg;
  reg [SEQ_W-1:0] t_seq_reg;
  reg [1:0] t_ant_reg;
  reg [CNT_W-1:0] t_pos_reg;
  reg [31:0] t_data_reg;
  reg t_seen_reg;
  reg t_dropped_reg;
  integer a;

  wire pick = ~tracked_reg & beat_valid & (lfsr_reg[2:0] == 3'd0);
  wire lane_holds = open_valid[beat_ant] & ~discard[beat_ant];
  wire pick_old = pick & beat_wr_old & lane_holds & ~(beat_wr_new & lfsr_reg[3]);
  wire pick_new = pick & beat_wr_new & ~pick_old;
  wire [Q-1:0] pick_entry = pick_old ? lane_entry_reg[beat_ant] : beat_entry_new;
  wire [CNT_W-1:0] pick_pos = pick_old ? lane_pos_reg[beat_ant] : {CNT_W{1'b0}};
  wire [SEQ_W-1:0] pick_seq = (cap_valid && queue_tail == pick_entry) ? cap_seq_reg :
      seq_by_entry[pick_entry];

  wire data_beat = accept_sof | streaming;
  wire [CNT_W-1:0] beat_pos = accept_sof ? {CNT_W{1'b0}} : out_pos_reg;
  wire             hit = tracked_reg & data_beat & (beat_seq == t_seq_reg) &
      (cp_fft_ant == t_ant_reg) & (beat_pos == t_pos_reg);
  wire passed = tracked_reg & symbol_start & (link_seq_reg == t_seq_reg + 1'b1);
  wire dropped = tracked_reg & accept_head & cp_fft_marker & (beat_seq == t_seq_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      lfsr_reg      <= 16'hACE1;
      tracked_reg   <= 1'b0;
      t_seq_reg     <= {SEQ_W{1'b0}};
      t_ant_reg     <= 2'd0;
      t_pos_reg     <= {CNT_W{1'b0}};
      t_data_reg    <= 32'd0;
      t_seen_reg    <= 1'b0;
      t_dropped_reg <= 1'b0;
      for (a = 0; a < NUM_ANT; a = a + 1) begin
        lane_entry_reg[a] <= {Q{1'b0}};
        lane_pos_reg[a]   <= {CNT_W{1'b0}};
      end
    end else begin
      lfsr_reg <= {lfsr_reg[14:0], lfsr_reg[15] ^ lfsr_reg[13] ^ lfsr_reg[12] ^ lfsr_reg[10]};

      // Window and position of every marked beat, per lane
      if (beat_valid && beat_wr_old) lane_pos_reg[beat_ant] <= lane_pos_reg[beat_ant] + 1'b1;
      if (beat_valid && beat_wr_new) begin
        lane_entry_reg[beat_ant] <= beat_entry_new;
        lane_pos_reg[beat_ant]   <= {{(CNT_W - 1) {1'b0}}, 1'b1};
      end

      if (pick_old || pick_new) begin
        tracked_reg   <= 1'b1;
        t_seq_reg     <= pick_seq;
        t_ant_reg     <= beat_ant;
        t_pos_reg     <= pick_pos;
        t_data_reg    <= beat_data;
        t_seen_reg    <= 1'b0;
        t_dropped_reg <= 1'b0;
      end else if (passed) begin
        tracked_reg <= 1'b0;
      end else begin
        if (hit) t_seen_reg <= 1'b1;
        if (dropped) t_dropped_reg <= 1'b1;
      end
    end
  end

  // A captured symbol reaches the link once, as windows or a marker
  symbol_was_captured :
  assert property (@(posedge clk) disable iff (!rst_n)
      symbol_start |-> outstanding != {SEQ_W{1'b0}});

  // The tracked sample reaches the link once, at its antenna and position, with its data
  tracked_sample_data :
  assert property (@(posedge clk) disable iff (!rst_n) hit |-> cp_fft_data == t_data_reg);

  tracked_sample_once :
  assert property (@(posedge clk) disable iff (!rst_n) hit |-> !t_seen_reg && !t_dropped_reg);

  tracked_sample_arrives :
  assert property (@(posedge clk) disable iff (!rst_n) passed |-> t_seen_reg || t_dropped_reg);

  tracked_sample_seen :
  cover property (@(posedge clk) disable iff (!rst_n) passed && t_seen_reg);

  tracked_sample_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) passed && t_dropped_reg);

  // A skip symbol leaves only as a burst-end marker
  wire link_skip = cp_fft_valid & cp_fft_sof & (cp_fft_desc[35:34] == 2'd0);

  skip_only_as_marker :
  assert property (@(posedge clk) disable iff (!rst_n) link_skip |-> cp_fft_marker);

  burst_end_marker_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_skip |-> cp_fft_desc[38] && !cp_fft_desc[37] && cp_fft_desc[71:69] == 3'd0 &&
      cp_fft_desc[68:65] == 4'd0);

  burst_end_marker_sent :
  cover property (@(posedge clk) disable iff (!rst_n) link_skip && fft_cp_ready);

  // Burst state of the captured symbols
  wire cap_skip = cap_valid & (cap_desc[35:34] == 2'd0);
  wire cap_closes = cap_desc[38] | cap_desc[174];
  reg  open_reg;

  always @(posedge clk) begin
    if (!rst_n) open_reg <= 1'b0;
    else if (cap_valid) open_reg <= ~cap_skip & ~cap_closes;
  end

  // Every symbol start with a burst open is captured or lost, so a skip
  // sends its marker at once and exactly one marker ends each open burst.
  open_burst_symbol_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      cp_sym_start && open_reg |-> cap_valid || lost_symbol);

  marker_only_for_open_burst :
  assert property (@(posedge clk) disable iff (!rst_n) cap_skip |-> open_reg);

  open_burst_leaves_entry :
  assert property (@(posedge clk) disable iff (!rst_n) open_reg |-> !queue_full);

  marker_takes_last_entry :
  cover property (@(posedge clk) disable iff (!rst_n)
      cap_skip && queue_level == {1'b0, {QUEUE_LOG2{1'b1}}});

  // --------------------------------------------------------------------------
  // Frame and fe links
  // --------------------------------------------------------------------------
  one_request_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) req_open_reg |-> !cp_frame_req);

  index_advances_while_framing :
  assert property (@(posedge clk) disable iff (!rst_n)
      new_index && cp_framing |-> fe_index == last_index_reg + 32'd1);

  // --------------------------------------------------------------------------
  // Power hold
  // --------------------------------------------------------------------------
  // ANT_MASK comes from the request of the capture cycle, and the captured
  // antennas are held from the cycle after
  wire [3:0] cap_mask = cap_desc[68:65];

  mask_from_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      ##1 cap_valid |-> (cap_mask[NUM_ANT-1:0] & ~$past(pm_ant_request)) == 0);

  captured_antennas_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      cap_valid |-> (cap_mask[NUM_ANT-1:0] & ~cp_ant_hold) == 0);

  // A lane that is neither requested nor held gets beats from no window, so
  // its gate opens only to drain data it already holds
  genvar lane;
  generate
    for (lane = 0; lane < NUM_ANT; lane = lane + 1) begin : g_lane_power
      unpowered_lane_idle :
      assert property (@(posedge clk) disable iff (!rst_n)
          !$past(pm_ant_request[lane]) && !$past(cp_ant_hold[lane]) && !lane_busy[lane] |->
          !lane_enable[lane]);
    end
  endgenerate

  symbol_start_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) cp_sym_start |=> !cp_sym_start);

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------
  gates_open_in_reset :
  assert property (@(posedge clk) !rst_n |-> (&gate_en));

  // The first reset edge may reach a gated flop before its gate latch has opened
  quiet_in_reset :
  assert property (@(posedge clk)
      !rst_n ##1 !rst_n ##1 !rst_n |-> !cp_fft_valid && !cp_frame_req && !sched_rd_en);

endmodule

// ============================================================================
// Lane bookkeeping
// ============================================================================

module mrx_cp_lane_checker #(
    parameter integer PTR_W = 12
) (
    input wire             clk,
    input wire             rst_n,
    input wire [PTR_W-1:0] wr_ptr_reg,
    input wire [PTR_W-1:0] commit_ptr_reg,
    input wire [PTR_W-1:0] start_ptr_reg,
    input wire [PTR_W-1:0] fetch_ptr_reg,
    input wire [PTR_W-1:0] free_ptr_reg,
    input wire [PTR_W-1:0] used,
    input wire [      2:0] count_reg,
    input wire [      1:0] sub_reg,
    input wire [      1:0] pack_count_reg,
    input wire             open_reg,
    input wire             take_old,
    input wire             beat_close,
    input wire             overflow,
    input wire             rd_pop,
    input wire             rd_skip,
    input wire             pend1_reg,
    input wire             pend2_reg,
    input wire             pend3_reg
);

  localparam integer DEPTH = 1 << (PTR_W - 1);

  wire [PTR_W-1:0] unread = wr_ptr_reg - free_ptr_reg;
  wire [PTR_W-1:0] committed = commit_ptr_reg - free_ptr_reg;
  wire [PTR_W-1:0] fetched = fetch_ptr_reg - free_ptr_reg;
  wire [PTR_W-1:0] window = wr_ptr_reg - start_ptr_reg;
  wire [      2:0] in_flight = {2'b00, pend1_reg} + {2'b00, pend2_reg} + {2'b00, pend3_reg};

  occupancy_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) unread <= DEPTH && used <= DEPTH);

  landed_words_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      used == unread + {{(PTR_W - 3) {1'b0}}, count_reg});

  commit_within_written :
  assert property (@(posedge clk) disable iff (!rst_n) committed <= unread);

  fetch_within_commit :
  assert property (@(posedge clk) disable iff (!rst_n) fetched <= committed);

  in_flight_matches_fetch :
  assert property (@(posedge clk) disable iff (!rst_n) fetched == in_flight);

  buffer_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) count_reg + in_flight <= 3'd4);

  open_window_after_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      open_reg |-> (start_ptr_reg == commit_ptr_reg) && (window <= unread));

  closed_lane_committed :
  assert property (@(posedge clk) disable iff (!rst_n)
      !open_reg |-> (wr_ptr_reg == commit_ptr_reg) && (pack_count_reg == 2'd0));

  empty_buffer_at_word_start :
  assert property (@(posedge clk) disable iff (!rst_n) count_reg == 3'd0 |-> sub_reg == 2'd0);

  pop_needs_data :
  assert property (@(posedge clk) disable iff (!rst_n) rd_pop |-> count_reg != 3'd0);

  skip_on_window_boundary :
  assert property (@(posedge clk) disable iff (!rst_n) rd_skip |-> sub_reg == 2'd0 && !rd_pop);

  close_on_word_boundary :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_old && beat_close && !overflow |-> pack_count_reg == 2'd3);

endmodule

// ============================================================================
// Queue and issue bookkeeping
// ============================================================================

module mrx_cp_interleave_checker #(
    parameter integer QUEUE_LOG2   = 6,
    parameter integer FFT_LOG2_MAX = 12
) (
    input wire                  clk,
    input wire                  rst_n,
    input wire [  QUEUE_LOG2:0] tail_reg,
    input wire [  QUEUE_LOG2:0] collect_reg,
    input wire [  QUEUE_LOG2:0] head_reg,
    input wire                  fetch_pend1_reg,
    input wire                  fetch_pend2_reg,
    input wire                  fetch_pend3_reg,
    input wire                  next_valid_reg,
    input wire                  cur_valid_reg,
    input wire                  cur_stream_reg,
    input wire [FFT_LOG2_MAX:0] cur_count_reg,
    input wire [FFT_LOG2_MAX:0] cur_n,
    input wire                  out_valid_reg,
    input wire                  out_sof_reg,
    input wire                  out_eof_reg,
    input wire                  out_marker_reg
);

  wire [QUEUE_LOG2:0] queued = tail_reg - head_reg;
  wire [QUEUE_LOG2:0] uncollected = tail_reg - collect_reg;
  wire [         2:0] entry_pending = {2'b00, fetch_pend1_reg} + {2'b00, fetch_pend2_reg} +
      {2'b00, fetch_pend3_reg} + {2'b00, next_valid_reg};

  collect_within_queue :
  assert property (@(posedge clk) disable iff (!rst_n) uncollected <= queued);

  one_entry_in_fetch :
  assert property (@(posedge clk) disable iff (!rst_n) entry_pending <= 3'd1);

  stream_inside_symbol :
  assert property (@(posedge clk) disable iff (!rst_n)
      cur_stream_reg |-> cur_valid_reg && cur_count_reg != 0 && cur_count_reg < cur_n);

  marker_is_one_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid_reg && out_marker_reg |-> out_sof_reg && out_eof_reg && !cur_stream_reg);

  window_sof_not_eof :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid_reg && out_sof_reg && !out_marker_reg |-> !out_eof_reg && cur_stream_reg);

endmodule

bind mrx_cp mrx_cp_checker #(
    .NUM_ANT     (NUM_ANT),
    .FFT_LOG2_MAX(FFT_LOG2_MAX),
    .QUEUE_LOG2  (QUEUE_LOG2)
) u_mrx_cp_checker (.*);

bind mrx_cp_lane mrx_cp_lane_checker #(.PTR_W(PTR_W)) u_mrx_cp_lane_checker (.*);

bind mrx_cp_interleave mrx_cp_interleave_checker #(
    .QUEUE_LOG2  (QUEUE_LOG2),
    .FFT_LOG2_MAX(FFT_LOG2_MAX)
) u_mrx_cp_interleave_checker (.*);
