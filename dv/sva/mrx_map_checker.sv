// ============================================================================
// mrx_map_checker.sv : bound assertions of mrx_map
// ============================================================================

module mrx_map_checker #(
    parameter integer FFT_LOG2_MAX = 12,
    parameter integer SLOT_W       = FFT_LOG2_MAX - 3,
    parameter integer SLOT_LIMIT   = 1 << SLOT_W
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    fft_map_valid,
    input logic                    map_fft_ready,
    input logic                    fft_map_marker,
    input logic                    map_fft_done,
    input logic [  FFT_LOG2_MAX:0] map_fft_left,
    input logic                    map_fft_rd_en,
    input logic                    reading,
    input logic                    issue,
    input logic                    eq_rebuf_rd_en,
    input logic                    tbl_rsp_valid,
    input logic                    map_ls_valid,
    input logic                    open_on_re,
    input logic                    open_on_pilot,
    input logic [             1:0] map_ls_type,
    input logic                    drop_event,
    input logic                    stage_push,
    input logic                    stage_ready,
    input logic                    context_push,
    input logic                    context_ready,
    input logic                    finder_push,
    input logic                    finder_ready,
    input logic [        SLOT_W:0] slots_used,
    input logic [        SLOT_W:0] release_pending,
    input logic [FFT_LOG2_MAX+2:0] hist_used,
    input logic [FFT_LOG2_MAX+3:0] rebuf_wr_ptr,
    input logic [FFT_LOG2_MAX+3:0] rebuf_rd_ptr,
    input logic                    hist_free,
    input logic                    tbl_req_valid,
    input logic                    gate_busy,
    input logic                    gate_en
);

  localparam logic [FFT_LOG2_MAX+3:0] REBUF_CAPACITY = 1 << (FFT_LOG2_MAX + 3);
  localparam logic [FFT_LOG2_MAX+2:0] HIST_CAPACITY = 1 << (FFT_LOG2_MAX + 2);

  // FFT slots held by the mapper
  logic [1:0] held;

  always @(posedge clk) begin
    if (!rst_n) held <= 2'd0;
    else held <= held + (fft_map_valid && map_fft_ready && !fft_map_marker) - map_fft_done;
  end

  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !map_fft_ready);
  a_held_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) held <= 2'd2);
  a_done_held :
  assert property (@(posedge clk) disable iff (!rst_n) map_fft_done |-> held != 2'd0);
  a_read_held :
  assert property (@(posedge clk) disable iff (!rst_n) map_fft_rd_en |-> held != 2'd0);

  // Read contract: once started, a frame is read on every cycle up to its
  // release, which comes with the last read, and map_fft_left counts them
  a_issue_without_gap :
  assert property (@(posedge clk) disable iff (!rst_n) reading |-> issue);
  a_left_reads :
  assert property (@(posedge clk) disable iff (!rst_n) map_fft_left != 0 |-> map_fft_rd_en);
  a_left_counts_down :
  assert property (@(posedge clk) disable iff (!rst_n)
      map_fft_left > 1 |=> map_fft_left == $past(map_fft_left) - 1'b1);
  a_left_one_releases :
  assert property (@(posedge clk) disable iff (!rst_n) map_fft_left == 1 |-> map_fft_done);
  a_release_after_reads :
  assert property (@(posedge clk) disable iff (!rst_n)
      map_fft_done |-> map_fft_left <= 1 && (map_fft_left == 1 || !map_fft_rd_en));

  // Data RE buffer
  a_eq_read_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) eq_rebuf_rd_en |=> !eq_rebuf_rd_en);
  a_stage_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) stage_push |-> stage_ready);
  a_rebuf_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rebuf_wr_ptr - rebuf_rd_ptr) <= REBUF_CAPACITY);

  // Frame context queue
  a_context_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) context_push |-> context_ready);

  // Cluster queue
  a_finder_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) finder_push |-> finder_ready);

  // History slots
  a_slots_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) slots_used <= SLOT_LIMIT);
  a_hist_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) hist_used <= HIST_CAPACITY);
  a_release_pending_held :
  assert property (@(posedge clk) disable iff (!rst_n) release_pending <= slots_used);
  a_free_needs_slot :
  assert property (@(posedge clk) disable iff (!rst_n) hist_free |-> slots_used != 0);

  // Pulses and markers
  a_table_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_rsp_valid |=> !tbl_rsp_valid);
  // A START beat carried by an RE leaves alone, so that RE is never a pilot
  a_open_not_pilot :
  assert property (@(posedge clk) disable iff (!rst_n) open_on_re |-> !open_on_pilot);
  a_drop_marker :
  assert property (@(posedge clk) disable iff (!rst_n)
      drop_event |-> map_ls_valid && map_ls_type == 2'd3);
  a_drop_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) drop_event |=> !drop_event);
  a_ls_needs_clock :
  assert property (@(posedge clk) disable iff (!rst_n) map_ls_valid |-> gate_en);

  // Requests meet a clock edge in their own cycle, and the registered enable
  // covers every busy cycle
  a_offer_clocked :
  assert property (@(posedge clk) disable iff (!rst_n) fft_map_valid && map_fft_ready |-> gate_en);
  a_table_clocked :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_req_valid |-> gate_en);
  a_rebuf_read_clocked :
  assert property (@(posedge clk) disable iff (!rst_n) eq_rebuf_rd_en |-> gate_en);
  a_busy_clocked :
  assert property (@(posedge clk) disable iff (!rst_n) gate_busy |-> gate_en);

endmodule

bind mrx_map mrx_map_checker #(
    .FFT_LOG2_MAX(FFT_LOG2_MAX),
    .SLOT_W      (SLOT_W),
    .SLOT_LIMIT  (SLOT_LIMIT)
) u_map_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .fft_map_valid   (fft_map_valid),
    .map_fft_ready   (map_fft_ready),
    .fft_map_marker  (fft_map_marker),
    .map_fft_done    (map_fft_done),
    .map_fft_left    (map_fft_left),
    .map_fft_rd_en   (map_fft_rd_en),
    .reading         (u_run.reading),
    .issue           (u_run.issue),
    .eq_rebuf_rd_en  (eq_rebuf_rd_en),
    .tbl_rsp_valid   (tbl_rsp_valid),
    .map_ls_valid    (map_ls_valid),
    .open_on_re      (u_output.f_start),
    .open_on_pilot   (u_output.f_pilot),
    .map_ls_type     (map_ls_type),
    .drop_event      (drop_event),
    .stage_push      (push_valid),
    .stage_ready     (stage_ready),
    .context_push    (u_output.ctx_push),
    .context_ready   (u_output.ctx_ready),
    .finder_push     (u_run.u_finder.found_valid_reg),
    .finder_ready    (u_run.u_finder.queue_s_ready),
    .slots_used      (slots_used),
    .release_pending (u_front.release_pending_reg),
    .hist_used       (hist_used),
    .rebuf_wr_ptr    (rebuf_wr_ptr),
    .rebuf_rd_ptr    (eq_rebuf_rd_ptr),
    .hist_free       (ls_map_hist_free),
    .tbl_req_valid   (tbl_req_valid),
    .gate_busy       (gate_busy),
    .gate_en         (gate_en[0])
);
