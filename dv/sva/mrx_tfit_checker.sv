// ============================================================================
// mrx_tfit_checker.sv : mrx_tfit link, slot and pipeline assertions
// ============================================================================

module mrx_tfit_checker (
    input logic         clk,
    input logic         rst_n,
    input logic         tbl_req_valid,
    input logic [  5:0] tbl_req_id,
    input logic         tbl_rsp_valid,
    input logic         tfit_ffit_valid,
    input logic         ffit_tfit_ready,
    input logic [200:0] tfit_ffit_payload,
    input logic         slot_reset,
    input logic         slot_reset_index,
    input logic [  1:0] slot_busy,
    input logic         snapshot,
    input logic         finish_active,
    input logic         finish_last,
    input logic         queue_store,
    input logic [  8:0] queue_level,
    input logic [  8:0] queue_head,
    input logic [  8:0] queue_tail,
    input logic         hist_rd_en,
    input logic         tfit_hist_free,
    input logic         ls_tfit_valid,
    input logic         partial_write,
    input logic         final_write,
    input logic         end_beat,
    input logic         stream_beat,
    input logic         tfit_ls_valid,
    input logic         tfit_ls_last,
    input logic [  1:0] tfit_ls_ant
);

  wire owned = tbl_req_valid && (tbl_req_id >= 6'h1C) && (tbl_req_id <= 6'h1F);

  // Table bus answers four cycles after an owned request and never otherwise
  property p_table_answer;
    @(posedge clk) disable iff (!rst_n) owned |-> ##4 tbl_rsp_valid;
  endproperty
  a_table_answer :
  assert property (p_table_answer);

  property p_table_unasked;
    @(posedge clk) disable iff (!rst_n) tbl_rsp_valid |-> $past(
        owned, 4
    );
  endproperty
  a_table_unasked :
  assert property (p_table_unasked);

  // Record link holds its payload while stalled
  property p_record_stable;
    @(posedge clk) disable iff (!rst_n)
      tfit_ffit_valid && !ffit_tfit_ready |=> tfit_ffit_valid && $stable(
        tfit_ffit_payload
    );
  endproperty
  a_record_stable :
  assert property (p_record_stable);

  // A stream slot is taken only while mrx_ffit does not own it
  property p_slot_free_on_take;
    @(posedge clk) disable iff (!rst_n) slot_reset |-> !slot_busy[slot_reset_index];
  endproperty
  a_slot_free_on_take :
  assert property (p_slot_free_on_take);

  // The finisher never loses a snapshot
  property p_snapshot_spacing;
    @(posedge clk) disable iff (!rst_n) finish_active && !finish_last |-> !snapshot;
  endproperty
  a_snapshot_spacing :
  assert property (p_snapshot_spacing);

  // The symbol queue never takes a 257th entry
  property p_queue_bound;
    @(posedge clk) disable iff (!rst_n) queue_level <= 9'd256;
  endproperty
  a_queue_bound :
  assert property (p_queue_bound);

  // The level is counted and must match the pointers
  property p_queue_level_count;
    @(posedge clk) disable iff (!rst_n) queue_level == queue_tail - queue_head;
  endproperty
  a_queue_level_count :
  assert property (p_queue_level_count);

  property p_free_needs_entry;
    @(posedge clk) disable iff (!rst_n) tfit_hist_free |-> $past(
        queue_level
    ) != 9'd0;
  endproperty
  a_free_needs_entry :
  assert property (p_free_needs_entry);


  // Overlapped antennas never write the partial noise RAM in one cycle
  property p_partial_single_writer;
    @(posedge clk) disable iff (!rst_n) !(partial_write && final_write);
  endproperty
  a_partial_single_writer :
  assert property (p_partial_single_writer);

  // An antenna's end beat is queued behind its last stream beat
  property p_end_after_beats;
    @(posedge clk) disable iff (!rst_n) !(end_beat && stream_beat);
  endproperty
  a_end_after_beats :
  assert property (p_end_after_beats);

  // Beats of one antenna to mrx_ls are not interleaved with another's
  logic       beat_open;
  logic [1:0] beat_ant;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_open <= 1'b0;
      beat_ant  <= 2'd0;
    end else if (tfit_ls_valid) begin
      beat_open <= !tfit_ls_last;
      beat_ant  <= tfit_ls_ant;
    end
  end

  property p_antenna_beats_together;
    @(posedge clk) disable iff (!rst_n) tfit_ls_valid && beat_open |-> tfit_ls_ant == beat_ant;
  endproperty
  a_antenna_beats_together :
  assert property (p_antenna_beats_together);

  // Beat flags are low between beats
  a_last_with_valid :
  assert property (@(posedge clk) disable iff (!rst_n) tfit_ls_last |-> tfit_ls_valid);
endmodule

bind mrx_tfit mrx_tfit_checker u_tfit_checker (
    .clk              (gated_clk),
    .rst_n            (rst_n),
    .tbl_req_valid    (tbl_req_valid),
    .tbl_req_id       (tbl_req_id),
    .tbl_rsp_valid    (tbl_rsp_valid),
    .tfit_ffit_valid  (tfit_ffit_valid),
    .ffit_tfit_ready  (ffit_tfit_ready),
    .tfit_ffit_payload({tfit_ffit_info, tfit_ffit_desc}),
    .slot_reset       (slot_reset),
    .slot_reset_index (slot_reset_index),
    .slot_busy        (u_engine.slot_busy_reg),
    .snapshot         (u_datapath.snapshot),
    .finish_active    (u_datapath.u_finish.finish_active_reg),
    .finish_last      (u_datapath.u_finish.finish_last),
    .queue_store      (u_sched.arrival_store),
    .queue_level      (queue_level),
    .queue_head       (u_sched.head_reg),
    .queue_tail       (u_sched.tail_reg),
    .hist_rd_en       (tfit_hist_rd_en),
    .tfit_hist_free   (tfit_hist_free),
    .ls_tfit_valid    (ls_tfit_valid),
    .partial_write    (u_datapath.u_finish.u_residual.partial_write),
    .final_write      (u_datapath.u_finish.u_residual.final_write),
    .end_beat         (u_datapath.u_finish.f0_end_reg),
    .stream_beat      (u_datapath.u_finish.f0_beat_reg),
    .tfit_ls_valid    (tfit_ls_valid),
    .tfit_ls_last     (tfit_ls_last),
    .tfit_ls_ant      (tfit_ls_ant)
);

// ============================================================================
// History slot release
// ============================================================================
// Every symbol that arrives with a history slot is recorded with the slot of
// each antenna, and each tfit_hist_free releases the oldest recorded symbol.
// A slot counts as live again from its next notice.

module mrx_tfit_hist_checker #(
    parameter integer NUM_ANT = 4,
    parameter integer SLOT_W  = 9
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   ls_tfit_valid,
    input logic                   ls_tfit_open,
    input logic [`MRX_DESC_W-1:0] ls_tfit_desc,
    input logic [            1:0] ls_tfit_ant,
    input logic [     SLOT_W-1:0] ls_tfit_slot,
    input logic                   hist_rd_en,
    input logic [            1:0] hist_rd_ant,
    input logic [     SLOT_W-1:0] hist_rd_slot,
    input logic                   tfit_hist_free
);

  // Kept for four antennas, so the 2-bit antenna fields index them directly
  localparam integer SLOTS = 1 << SLOT_W;

  logic [4*SLOT_W-1:0] symbol_slots[0:255];
  logic [         3:0] symbol_ants [0:255];
  logic [   SLOTS-1:0] released    [0:3];
  logic [         7:0] arrival_index;
  logic [         7:0] release_index;
  logic [        15:0] last_id;
  logic                any_notice;

  wire        notice = ls_tfit_valid | ls_tfit_open;
  wire [15:0] notice_id = {ls_tfit_desc[`MRX_DESC_FRAME], ls_tfit_desc[`MRX_DESC_SYMBOL]};
  wire        notice_new = notice & (!any_notice | (notice_id != last_id));
  wire        notice_slot = notice & !ls_tfit_desc[`MRX_DESC_DROP];
  wire [ 7:0] notice_index = notice_new ? arrival_index : arrival_index - 8'd1;

  // Slot released by a pulse in this very cycle
  wire [4*SLOT_W-1:0] freeing_slots = symbol_slots[release_index];
  wire [SLOT_W-1:0] freeing_slot = freeing_slots[hist_rd_ant*SLOT_W+:SLOT_W];
  wire freeing_now = tfit_hist_free & symbol_ants[release_index][hist_rd_ant] &
      (freeing_slot == hist_rd_slot);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arrival_index <= 8'd0;
      release_index <= 8'd0;
      last_id       <= 16'd0;
      any_notice    <= 1'b0;
      for (int ant = 0; ant < 4; ant++) released[ant] <= '0;
    end else begin
      if (notice) begin
        last_id    <= notice_id;
        any_notice <= 1'b1;
      end

      // release of the oldest symbol
      if (tfit_hist_free) begin
        for (int ant = 0; ant < NUM_ANT; ant++) begin
          if (symbol_ants[release_index][ant])
            released[ant][freeing_slots[ant*SLOT_W+:SLOT_W]] <= 1'b1;
        end
        release_index <= release_index + 8'd1;
      end

      // arrivals and later antenna frames of the newest symbol
      if (notice_slot) begin
        if (notice_new) begin
          symbol_ants[notice_index] <= 4'd1 << ls_tfit_ant;
          arrival_index             <= arrival_index + 8'd1;
        end else begin
          symbol_ants[notice_index][ls_tfit_ant] <= 1'b1;
        end
        symbol_slots[notice_index][ls_tfit_ant*SLOT_W+:SLOT_W] <= ls_tfit_slot;
        released[ls_tfit_ant][ls_tfit_slot] <= 1'b0;
      end
    end
  end

  // No history read of a slot after its release
  a_read_live_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      hist_rd_en |-> !released[hist_rd_ant][hist_rd_slot] && !freeing_now);
endmodule

bind mrx_tfit mrx_tfit_hist_checker #(
    .NUM_ANT(NUM_ANT),
    .SLOT_W (SLOT_W)
) u_hist_checker (
    .clk           (gated_clk),
    .rst_n         (rst_n),
    .ls_tfit_valid (ls_tfit_valid),
    .ls_tfit_open  (ls_tfit_open),
    .ls_tfit_desc  (ls_tfit_desc),
    .ls_tfit_ant   (ls_tfit_ant),
    .ls_tfit_slot  (ls_tfit_slot),
    .hist_rd_en    (tfit_hist_rd_en),
    .hist_rd_ant   (tfit_hist_rd_ant),
    .hist_rd_slot  (tfit_hist_rd_slot),
    .tfit_hist_free(tfit_hist_free)
);

// ============================================================================
// Operand isolation of the time-fit multipliers
// ============================================================================
// Each assertion covers the multipliers of one stage: their operands change
// only in the cycles that carry a window term or a stream through it.

module mrx_tfit_isolation_checker (
    input logic         clk,
    input logic         rst_n,
    input logic [  3:0] lane_valid,
    input logic [127:0] lane_pilot,
    input logic [ 95:0] lane_wa,
    input logic [ 95:0] lane_wb,
    input logic [ 67:0] lane_center_i,
    input logic [ 67:0] lane_center_q,
    input logic [  4:0] lane_time,
    input logic         stream_valid,
    input logic [ 87:0] shift_operands,
    input logic         cross_valid,
    input logic [189:0] cross_operands,
    input logic         scale_valid,
    input logic [ 59:0] scale_operands,
    input logic         noise_valid,
    input logic [ 62:0] noise_operands,
    input logic         square_valid,
    input logic [ 31:0] square_operands
);

  // Data registers are not reset, so the checks start once they have flushed
  logic [5:0] flushed = 6'd0;
  logic       armed;

  always @(posedge clk) begin
    if (!rst_n) flushed <= 6'd1;
    else if (flushed != 6'd0 && flushed != 6'd40) flushed <= flushed + 6'd1;
  end

  assign armed = (flushed == 6'd40);

  for (genvar lane = 0; lane < 4; lane++) begin : g_lane
    // Weight and pilot products, centred squares and time products of a lane
    a_lane_operands :
    assert property (@(posedge clk) disable iff (!rst_n || !armed)
        !lane_valid[lane] |-> $stable({lane_pilot[32*lane+:32], lane_wa[24*lane+:24],
            lane_wb[24*lane+:24], lane_center_i[17*lane+:17], lane_center_q[17*lane+:17]}));
  end

  a_time_operand :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) lane_valid == 4'd0 |-> $stable(lane_time));

  // Residual: reference shifts, cross products, scale and noise multiply
  a_shift_operands :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) !stream_valid |-> $stable(shift_operands));

  a_cross_operands :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) !cross_valid |-> $stable(cross_operands));

  a_scale_operands :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) !scale_valid |-> $stable(scale_operands));

  a_noise_operands :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) !noise_valid |-> $stable(noise_operands));

  // Squares of the antenna SNR report
  a_square_operands :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) !square_valid |-> $stable(square_operands));
endmodule

bind mrx_tfit mrx_tfit_isolation_checker u_tfit_isolation_checker (
    .clk            (gated_clk),
    .rst_n          (rst_n),
    .lane_valid     (u_datapath.u_lanes.lane_valid_reg),
    .lane_pilot     ({u_datapath.u_lanes.lane_pilot_reg[3], u_datapath.u_lanes.lane_pilot_reg[2],
        u_datapath.u_lanes.lane_pilot_reg[1], u_datapath.u_lanes.lane_pilot_reg[0]}),
    .lane_wa        ({u_datapath.u_lanes.lane_wa_reg[3], u_datapath.u_lanes.lane_wa_reg[2],
        u_datapath.u_lanes.lane_wa_reg[1], u_datapath.u_lanes.lane_wa_reg[0]}),
    .lane_wb        ({u_datapath.u_lanes.lane_wb_reg[3], u_datapath.u_lanes.lane_wb_reg[2],
        u_datapath.u_lanes.lane_wb_reg[1], u_datapath.u_lanes.lane_wb_reg[0]}),
    .lane_center_i  ({u_datapath.u_lanes.lane_center_i_reg[3], u_datapath.u_lanes.lane_center_i_reg[2],
        u_datapath.u_lanes.lane_center_i_reg[1], u_datapath.u_lanes.lane_center_i_reg[0]}),
    .lane_center_q  ({u_datapath.u_lanes.lane_center_q_reg[3], u_datapath.u_lanes.lane_center_q_reg[2],
        u_datapath.u_lanes.lane_center_q_reg[1], u_datapath.u_lanes.lane_center_q_reg[0]}),
    .lane_time      (u_datapath.u_lanes.lane_time_reg),
    .stream_valid   (u_datapath.u_finish.u_residual.stream_valid),
    .shift_operands ({u_datapath.u_finish.u_residual.sum_wa, u_datapath.u_finish.u_residual.sum_wb,
        u_datapath.u_finish.u_residual.sum_reference}),
    .cross_valid    (u_datapath.u_finish.u_residual.meta_reg[4][u_datapath.u_finish.u_residual.META_W-3]),
    .cross_operands ({u_datapath.u_finish.u_residual.f4_a_i_reg, u_datapath.u_finish.u_residual.f4_a_q_reg,
        u_datapath.u_finish.u_residual.f4_b_i_reg, u_datapath.u_finish.u_residual.f4_b_q_reg,
        u_datapath.u_finish.u_residual.tp_i_reg[4], u_datapath.u_finish.u_residual.tp_q_reg[4],
        u_datapath.u_finish.u_residual.p_i_reg[4], u_datapath.u_finish.u_residual.p_q_reg[4]}),
    .scale_valid    (u_datapath.u_finish.u_residual.meta_reg[10][u_datapath.u_finish.u_residual.META_W-3]),
    .scale_operands ({u_datapath.u_finish.u_residual.meta_reg[10][u_datapath.u_finish.u_residual.META_W-9-:18],
        u_datapath.u_finish.u_residual.residual_reg}),
    .noise_valid    (u_datapath.u_finish.u_residual.n1_valid_reg),
    .noise_operands ({u_datapath.u_finish.u_residual.n1_recip_reg, u_datapath.u_finish.u_residual.n1_sum_reg}),
    .square_valid   (u_datapath.u_finish.u_residual.u_snr.value_valid_reg),
    .square_operands({u_datapath.u_finish.u_residual.u_snr.value_q_reg, u_datapath.u_finish.u_residual.u_snr.value_i_reg})
);

// ============================================================================
// Stream buffer write queues
// ============================================================================

module mrx_tfit_stream_checker #(
    parameter integer FFT_LOG2_MAX = 12
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    stream_wr_en,
    input logic [FFT_LOG2_MAX-1:0] stream_wr_addr,
    input logic                    write_same,
    input logic                    stream_push,
    input logic                    stream_ready,
    input logic                    cluster_push,
    input logic                    cluster_ready,
    input logic                    stream_pop,
    input logic                    direct_write,
    input logic                    cluster_pop,
    input logic                    rd_en,
    input logic                    crd_en,
    input logic                    close_push,
    input logic                    close_ready
);

  // The write queues never overflow, because the datapath cannot wait
  a_stream_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) stream_push |-> stream_ready);
  a_cluster_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) cluster_push |-> cluster_ready);
  a_close_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) close_push |-> close_ready);

  // Values of a pass come in ascending address order, so a word opens at its low value
  a_word_opens_low :
  assert property (@(posedge clk) disable iff (!rst_n)
      stream_wr_en && !write_same |-> stream_wr_addr[2:0] == 3'd0);

  // A queued write never takes a port from a read of mrx_ffit
  a_stream_read_first :
  assert property (@(posedge clk) disable iff (!rst_n) !((stream_pop || direct_write) && rd_en));
  a_cluster_read_first :
  assert property (@(posedge clk) disable iff (!rst_n) !(cluster_pop && crd_en));

endmodule

bind mrx_tfit_stream mrx_tfit_stream_checker #(
    .FFT_LOG2_MAX(FFT_LOG2_MAX)
) u_stream_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .stream_wr_en  (stream_wr_en),
    .stream_wr_addr(stream_wr_addr),
    .write_same    (write_same),
    .stream_push   (stream_push),
    .stream_ready  (stream_q_ready),
    .cluster_push  (cluster_push),
    .cluster_ready (cluster_q_ready),
    .stream_pop    (stream_pop),
    .direct_write  (direct_write),
    .cluster_pop   (cluster_pop),
    .rd_en         (ffit_tfit_rd_en),
    .crd_en        (ffit_tfit_crd_en),
    .close_push    (stream_close),
    .close_ready   (close_q_ready)
);

// ============================================================================
// Read runs of mrx_ffit on the stream buffer link
// ============================================================================
// Counted on the free-running clock, because the unit's gate may be closed
// between runs.

module mrx_tfit_read_checker (
    input logic clk,
    input logic rst_n,
    input logic rd_en,
    input logic crd_en
);

  // Reads come in runs of at most eight, each followed by four idle cycles
  logic [3:0] read_run;
  logic [3:0] read_idle;
  logic [3:0] cluster_run;
  logic [3:0] cluster_idle;
  // Counters start at the first reset, since the checker sees random state before it
  logic       armed = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed        <= 1'b1;
      read_run     <= 4'd0;
      read_idle    <= 4'd15;
      cluster_run  <= 4'd0;
      cluster_idle <= 4'd15;
    end else begin
      read_run     <= rd_en ? read_run + 4'd1 : 4'd0;
      read_idle    <= rd_en ? 4'd0 : (read_idle == 4'd15 ? 4'd15 : read_idle + 4'd1);
      cluster_run  <= crd_en ? cluster_run + 4'd1 : 4'd0;
      cluster_idle <= crd_en ? 4'd0 : (cluster_idle == 4'd15 ? 4'd15 : cluster_idle + 4'd1);
    end
  end

  a_read_run :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) rd_en |-> read_run < 4'd8);
  a_read_gap :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      rd_en && read_run == 4'd0 |-> read_idle >= 4'd4);
  a_cluster_read_run :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) crd_en |-> cluster_run < 4'd8);
  a_cluster_read_gap :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      crd_en && cluster_run == 4'd0 |-> cluster_idle >= 4'd4);
endmodule

bind mrx_tfit mrx_tfit_read_checker u_read_checker (
    .clk   (clk),
    .rst_n (rst_n),
    .rd_en (ffit_tfit_rd_en),
    .crd_en(ffit_tfit_crd_en)
);

// The registered enable covers every cycle in which a busy term asks for a
// clock, the progress strobe marks exactly the cycles in which a count
// steps or a final flag rises, and history reads keep the grant of the
// cycle before. They run on the free clock, so closed-gate cycles are
// checked too.
module mrx_tfit_gate_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        gate_busy,
    input logic        gate_enable,
    input logic        reader_quiet,
    input logic        reader_parked,
    input logic [19:0] tfit_ffit_done,
    input logic [ 1:0] tfit_ffit_final,
    input logic        tfit_ffit_progress,
    input logic        hist_rd_en,
    input logic        hist_rd_ready
);

  logic [19:0] done_last;
  logic [ 1:0] final_last;

  // A model that starts from random state can see a clock edge at time zero,
  // before the bench drives reset, so the checks wait for the first reset
  logic        reset_seen = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  always_ff @(posedge clk) begin
    done_last  <= tfit_ffit_done;
    final_last <= tfit_ffit_final;
  end

  wire step0 = (tfit_ffit_done[9:0] != done_last[9:0]) && (tfit_ffit_done[9:0] != 10'd0);
  wire step1 = (tfit_ffit_done[19:10] != done_last[19:10]) && (tfit_ffit_done[19:10] != 10'd0);
  wire rise = (tfit_ffit_final & ~final_last) != 2'b00;

  a_busy_clocked :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) gate_busy |-> gate_enable);

  // A closed gate finds the reader done, or holding its last term for
  // pilots with no term, stream or word in flight
  a_closed_reader_quiet :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) !gate_enable |-> reader_quiet || reader_parked);
  a_progress_strobe :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n || !$past(rst_n))
      tfit_ffit_progress == (step0 || step1 || rise));

  // A history read only in a cycle granted by the ready of the cycle before
  logic hist_ready_last;

  always_ff @(posedge clk) begin
    if (!rst_n) hist_ready_last <= 1'b1;
    else hist_ready_last <= hist_rd_ready;
  end

  a_hist_read_granted :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) hist_rd_en |-> hist_ready_last);

endmodule

bind mrx_tfit mrx_tfit_gate_checker u_gate_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .gate_busy         (gate_busy),
    .gate_enable       (gate_enable),
    .reader_quiet      (u_datapath.tail_idle),
    .reader_parked     (u_datapath.parked),
    .tfit_ffit_done    (tfit_ffit_done),
    .tfit_ffit_final   (tfit_ffit_final),
    .tfit_ffit_progress(tfit_ffit_progress),
    .hist_rd_en        (tfit_hist_rd_en),
    .hist_rd_ready     (ls_hist_rd_ready)
);

// ============================================================================
// Cluster word lag
// ============================================================================
// Counted on the free-running clock, because the lag is in cycles of clk

module mrx_tfit_lag_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        word_write,
    input logic        word_slot,
    input logic        slot_reset,
    input logic        slot_reset_index,
    input logic [19:0] done
);

  // Cycles that mrx_ffit waits after a count before it reads the cluster word
  localparam int NOISE_LAG = 16;

  // The word of a counted cluster is offered by the cycle NOISE_LAG after
  // the count, so a read NOISE_LAG cycles after it finds the word in its
  // RAM, in the write queue or on the write port
  logic [9:0] words[0:1];
  logic [9:0] done_past[0:1][1:NOISE_LAG];
  logic [NOISE_LAG:0] clear_past[0:1];

  always @(posedge clk) begin
    for (int slot = 0; slot < 2; slot++) begin
      if (!rst_n || (slot_reset && slot_reset_index == slot)) words[slot] <= 10'd0;
      else if (word_write && word_slot == slot) words[slot] <= words[slot] + 10'd1;
      done_past[slot][1] <= done[slot*10+:10];
      for (int age = 2; age <= NOISE_LAG; age++) done_past[slot][age] <= done_past[slot][age-1];
      clear_past[slot] <= {clear_past[slot][NOISE_LAG-1:0], !rst_n || (slot_reset && slot_reset_index == slot)};
    end
  end

  for (genvar slot = 0; slot < 2; slot++) begin : g_word_lag
    a_word_within_lag :
    assert property (@(posedge clk) disable iff (!rst_n || clear_past[slot] != '0)
        words[slot] + 10'(word_write && word_slot == slot) >= done_past[slot][NOISE_LAG]);
  end

endmodule

bind mrx_tfit mrx_tfit_lag_checker u_lag_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .word_write      (u_stream.cluster_wr_en),
    .word_slot       (u_stream.cluster_wr_addr[FFT_LOG2_MAX-3]),
    .slot_reset      (u_stream.slot_reset),
    .slot_reset_index(u_stream.slot_reset_index),
    .done            (tfit_ffit_done)
);
