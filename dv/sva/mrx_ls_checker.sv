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
    .WIDTH(12)
) u_count_operands (
    .clk(clk),
    .rst_n(rst_n),
    .load(count_load),
    .operands(count_operand_reg)
);

bind mrx_ls_cpe mrx_ls_operand_checker #(
    .WIDTH(24)
) u_window_operands (
    .clk(clk),
    .rst_n(rst_n),
    .load(window_load),
    .operands(window_p_reg)
);

bind mrx_ls_cpe mrx_ls_operand_checker #(
    .WIDTH(50)
) u_high_operands (
    .clk(clk),
    .rst_n(rst_n),
    .load(high_load),
    .operands({high_p_reg, residual_reg})
);

bind mrx_ls_cpe mrx_ls_operand_checker #(
    .WIDTH(34)
) u_power_operands (
    .clk(clk),
    .rst_n(rst_n),
    .load(power_load),
    .operands(power_operand_reg)
);

// Both tests against the rule computed from terms and sums of its own
module mrx_ls_cpe_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        retire,
    input logic        d_form,
    input logic        t_clear,
    input logic        t_window,
    input logic        t_high,
    input logic        t_high_first,
    input logic [24:0] term_x,
    input logic        round_x,
    input logic [23:0] term_p,
    input logic        round_p,
    input logic        count_load,
    input logic [11:0] lower_count,
    input logic [34:0] lower_power,
    input logic [36:0] lower_error,
    input logic        s_split,
    input logic        every_antenna,
    input logic        d_high,
    input logic        precise,
    input logic        emit_valid,
    input logic        emit_ml,
    input logic        emit_pop
);

  logic                lower_final;
  logic                lower_signal;
  logic        [ 11:0] count_lower;
  logic        [ 34:0] power_lower;
  logic        [  3:0] count_window;
  logic        [ 26:0] power_window;
  logic        [ 33:0] power_high;
  logic        [ 58:0] quality_high;
  logic        [ 10:0] count_high;
  logic        [ 10:0] count_seen;
  logic        [ 33:0] power_seen;
  logic        [ 58:0] quality_seen;
  logic signed [ 25:0] residual;
  logic        [ 63:0] residual_square;
  logic        [ 63:0] weighted_lower;
  logic        [ 63:0] weighted_high;
  logic        [127:0] power_square;
  logic        [127:0] quality_scaled;
  logic        [  3:0] retire_delay;
  logic                formed;

  // u = x - p of the beat at the terms stage
  assign residual = $signed({term_x[24], term_x}) + $signed({25'd0, round_x}) - $signed({2'b00, term_p}) -
      $signed({25'd0, round_p});
  assign residual_square = 64'($signed(residual) * $signed(residual));

  // n_L, P_L and E_L, and n_H, P_H and Q_H over the first t and over every
  // beat of the highest antenna, as the rule defines them
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lower_final <= 1'b0;
    end else if (count_load) begin
      lower_final <= 1'b1;
    end else if (t_clear) begin
      lower_final <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (count_load) begin
      count_lower  <= lower_count;
      power_lower  <= lower_power;
      lower_signal <= 64'(lower_power) >= 64'(lower_error) * 64'd8;
    end
    if (t_window) begin
      count_window <= (t_high_first ? 4'd0 : count_window) + 4'd1;
      power_window <= (t_high_first ? 27'd0 : power_window) + {3'd0, term_p} + {26'd0, round_p};
    end
    if (t_high) begin
      power_high   <= (t_high_first ? 34'd0 : power_high) + {10'd0, term_p} + {33'd0, round_p};
      quality_high <= (t_high_first ? 59'd0 : quality_high) + 59'(residual_square);
      count_high   <= (t_high_first ? 11'd0 : count_high) + 11'd1;
    end
    power_seen   <= power_high;
    quality_seen <= quality_high;
    count_seen   <= count_high;
  end

  assign weighted_lower = 64'd16 * count_window * power_lower;
  assign weighted_high  = count_lower * power_window;
  assign power_square   = 128'(power_seen) * 128'(power_seen);
  assign quality_scaled = 128'(quality_seen) << 12;

  // Every symbol is formed exactly once, by the time its retiring beat has
  // passed the choice
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      retire_delay <= 4'd0;
      formed       <= 1'b0;
    end else begin
      retire_delay <= {retire_delay[2:0], retire};
      if (retire_delay[3]) formed <= 1'b0;
      else if (d_form) formed <= 1'b1;
    end
  end

  a_formed_once :
  assert property (@(posedge clk) disable iff (!rst_n) d_form |-> !formed);
  a_formed_by_retire :
  assert property (@(posedge clk) disable iff (!rst_n) retire_delay[3] |-> formed || d_form);

  // The lower sums are final before the first term of the highest antenna
  a_lower_final :
  assert property (@(posedge clk) disable iff (!rst_n) t_window |-> lower_final);

  // The running sums and products give the outcome of each test
  a_split :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_split |-> every_antenna == (lower_signal && weighted_lower >= weighted_high));
  a_precision :
  assert property (@(posedge clk) disable iff (!rst_n) d_high |-> precise == (count_seen >= 11'd4 && power_square >= quality_scaled));

  // Only an ML symbol waiting for its sums holds the formed sums back
  a_fitted_no_wait :
  assert property (@(posedge clk) disable iff (!rst_n) emit_valid && !emit_ml |-> emit_pop);

endmodule

bind mrx_ls_cpe mrx_ls_cpe_checker u_cpe_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .retire       (retire),
    .d_form       (d_form),
    .t_clear      (t_clear),
    .t_window     (t_window),
    .t_high       (t_high),
    .t_high_first (t_high_first),
    .term_x       (term_x_reg),
    .round_x      (round_x_reg),
    .term_p       (term_p_reg),
    .round_p      (round_p_reg),
    .count_load   (count_load),
    .lower_count  (lower_count_next),
    .lower_power  (lower_power_next),
    .lower_error  (lower_error_next),
    .s_split      (s_valid_reg && s_flags_reg[FLAG_WINDOW_END] && s_flags_reg[FLAG_WINDOW]),
    .every_antenna(every_antenna),
    .d_high       (d_valid_reg && d_flags_reg[FLAG_HIGH]),
    .precise      (precise),
    .emit_valid   (emit_valid),
    .emit_ml      (emit_ml),
    .emit_pop     (emit_pop)
);
