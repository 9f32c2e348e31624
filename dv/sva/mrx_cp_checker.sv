// ============================================================================
// mrx_cp_checker.sv : bound assertions for mrx_cp and its lanes
// ============================================================================

module mrx_cp_checker #(
    parameter integer NUM_ANT      = 4,
    parameter integer FFT_LOG2_MAX = 12
) (
    input wire             clk,
    input wire             rst_n,
    input wire [NUM_ANT:0] gate_en,
    input wire             fe_valid,
    input wire [     31:0] fe_index,
    input wire             cp_framing,
    input wire             cp_frame_req,
    input wire             ctl_frame_ack,
    input wire             sched_rd_en,
    input wire             cp_fft_valid,
    input wire             fft_cp_ready,
    input wire             cp_fft_sof,
    input wire             cp_fft_eof,
    input wire             cp_fft_marker,
    input wire [      1:0] cp_fft_ant,
    input wire [    175:0] cp_fft_desc,
    input wire [     15:0] cp_fft_peak,
    input wire [     31:0] cp_fft_data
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
  // Frame and fe links
  // --------------------------------------------------------------------------
  one_request_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) req_open_reg |-> !cp_frame_req);

  index_advances_while_framing :
  assert property (@(posedge clk) disable iff (!rst_n)
      new_index && cp_framing |-> fe_index == last_index_reg + 32'd1);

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
    input wire             pend2_reg
);

  localparam integer DEPTH = 1 << (PTR_W - 1);

  wire [PTR_W-1:0] used = wr_ptr_reg - free_ptr_reg;
  wire [PTR_W-1:0] committed = commit_ptr_reg - free_ptr_reg;
  wire [PTR_W-1:0] fetched = fetch_ptr_reg - free_ptr_reg;
  wire [PTR_W-1:0] window = wr_ptr_reg - start_ptr_reg;
  wire [      2:0] in_flight = {2'b00, pend1_reg} + {2'b00, pend2_reg};

  occupancy_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) used <= DEPTH);

  commit_within_written :
  assert property (@(posedge clk) disable iff (!rst_n) committed <= used);

  fetch_within_commit :
  assert property (@(posedge clk) disable iff (!rst_n) fetched <= committed);

  in_flight_matches_fetch :
  assert property (@(posedge clk) disable iff (!rst_n) fetched == in_flight);

  buffer_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) count_reg + in_flight <= 3'd4);

  open_window_after_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      open_reg |-> (start_ptr_reg == commit_ptr_reg) && (window <= used));

  pop_needs_data :
  assert property (@(posedge clk) disable iff (!rst_n) rd_pop |-> count_reg != 3'd0);

  skip_on_window_boundary :
  assert property (@(posedge clk) disable iff (!rst_n) rd_skip |-> sub_reg == 2'd0 && !rd_pop);

  close_on_word_boundary :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_old && beat_close && !overflow |-> pack_count_reg == 2'd3);

endmodule

bind mrx_cp mrx_cp_checker #(
    .NUM_ANT     (NUM_ANT),
    .FFT_LOG2_MAX(FFT_LOG2_MAX)
) u_mrx_cp_checker (.*);

bind mrx_cp_lane mrx_cp_lane_checker #(.PTR_W(PTR_W)) u_mrx_cp_lane_checker (.*);
