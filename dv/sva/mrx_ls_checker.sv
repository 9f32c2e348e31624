// ============================================================================
// mrx_ls_checker.sv : bound assertions of mrx_ls
// ============================================================================

module mrx_ls_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        note_push,
    input logic        note_ready,
    input logic        note_pop,
    input logic        note_valid,
    input logic        orphan_beat,
    input logic        queue_overflow,
    input logic        out_push,
    input logic        out_ready,
    input logic        cpe_valid,
    input logic        cpe_ready,
    input logic [15:0] cpe_angle,
    input logic [31:0] cpe_phasor,
    input logic        tfit_hist_free,
    input logic        map_ls_valid,
    input logic        gate_en,
    input logic        gate_busy,
    input logic        hist_read,
    input logic        hist_request,
    input logic        cpe_take,
    input logic        ml_start_push,
    input logic        ml_start_ready,
    input logic        ml_emit_push,
    input logic        ml_emit_ready,
    input logic        ml_sums_push,
    input logic        ml_sums_ready
);

  // Frame notices
  a_note_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) note_push |-> note_ready);
  a_note_token_matched :
  assert property (@(posedge clk) disable iff (!rst_n) note_pop |-> note_valid);

  // CPE queues
  a_no_orphan_beat :
  assert property (@(posedge clk) disable iff (!rst_n) !orphan_beat);
  a_symbol_queue :
  assert property (@(posedge clk) disable iff (!rst_n) !queue_overflow);
  a_out_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) out_push |-> out_ready);

  // ML queues never overflow
  a_ml_start_queue :
  assert property (@(posedge clk) disable iff (!rst_n) ml_start_push |-> ml_start_ready);
  a_ml_emit_queue :
  assert property (@(posedge clk) disable iff (!rst_n) ml_emit_push |-> ml_emit_ready);
  a_ml_sums_queue :
  assert property (@(posedge clk) disable iff (!rst_n) ml_sums_push |-> ml_sums_ready);

  // CPE link stability
  a_cpe_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpe_valid && !cpe_ready |=> cpe_valid && $stable(
      cpe_angle
  ) && $stable(
      cpe_phasor
  ));

  // Inputs that must be clocked
  a_free_clocked :
  assert property (@(posedge clk) disable iff (!rst_n) tfit_hist_free |-> gate_en);
  a_link_clocked :
  assert property (@(posedge clk) disable iff (!rst_n) map_ls_valid |-> gate_en);
  a_take_clocked :
  assert property (@(posedge clk) disable iff (!rst_n) cpe_take |-> gate_en);

  // The registered enable covers every busy cycle, and a history read opens
  // the gate in the next cycle, when the request register holds it
  a_busy_clocked :
  assert property (@(posedge clk) disable iff (!rst_n) gate_busy |-> gate_en);
  a_read_taken :
  assert property (@(posedge clk) disable iff (!rst_n) hist_read |=> hist_request && gate_en);

endmodule

bind mrx_ls mrx_ls_checker u_ls_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .note_push     (in_notice && !note_direct),
    .note_ready    (note_ready),
    .note_pop      (raw_note),
    .note_valid    (note_valid),
    .orphan_beat   (orphan_beat),
    .queue_overflow(queue_overflow),
    .out_push      (u_cpe.phasor_valid),
    .out_ready     (u_cpe.out_ready),
    .cpe_valid     (ls_eq_cpe_valid),
    .cpe_ready     (eq_ls_cpe_ready),
    .cpe_angle     (ls_eq_cpe_angle),
    .cpe_phasor    (ls_eq_cpe_phasor),
    .tfit_hist_free(tfit_hist_free),
    .map_ls_valid  (map_ls_valid),
    .gate_en       (gate_en[0]),
    .gate_busy     (gate_busy),
    .hist_read     (tfit_hist_rd_en),
    .hist_request  (hist_request),
    .cpe_take      (ls_eq_cpe_valid && eq_ls_cpe_ready),
    .ml_start_push (ml_start),
    .ml_start_ready(start_desc_ready),
    .ml_emit_push  (u_cpe.emit_push),
    .ml_emit_ready (u_cpe.emit_ready),
    .ml_sums_push  (ffit_ls_cpe_valid),
    .ml_sums_ready (u_cpe.ml_ready)
);

// Multiplier operands change only in the cycle after their load, so they hold
// while the multiplier has no valid input
module mrx_ls_operand_checker #(
    parameter integer WIDTH = 32
) (
    input logic             clk,
    input logic             rst_n,
    input logic             load,
    input logic [WIDTH-1:0] operands
);

  a_operands_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(load) |-> $stable(operands));

endmodule

bind mrx_ls mrx_ls_operand_checker #(
    .WIDTH(35)
) u_pilot_operands (
    .clk(gated_clk),
    .rst_n(rst_n),
    .load(map_ls_valid && (map_ls_type == 2'd0)),
    .operands({in_data_reg, in_seq_reg})
);

bind mrx_ls_raw mrx_ls_operand_checker #(
    .WIDTH(48)
) u_boost_operands (
    .clk(clk),
    .rst_n(rst_n),
    .load(v2_reg),
    .operands({derotated_i_reg, derotated_q_reg, rboost_d3_reg})
);

bind mrx_ls_cpe mrx_ls_operand_checker #(
    .WIDTH(98)
) u_cpe_operands (
    .clk(clk),
    .rst_n(rst_n),
    .load(beat_valid),
    .operands({b0_raw_reg, b0_fit_reg, b0_diff_i_reg, b0_diff_q_reg})
);

bind mrx_ls_cpe mrx_ls_operand_checker #(
    .WIDTH(47)
) u_decide_operands (
    .clk(clk),
    .rst_n(rst_n),
    .load(t_trigger),
    .operands({decide_count_reg, decide_power_reg})
);

// Early or late decision and the beats that wait for it
module mrx_ls_cpe_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       wait_push,
    input logic       wait_ready,
    input logic [2:0] wait_level,
    input logic       beat_waits,
    input logic       decision_set,
    input logic       decision_valid,
    input logic       decision_take,
    input logic       lower_ready,
    input logic       lower_done,
    input logic       decide_start,
    input logic [1:0] firsts_seen
);

  logic [2:0] wait_run;

  always_ff @(posedge clk) begin
    if (!rst_n) wait_run <= 3'd0;
    else if (!beat_waits) wait_run <= 3'd0;
    else if (wait_run != 3'd7) wait_run <= wait_run + 3'd1;
  end

  // A beat waits at most three cycles, so at most three beats queue behind it
  a_wait_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) wait_push |-> wait_ready);
  a_wait_level :
  assert property (@(posedge clk) disable iff (!rst_n) wait_level <= 3'd3);
  a_wait_short :
  assert property (@(posedge clk) disable iff (!rst_n) wait_run <= 3'd3);

  // A decision is taken by its symbol before the next one is known
  a_decision_kept :
  assert property (@(posedge clk) disable iff (!rst_n) decision_set |-> !decision_valid || decision_take);

  // The lower sums of one symbol wait at a time, and at most two first beats
  a_lower_sums_kept :
  assert property (@(posedge clk) disable iff (!rst_n) lower_done && lower_ready |-> decide_start);
  a_firsts_bound :
  assert property (@(posedge clk) disable iff (!rst_n) firsts_seen <= 2'd2);

endmodule

bind mrx_ls_cpe mrx_ls_cpe_checker u_cpe_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .wait_push     (wait_push),
    .wait_ready    (wait_ready),
    .wait_level    (wait_level),
    .beat_waits    (a_wait),
    .decision_set  (decide3_valid_reg),
    .decision_valid(decision_valid_reg),
    .decision_take (decision_take),
    .lower_ready   (lower_ready_reg),
    .lower_done    (t_trigger),
    .decide_start  (decide_start),
    .firsts_seen   (firsts_seen_reg)
);
