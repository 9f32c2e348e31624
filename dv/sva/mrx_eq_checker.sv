// ============================================================================
// mrx_eq_checker.sv : handshake and pipeline assertions for mrx_eq
// ============================================================================

module mrx_eq_checker #(
    parameter integer NUM_ANT      = 4,
    parameter integer NUM_LAYER    = 2,
    parameter integer FFT_LOG2_MAX = 12
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    ffit_eq_valid,
    input logic                    eq_ffit_ready,
    input logic                    ffit_eq_marker,
    input logic                    ls_eq_cpe_valid,
    input logic                    eq_ls_cpe_ready,
    input logic                    eq_rebuf_rd_en,
    input logic [FFT_LOG2_MAX+2:0] eq_rebuf_rd_addr,
    input logic                    eq_llr_valid,
    input logic                    llr_eq_ready,
    input logic                    eq_llr_sos,
    input logic                    eq_llr_eos,
    input logic                    eq_llr_marker,
    input logic [           175:0] eq_llr_desc,
    input logic [             8:0] eq_llr_cluster,
    input logic                    eq_llr_erase,
    input logic [32*NUM_LAYER-1:0] eq_llr_symbol,
    input logic [16*NUM_LAYER-1:0] eq_llr_sinr,
    input logic                    solve_valid,
    input logic                    solve_rank,
    input logic                    solve_marker,
    input logic                    rank_event,
    input logic                    accept,
    input logic                    fifo_s_ready,
    input logic                    desc_pop,
    input logic                    desc_m_valid,
    input logic [             0:0] gate_en
);

  // Checks start after the first reset, because inputs are random before it
  logic reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  // Ports closed in reset
  assert property (@(posedge clk) !rst_n |-> !eq_ffit_ready && !eq_ls_cpe_ready && !eq_llr_valid);

  // A taken beat closes the link for the next clock, and the pipeline takes
  // a beat at most every second clock, as its half-antenna products need
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      ffit_eq_valid && eq_ffit_ready |=> !eq_ffit_ready);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) accept |=> !accept);

  // One RE read per two clocks
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) eq_rebuf_rd_en |=> !eq_rebuf_rd_en);

  // Reads walk the buffer in order
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      eq_rebuf_rd_en |=> eq_rebuf_rd_addr == $past(
      eq_rebuf_rd_addr
  ) + 1'b1);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !eq_rebuf_rd_en |=> $stable(
      eq_rebuf_rd_addr
  ));

  // Output payload stable while stalled
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      eq_llr_valid && !llr_eq_ready |=> eq_llr_valid && $stable(
      {eq_llr_sos, eq_llr_eos,
          eq_llr_marker, eq_llr_cluster, eq_llr_erase, eq_llr_symbol, eq_llr_sinr}
  ));

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      eq_llr_valid && !llr_eq_ready && eq_llr_sos |=> $stable(
      eq_llr_desc
  ));

  // RANK is high for exactly the clock after a rank-deficient RE leaves the
  // solver. It is checked on the free clock, where a flop held by a closed
  // gate shows up as a level.
  rank_event_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      rank_event == $past(
      rst_n && solve_valid && solve_rank && !solve_marker
  ));

  // Credits never overflow the output FIFO
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) solve_valid |-> fifo_s_ready);

  // Every symbol reaching the output register has its descriptor queued
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) desc_pop |-> desc_m_valid);

  // The gate is open whenever work is offered
  assert property (@(posedge clk) (ffit_eq_valid || ls_eq_cpe_valid || !rst_n) |-> gate_en[0]);

endmodule

bind mrx_eq mrx_eq_checker #(
    .NUM_ANT     (NUM_ANT),
    .NUM_LAYER   (NUM_LAYER),
    .FFT_LOG2_MAX(FFT_LOG2_MAX)
) u_mrx_eq_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .ffit_eq_valid   (ffit_eq_valid),
    .eq_ffit_ready   (eq_ffit_ready),
    .ffit_eq_marker  (ffit_eq_marker),
    .ls_eq_cpe_valid (ls_eq_cpe_valid),
    .eq_ls_cpe_ready (eq_ls_cpe_ready),
    .eq_rebuf_rd_en  (eq_rebuf_rd_en),
    .eq_rebuf_rd_addr(eq_rebuf_rd_addr),
    .eq_llr_valid    (eq_llr_valid),
    .llr_eq_ready    (llr_eq_ready),
    .eq_llr_sos      (eq_llr_sos),
    .eq_llr_eos      (eq_llr_eos),
    .eq_llr_marker   (eq_llr_marker),
    .eq_llr_desc     (eq_llr_desc),
    .eq_llr_cluster  (eq_llr_cluster),
    .eq_llr_erase    (eq_llr_erase),
    .eq_llr_symbol   (eq_llr_symbol),
    .eq_llr_sinr     (eq_llr_sinr),
    .solve_valid     (solve_valid),
    .solve_rank      (solve_rank),
    .solve_marker    (solve_tag[TAG_MARKER]),
    .rank_event      (events[`MRX_EVT_RANK]),
    .accept          (accept),
    .fifo_s_ready    (fifo_s_ready),
    .desc_pop        (desc_pop),
    .desc_m_valid    (desc_m_valid),
    .gate_en         (gate_en)
);

// ============================================================================
// Wake signals of mrx_llr and the report DMA
// ============================================================================
// Both gate another unit's clock, so each must cover every cycle it stands for

module mrx_eq_wake_checker #(
    parameter integer DESC_DEPTH   = 8,
    parameter integer DESC_LEVEL_W = 4
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    eq_llr_valid,
    input logic                    eq_llr_sos,
    input logic                    eq_llr_marker,
    input logic [           175:0] eq_llr_desc,
    input logic                    eq_dma_sinr_pending,
    input logic [DESC_LEVEL_W-1:0] report_count,
    input logic [DESC_LEVEL_W-1:0] desc_level,
    input logic                    intake_sos,
    input logic                    output_sos
);

  localparam integer REPORT_SINR_BIT = 70;

  logic reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  // The SINR flag is high whenever a first RE with a SINR request is offered
  sinr_wake_covers_offer :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      eq_llr_valid && eq_llr_sos && !eq_llr_marker && eq_llr_desc[REPORT_SINR_BIT]
      |-> eq_dma_sinr_pending);

  // Pending SINR reports are bounded by the descriptor queue. Every counted
  // symbol has its descriptor in the intake register, the queue or the output
  // register, so the count never passes their sum, and the counter cannot wrap.
  logic [DESC_LEVEL_W:0] descriptors_inside;

  assign descriptors_inside = desc_level + intake_sos + output_sos;

  report_count_within_queue :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) report_count <= descriptors_inside);

  report_count_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) report_count <= DESC_DEPTH + 2);

  report_count_full :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) report_count == DESC_DEPTH);

  // The report DMA registers the flag, so it must also lead the offer
  logic pending_past = 1'b0;
  always @(posedge clk) pending_past <= rst_n && eq_dma_sinr_pending;

  sinr_wake_leads_offer :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      eq_llr_valid && eq_llr_sos && !eq_llr_marker && eq_llr_desc[REPORT_SINR_BIT]
      |-> pending_past);

endmodule

bind mrx_eq mrx_eq_wake_checker #(
    .DESC_DEPTH  (DESC_DEPTH),
    .DESC_LEVEL_W(DESC_LEVEL_W)
) u_mrx_eq_wake_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .eq_llr_valid       (eq_llr_valid),
    .eq_llr_sos         (eq_llr_sos),
    .eq_llr_marker      (eq_llr_marker),
    .eq_llr_desc        (eq_llr_desc),
    .eq_dma_sinr_pending(eq_dma_sinr_pending),
    .report_count       (report_count_reg),
    .desc_level         (desc_level),
    .intake_sos         (intake_valid_reg && intake_sos_reg),
    .output_sos         (out_valid_reg && out_data_reg[TAG_SOS])
);

// ============================================================================
// Operand isolation of the equalizer multipliers
// ============================================================================
// Each assertion covers every multiplier of one pipeline stage: its operands
// change only in the cycles that carry an RE through that stage.

module mrx_eq_gram_checker #(
    parameter integer NUM_ANT   = 4,
    parameter integer NUM_LAYER = 2,
    parameter integer STAGES    = 7
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic [              STAGES-1:0] valid_line,
    input logic [              STAGES-1:0] z_valid_line,
    input logic [32*NUM_ANT*NUM_LAYER-1:0] in_h_reg,
    input logic                            phase_reg,
    input logic [32*NUM_ANT*NUM_LAYER-1:0] in_y_h_reg,
    input logic [          32*NUM_ANT-1:0] in_y_reg,
    input logic                            z_phase_reg
);

  // Data registers are not reset, so the checks start once they have flushed
  logic [5:0] flushed = 6'd0;
  logic reset_seen;

  always @(posedge clk) begin
    if (!rst_n) flushed <= 6'd1;
    else if (flushed != 6'd0 && flushed != 6'd40) flushed <= flushed + 6'd1;
  end

  assign reset_seen = (flushed == 6'd40);

  // Channel, correlation and minor products, one half of the antennas per phase
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !valid_line[0] && !valid_line[1] |-> $stable({in_h_reg, phase_reg}));

  // z products, likewise from the returned y
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !z_valid_line[0] && !z_valid_line[1] |-> $stable({in_y_h_reg, in_y_reg, z_phase_reg}));

endmodule

module mrx_eq_norm_checker #(
    parameter integer NUM_LAYER = 2,
    parameter integer PAIRS     = 6,
    parameter integer STAGES    = 7
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic [          STAGES-1:0] valid_line,
    input logic                        z_valid_reg,
    input logic signed [         15:0] norm_minor_i_reg[PAIRS],
    input logic signed [         15:0] norm_minor_q_reg[PAIRS],
    input logic        [         15:0] norm_power_reg  [NUM_LAYER],
    input logic        [         15:0] norm_noise_reg,
    input logic        [NUM_LAYER-1:0] norm_absent_reg,
    input logic        [         15:0] mult_gram_reg   [NUM_LAYER],
    input logic        [         15:0] mult_noise_mant_reg,
    input logic signed [         15:0] zero_z_i_reg    [NUM_LAYER],
    input logic signed [         15:0] zero_z_q_reg    [NUM_LAYER],
    input logic        [         31:0] zero_phasor_reg
);

  logic [5:0] flushed = 6'd0;
  logic reset_seen;

  always @(posedge clk) begin
    if (!rst_n) flushed <= 6'd1;
    else if (flushed != 6'd0 && flushed != 6'd40) flushed <= flushed + 6'd1;
  end

  assign reset_seen = (flushed == 6'd40);

  // Squared minors and noise products, from the norm stage
  logic [32*PAIRS-1:0] minors;
  logic [16*NUM_LAYER-1:0] powers;
  logic [32*NUM_LAYER-1:0] rotations;
  logic [16*NUM_LAYER-1:0] grams;

  for (genvar pair = 0; pair < PAIRS; pair++) begin : g_minors
    assign minors[32*pair+:32] = {norm_minor_q_reg[pair], norm_minor_i_reg[pair]};
  end

  for (genvar layer = 0; layer < NUM_LAYER; layer++) begin : g_layers
    assign powers[16*layer+:16]    = norm_power_reg[layer];
    assign rotations[32*layer+:32] = {zero_z_q_reg[layer], zero_z_i_reg[layer]};
    assign grams[16*layer+:16]     = mult_gram_reg[layer];
  end

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !valid_line[1] |-> $stable({minors, powers, norm_noise_reg, norm_absent_reg}));

  // SINR denominators, from the mult stage
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !valid_line[2] |-> $stable({grams, mult_noise_mant_reg}));

  // CPE rotation, from the normalized z
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !z_valid_reg |-> $stable({rotations, zero_phasor_reg}));

endmodule

module mrx_eq_solve_checker #(
    parameter integer NUM_LAYER = 2,
    parameter integer STAGES    = 10,
    parameter integer N_W       = 34
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    in_valid,
    input logic [      STAGES-1:0] valid_line,
    input logic [16*NUM_LAYER-1:0] in_power,
    input logic [            15:0] in_noise,
    input logic [            31:0] in_cross,
    input logic [32*NUM_LAYER-1:0] in_z,
    input logic [   NUM_LAYER-1:0] in_absent,
    input logic [            15:0] recip_u_norm    [NUM_LAYER],
    input logic [            15:0] recip_v_mantissa[NUM_LAYER],
    input logic signed [     15:0] scale_num_i_reg [NUM_LAYER],
    input logic signed [     15:0] scale_num_q_reg [NUM_LAYER],
    input logic [            15:0] scale_recip_reg [NUM_LAYER]
);

  // Data registers are not reset, so the checks start once they have flushed
  logic [5:0] flushed = 6'd0;
  logic reset_seen;

  always @(posedge clk) begin
    if (!rst_n) flushed <= 6'd1;
    else if (flushed != 6'd0 && flushed != 6'd40) flushed <= flushed + 6'd1;
  end

  assign reset_seen = (flushed == 6'd40);

  // Cross-term products, and the diagonal products one stage later
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !in_valid |-> $stable({in_power, in_noise, in_cross, in_z, in_absent}));

  logic [32*NUM_LAYER-1:0] ratio_operands;
  logic [48*NUM_LAYER-1:0] symbol_operands;

  for (genvar layer = 0; layer < NUM_LAYER; layer++) begin : g_layers
    assign ratio_operands[32*layer+:32]  = {recip_v_mantissa[layer], recip_u_norm[layer]};
    assign symbol_operands[48*layer+:48] = {scale_recip_reg[layer], scale_num_q_reg[layer], scale_num_i_reg[layer]};
  end

  // SINR ratio product
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !valid_line[6] |-> $stable(ratio_operands));

  // Symbol products
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !valid_line[7] |-> $stable(symbol_operands));

endmodule

bind mrx_eq_gram mrx_eq_gram_checker #(
    .NUM_ANT  (NUM_ANT),
    .NUM_LAYER(NUM_LAYER),
    .STAGES   (STAGES)
) u_mrx_eq_gram_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .valid_line  (valid_line),
    .z_valid_line(z_valid_line),
    .in_h_reg    (in_h_reg),
    .phase_reg   (phase_reg),
    .in_y_h_reg  (in_y_h_reg),
    .in_y_reg    (in_y_reg),
    .z_phase_reg (z_phase_reg)
);

bind mrx_eq_norm mrx_eq_norm_checker #(
    .NUM_LAYER(NUM_LAYER),
    .PAIRS    (PAIRS),
    .STAGES   (STAGES)
) u_mrx_eq_norm_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .valid_line         (valid_line),
    .z_valid_reg        (z_valid_reg),
    .norm_minor_i_reg   (norm_minor_i_reg),
    .norm_minor_q_reg   (norm_minor_q_reg),
    .norm_power_reg     (norm_power_reg),
    .norm_noise_reg     (norm_noise_reg),
    .norm_absent_reg    (norm_absent_reg),
    .mult_gram_reg      (mult_gram_reg),
    .mult_noise_mant_reg(mult_noise_mant_reg),
    .zero_z_i_reg       (zero_z_i_reg),
    .zero_z_q_reg       (zero_z_q_reg),
    .zero_phasor_reg    (zero_phasor_reg)
);

bind mrx_eq_solve mrx_eq_solve_checker #(
    .NUM_LAYER(NUM_LAYER),
    .STAGES   (STAGES),
    .N_W      (N_W)
) u_mrx_eq_solve_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .in_valid        (in_valid),
    .valid_line      (valid_line),
    .in_power        (in_power),
    .in_noise        (in_noise),
    .in_cross        (in_cross),
    .in_z            (in_z),
    .in_absent       (in_absent),
    .recip_u_norm    (recip_u_norm),
    .recip_v_mantissa(recip_v_mantissa),
    .scale_num_i_reg (scale_num_i_reg),
    .scale_num_q_reg (scale_num_q_reg),
    .scale_recip_reg (scale_recip_reg)
);
