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
    input logic [  5:0] queue_level,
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

  // Table bus answers three cycles after an owned request and never otherwise
  property p_table_answer;
    @(posedge clk) disable iff (!rst_n) owned |-> ##3 tbl_rsp_valid;
  endproperty
  a_table_answer :
  assert property (p_table_answer);

  property p_table_unasked;
    @(posedge clk) disable iff (!rst_n) tbl_rsp_valid |-> $past(
        owned, 3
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

  // The symbol queue never takes a 33rd entry
  property p_queue_bound;
    @(posedge clk) disable iff (!rst_n) queue_level <= 6'd32;
  endproperty
  a_queue_bound :
  assert property (p_queue_bound);

  property p_free_needs_entry;
    @(posedge clk) disable iff (!rst_n) tfit_hist_free |-> $past(
        queue_level
    ) != 6'd0;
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
    .finish_active    (u_datapath.finish_active_reg),
    .finish_last      (u_datapath.finish_last),
    .queue_store      (u_sched.arrival_store),
    .queue_level      (queue_level),
    .hist_rd_en       (tfit_hist_rd_en),
    .tfit_hist_free   (tfit_hist_free),
    .ls_tfit_valid    (ls_tfit_valid),
    .partial_write    (u_datapath.u_residual.partial_write),
    .final_write      (u_datapath.u_residual.final_write),
    .end_beat         (u_datapath.f0_end_reg),
    .stream_beat      (u_datapath.f0_beat_reg),
    .tfit_ls_valid    (tfit_ls_valid),
    .tfit_ls_last     (tfit_ls_last),
    .tfit_ls_ant      (tfit_ls_ant)
);
