// ============================================================================
// mrx_ffit_checker.sv : mrx_ffit link and ordering assertions
// ============================================================================

module mrx_ffit_checker #(
    parameter integer PAYLOAD_W = 300,
    parameter integer PAIRS     = 8
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 tbl_req_valid,
    input logic [          5:0] tbl_req_id,
    input logic                 tbl_rsp_valid,
    input logic                 ffit_eq_valid,
    input logic                 eq_ffit_ready,
    input logic                 ffit_eq_sos,
    input logic                 ffit_eq_eos,
    input logic [PAYLOAD_W-1:0] payload,
    input logic                 coef_write,
    input logic                 buffer_space,
    input logic                 rd_en,
    input logic                 cluster_ready,
    // ML banks
    input logic [          1:0] ml_owned,
    input logic [  2*PAIRS-1:0] ml_ram_write,
    input logic                 ml_reading,
    input logic                 ml_bank,
    input logic                 ml_issue,
    input logic                 ml_free,
    input logic [          1:0] ml_bank_ready,
    input logic [          4:0] ml_errors,
    input logic                 ml_consume,
    input logic                 skid_empty,
    input logic                 ml_arrive,
    input logic [          2:0] skid_count,
    input logic [          7:0] ml_seen,
    input logic [          7:0] ml_done,
    input logic                 ml_release,
    input logic                 ml_end_valid,
    input logic                 ml_record_valid,
    // operand isolation
    input logic                 slope_valid,
    input logic [       2047:0] slope_operands
);

  wire owned = tbl_req_valid && ((tbl_req_id == 6'h24) || (tbl_req_id == 6'h25) || (tbl_req_id == 6'h26));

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

  // Equalizer link holds its payload while stalled
  property p_eq_stable;
    @(posedge clk) disable iff (!rst_n)
      ffit_eq_valid && !eq_ffit_ready |=> ffit_eq_valid && $stable(
        payload
    );
  endproperty
  a_eq_stable :
  assert property (p_eq_stable);

  // Symbols are framed: no start of symbol inside an open symbol
  logic open_reg;
  always_ff @(posedge clk) begin
    if (!rst_n) open_reg <= 1'b0;
    else if (ffit_eq_valid && eq_ffit_ready) open_reg <= !ffit_eq_eos;
  end

  property p_framing;
    @(posedge clk) disable iff (!rst_n) ffit_eq_valid |-> (ffit_eq_sos == !open_reg);
  endproperty
  a_framing :
  assert property (p_framing);

  // An ML bank is never written while it is unowned, nor while a data symbol
  // of any burst reads it: a burst's data symbols read only after its passes
  // ended, and a later burst cannot claim a bank before its release
  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      wire written = |ml_ram_write[bank*PAIRS+:PAIRS];

      a_ml_write_owned :
      assert property (@(posedge clk) disable iff (!rst_n) written |-> ml_owned[bank]);

      a_ml_write_unread :
      assert property (@(posedge clk) disable iff (!rst_n) written |-> !(ml_reading && (ml_bank == bank)));

      a_ml_read_ready :
      assert property (@(posedge clk) disable iff (!rst_n)
          ml_issue && (ml_bank == bank) |-> ml_owned[bank] && ml_bank_ready[bank]);
    end
  endgenerate

  // Both banks share each sub-bank's port, so an RE read waits for a cycle
  // that no pass or accumulation takes
  a_ml_read_free :
  assert property (@(posedge clk) disable iff (!rst_n) ml_issue |-> ml_free);

  // Burst ends are matched by equality of 8-bit symbol counts. Symbols in
  // flight hold one of the 127 history slots that mrx_map admits, or sit in
  // the four-entry record queue of mrx_tfit or in the output.
  a_ml_count_window :
  assert property (@(posedge clk) disable iff (!rst_n) 8'(ml_seen - ml_done) <= 8'd132);

  // A burst's record and its end leave together
  a_ml_release_pair :
  assert property (@(posedge clk) disable iff (!rst_n) ml_release |-> ml_end_valid && ml_record_valid);

  // ML queues never overflow
  a_ml_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) ml_errors == 5'd0);

  // Every RE that leaves for the equalizer has its ML read completed
  a_ml_skid_data :
  assert property (@(posedge clk) disable iff (!rst_n) ml_consume |-> !skid_empty || ml_arrive);

  a_ml_skid_depth :
  assert property (@(posedge clk) disable iff (!rst_n) skid_count <= 3'd3);

  // Slope multiplier operands hold while no RE is in its stage
  a_slope_isolated :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(slope_valid) |-> $stable(slope_operands));

  // The coefficient buffer is never overwritten
  property p_buffer;
    @(posedge clk) disable iff (!rst_n) coef_write |-> buffer_space;
  endproperty
  a_buffer :
  assert property (p_buffer);

endmodule

bind mrx_ffit mrx_ffit_checker #(
    .PAYLOAD_W(1 + 1 + 1 + `MRX_DESC_W + 9 + 1 + 1 + 12 + 32 * NUM_ANT * NUM_LAYER + 32 + 1),
    .PAIRS    (NUM_ANT * NUM_LAYER)
) u_ffit_checker (
    .clk(gated_clk),
    .rst_n(rst_n),
    .tbl_req_valid(tbl_req_valid),
    .tbl_req_id(tbl_req_id),
    .tbl_rsp_valid(tbl_rsp_valid),
    .ffit_eq_valid(ffit_eq_valid),
    .eq_ffit_ready(eq_ffit_ready),
    .ffit_eq_sos(ffit_eq_sos),
    .ffit_eq_eos(ffit_eq_eos),
    .payload({
      ffit_eq_sos,
      ffit_eq_eos,
      ffit_eq_marker,
      ffit_eq_desc,
      ffit_eq_cluster,
      ffit_eq_soc,
      ffit_eq_eoc,
      ffit_eq_sc,
      ffit_eq_h,
      ffit_eq_noise,
      ffit_eq_erase
    }),
    .coef_write(coef_write),
    .buffer_space(u_coef.buffer_space),
    .rd_en(ffit_tfit_rd_en),
    .cluster_ready(u_coef.cluster_ready),
    .ml_owned(ml_owned),
    .ml_ram_write(ml_ram_write),
    .ml_reading(ml_read_reg && (sym_state_reg != 3'd0)),
    .ml_bank(ml_bank_reg),
    .ml_issue(ml_issue),
    .ml_free(ml_free),
    .ml_bank_ready(ml_bank_ready),
    .ml_errors(ml_errors),
    .ml_consume(u_emit.ml_consume),
    .skid_empty(u_emit.skid_empty),
    .ml_arrive(u_emit.ml_read_valid_reg[2]),
    .skid_count(u_emit.skid_count_reg),
    .ml_seen(ml_seen_count),
    .ml_done(ml_done_count_reg),
    .ml_release(ml_record_pop),
    .ml_end_valid(ml_end_valid),
    .ml_record_valid(ml_record_valid),
    .slope_valid(u_emit.issue),
    .slope_operands({{(2048 - 128 * NUM_ANT * NUM_LAYER - 5) {1'b0}}, u_emit.p1_coef_reg, u_emit.p1_position_reg})
);

// Multiplier operands change only in the cycle after their load, so they hold
// while the multiplier has no valid input
module mrx_ffit_operand_checker #(
    parameter integer WIDTH = 64
) (
    input logic             clk,
    input logic             rst_n,
    input logic             load,
    input logic [WIDTH-1:0] operands
);

  a_operands_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(load) |-> $stable(operands));

endmodule

bind mrx_ffit_ml_intake mrx_ffit_operand_checker #(
    .WIDTH(64)
) u_ramp_operands (
    .clk(clk),
    .rst_n(rst_n),
    .load(s2_valid_reg),
    .operands({u_rotate.cos_reg, u_rotate.sin_reg, u_rotate.in_i_reg, u_rotate.in_q_reg})
);

bind mrx_ffit_ml_pass mrx_ffit_operand_checker #(
    .WIDTH(128)
) u_derotation_operands (
    .clk(clk),
    .rst_n(rst_n),
    .load(e8_valid),
    .operands({
      g_rotate[0].u_rotate.cos_reg,
      g_rotate[0].u_rotate.sin_reg,
      g_rotate[0].u_rotate.in_i_reg,
      g_rotate[0].u_rotate.in_q_reg,
      g_rotate[LANES-1].u_rotate.cos_reg,
      g_rotate[LANES-1].u_rotate.sin_reg,
      g_rotate[LANES-1].u_rotate.in_i_reg,
      g_rotate[LANES-1].u_rotate.in_q_reg
    })
);

bind mrx_ffit_ml_cpe mrx_ffit_operand_checker #(
    .WIDTH(64)
) u_cpe_operands (
    .clk(clk),
    .rst_n(rst_n),
    .load(read_valid_reg[2]),
    .operands({raw_i_reg, raw_q_reg, fit_i_reg, fit_q_reg})
);

bind mrx_ffit_ml_residual mrx_ffit_operand_checker #(
    .WIDTH(64)
) u_residual_operands (
    .clk(clk),
    .rst_n(rst_n),
    .load(e8_valid),
    .operands({d_i_reg[0], d_q_reg[0], d_i_reg[LANES-1], d_q_reg[LANES-1]})
);

bind mrx_ffit_ml_pass mrx_ffit_operand_checker #(
    .WIDTH(38 * LANES)
) u_average_operands (
    .clk(clk),
    .rst_n(rst_n),
    .load(feeding_reg),
    .operands(f_raw_reg)
);

bind mrx_ffit_ml_filter mrx_ffit_operand_checker #(
    .WIDTH(48 * ITEMS)
) u_projection_operands (
    .clk(clk),
    .rst_n(rst_n),
    .load(v_valid),
    .operands(projection_operands)
);

bind mrx_ffit_ml_filter mrx_ffit_operand_checker #(
    .WIDTH(52 * ITEMS)
) u_expansion_operands (
    .clk(clk),
    .rst_n(rst_n),
    .load(out_valid),
    .operands(expansion_operands)
);

bind mrx_ffit_coef mrx_ffit_operand_checker #(
    .WIDTH(96)
) u_coef_operands (
    .clk(clk),
    .rst_n(rst_n),
    .load(read_tag_reg[VALUE_STAGE][6]),
    .operands({g_pair[0].value_i, g_pair[0].value_q, g_pair[0].weight_a, g_pair[0].weight_b})
);

// A held beat, the end of a wait on mrx_tfit and every busy term meet a clock
// edge, and a burst record is popped at most one cycle late. The read enables
// leave from flops and equal the decode of the coefficient state. All run on
// the free clock, so closed-gate cycles are checked too.
module mrx_ffit_gate_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       gate_enable,
    input logic       gate_busy,
    input logic       ffit_eq_valid,
    input logic       ffit_eq_sos,
    input logic       ffit_eq_marker,
    input logic       ffit_dma_first,
    input logic       symbol_active,
    input logic       waiting_tfit,
    input logic       record_pop,
    input logic       rd_en,
    input logic       crd_en,
    input logic       crd_slot,
    input logic [8:0] crd_addr,
    input logic [19:0] tfit_done,
    input logic       slot_released,
    input logic       coef_reading,
    input logic [3:0] coef_step,
    input logic [3:0] info_streams
);

  // Cycles from a cluster's count to the first read of its cluster word
  localparam int NOISE_LAG = 16;

  a_beat_clocked :
  assert property (@(posedge clk) disable iff (!rst_n) ffit_eq_valid |-> gate_enable);

  // The report DMA loads its wake from the flag a cycle ahead of the offer
  logic dma_first_past = 1'b0;
  always @(posedge clk) dma_first_past <= rst_n && ffit_dma_first;

  a_dma_first_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
      ffit_eq_valid && ffit_eq_sos && !ffit_eq_marker |-> dma_first_past);
  a_wake_clocked :
  assert property (@(posedge clk) disable iff (!rst_n)
      symbol_active && !waiting_tfit |-> gate_enable);
  a_pop_late_once :
  assert property (@(posedge clk) disable iff (!rst_n) record_pop && !gate_enable |=> gate_enable);
  a_busy_clocked :
  assert property (@(posedge clk) disable iff (!rst_n) gate_busy |-> gate_enable);
  a_read_registered :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_en == (coef_reading && coef_step < info_streams));
  // A cluster word is read no earlier than NOISE_LAG cycles after its count
  logic [9:0] done_past[0:1][0:NOISE_LAG-1];
  always @(posedge clk) begin
    for (int slot = 0; slot < 2; slot++) begin
      done_past[slot][0] <= rst_n ? tfit_done[slot*10+:10] : 10'd0;
      for (int age = 1; age < NOISE_LAG; age++) done_past[slot][age] <= done_past[slot][age-1];
    end
  end

  logic [NOISE_LAG-1:0] reset_past = '0;
  always @(posedge clk) reset_past <= {reset_past[NOISE_LAG-2:0], !rst_n};

  a_cluster_read_lag :
  assert property (@(posedge clk) disable iff (!rst_n || reset_past != '0)
      crd_en && !slot_released |-> {1'b0, crd_addr} < done_past[crd_slot][NOISE_LAG-1]);

endmodule

bind mrx_ffit mrx_ffit_gate_checker u_gate_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .gate_enable   (gate_enable),
    .gate_busy     (gate_busy),
    .ffit_eq_valid (ffit_eq_valid),
    .ffit_eq_sos   (ffit_eq_sos),
    .ffit_eq_marker(ffit_eq_marker),
    .ffit_dma_first(ffit_dma_first),
    .symbol_active (sym_state_reg != 3'd0),
    .waiting_tfit  (waiting_tfit),
    .record_pop    (ml_record_pop),
    .rd_en         (ffit_tfit_rd_en),
    .crd_en        (ffit_tfit_crd_en),
    .crd_slot      (ffit_tfit_crd_slot),
    .crd_addr      ({{(12 - FFT_LOG2_MAX) {1'b0}}, ffit_tfit_crd_addr}),
    .tfit_done     (tfit_ffit_done),
    .slot_released (slot_released),
    .coef_reading  (u_coef.coef_reading),
    .coef_step     (u_coef.coef_step_reg),
    .info_streams  (u_coef.info_streams)
);

// ============================================================================
// ML pass jobs
// ============================================================================
module mrx_ffit_ml_pass_checker (
    input logic clk,
    input logic rst_n,
    input logic request,
    input logic request_live,
    input logic write_granted,
    input logic write_pending,
    input logic done,
    input logic done_live,
    input logic both_in_flight,
    input logic same_bank
);

  // Every pass request, a write-back of the older job included, names a
  // job in flight
  a_pass_request_live :
  assert property (@(posedge clk) disable iff (!rst_n) request |-> request_live);

  // A write-back lands only in a sub-bank whose pass has not ended, so a
  // CPE read of that sub-bank never sees a half-written result
  a_pass_write_pending :
  assert property (@(posedge clk) disable iff (!rst_n) write_granted |-> write_pending);

  a_pass_done_live :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> done_live);

  // Overlapping passes share the burst parameters of one bank
  a_pass_one_bank :
  assert property (@(posedge clk) disable iff (!rst_n) both_in_flight |-> same_bank);

endmodule

bind mrx_ffit_ml mrx_ffit_ml_pass_checker u_pass_checker (
    .clk(clk),
    .rst_n(rst_n),
    .request(pass_request),
    .request_live(flight_reg[pass_req_tag]),
    .write_granted(pass_req_valid & pass_req_write & pass_req_grant),
    .write_pending(pending[pass_req_job]),
    .done(pass_done),
    .done_live(flight_reg[pass_done_tag]),
    .both_in_flight(&flight_reg),
    .same_bank(flight_job_reg[0][SUB_W] == flight_job_reg[1][SUB_W])
);

// ============================================================================
// Output skid and CPE front buffer
// ============================================================================
module mrx_ffit_skid_checker (
    input logic clk,
    input logic rst_n,
    input logic out_valid,
    input logic out_ready,
    input logic spare_valid,
    input logic advance
);

  // A spare beat always has a beat ahead of it on the link
  a_spare_behind_out :
  assert property (@(posedge clk) disable iff (!rst_n) spare_valid |-> out_valid);

  a_spare_stalls :
  assert property (@(posedge clk) disable iff (!rst_n) spare_valid |-> !advance);

  // The spare fills only behind a held output beat
  a_spare_fill :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(spare_valid) |-> $past(out_valid && !out_ready));

endmodule

bind mrx_ffit_emit mrx_ffit_skid_checker u_skid_checker (
    .clk(clk),
    .rst_n(rst_n),
    .out_valid(out_valid_reg),
    .out_ready(eq_ffit_ready),
    .spare_valid(spare_valid_reg),
    .advance(advance)
);

module mrx_ffit_cpe_front_checker (
    input logic       clk,
    input logic       rst_n,
    input logic [1:0] front_count,
    input logic       head_pop,
    input logic       front_done
);

  a_front_depth :
  assert property (@(posedge clk) disable iff (!rst_n) front_count <= 2'd2);

  a_front_done_valid :
  assert property (@(posedge clk) disable iff (!rst_n) front_done |-> front_count != 2'd0);

  a_front_pop_room :
  assert property (@(posedge clk) disable iff (!rst_n) head_pop |-> front_count != 2'd2);

endmodule

bind mrx_ffit_ml_cpe mrx_ffit_cpe_front_checker u_front_checker (
    .clk(clk),
    .rst_n(rst_n),
    .front_count(front_count_reg),
    .head_pop(head_pop),
    .front_done(front_done)
);
