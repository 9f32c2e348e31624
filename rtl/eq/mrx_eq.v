// ============================================================================
// mrx_eq.v : MMSE equalizer unit
// ============================================================================

`include "mrx_defs.vh"

module mrx_eq #(
    parameter integer NUM_ANT      = 4,
    parameter integer NUM_LAYER    = 2,
    parameter integer FFT_LOG2_MAX = 12
) (
    input  wire                            clk,
    input  wire                            rst_n,
    input  wire                            scan_enable,
    input  wire [ `MRX_EQ_RANK_LOG2_W-1:0] cfg_rank_log2,
    input  wire                            cfg_rank_own,
    output wire [        `MRX_COUNT_W-1:0] sts_res,
    output wire [                    31:0] events,
    output wire [                     0:0] gate_en,
    // H from mrx_ffit
    input  wire                            ffit_eq_valid,
    output wire                            eq_ffit_ready,
    input  wire                            ffit_eq_sos,
    input  wire                            ffit_eq_eos,
    input  wire                            ffit_eq_marker,
    input  wire [         `MRX_DESC_W-1:0] ffit_eq_desc,
    input  wire [                     8:0] ffit_eq_cluster,
    input  wire                            ffit_eq_soc,
    input  wire                            ffit_eq_eoc,
    input  wire [                    11:0] ffit_eq_sc,
    input  wire [32*NUM_ANT*NUM_LAYER-1:0] ffit_eq_h,
    input  wire [                    31:0] ffit_eq_noise,
    input  wire                            ffit_eq_erase,
    // CPE from mrx_ls
    input  wire                            ls_eq_cpe_valid,
    output wire                            eq_ls_cpe_ready,
    input  wire [                    15:0] ls_eq_cpe_angle,
    input  wire [                    31:0] ls_eq_cpe_phasor,
    // Data RE buffer
    output wire                            eq_rebuf_rd_en,
    output wire [        FFT_LOG2_MAX+2:0] eq_rebuf_rd_addr,
    output wire [        FFT_LOG2_MAX+3:0] eq_rebuf_rd_ptr,
    input  wire [          32*NUM_ANT-1:0] map_rebuf_rd_data,
    // Symbols to mrx_llr
    output wire                            eq_llr_valid,
    input  wire                            llr_eq_ready,
    output wire                            eq_llr_sos,
    output wire                            eq_llr_eos,
    output wire                            eq_llr_marker,
    output wire [         `MRX_DESC_W-1:0] eq_llr_desc,
    output wire [                     8:0] eq_llr_cluster,
    output wire                            eq_llr_soc,
    output wire                            eq_llr_eoc,
    output wire                            eq_llr_erase,
    output wire [        32*NUM_LAYER-1:0] eq_llr_symbol,
    output wire [        16*NUM_LAYER-1:0] eq_llr_sinr,
    // Report DMA wake
    output wire                            eq_dma_sinr_pending
);

  localparam integer A = NUM_ANT;
  localparam integer L = NUM_LAYER;
  localparam integer ADDR_W = FFT_LOG2_MAX + 3;
  localparam integer PTR_W = ADDR_W + 1;
  localparam integer TAG_W = 15;
  localparam integer OUT_W = TAG_W + 48 * L;
  localparam integer FIFO_DEPTH = 32;
  localparam integer LEVEL_W = 6;
  localparam integer DESC_DEPTH = 8;
  localparam integer DESC_LEVEL_W = 4;
  localparam integer READ_DELAY = 3;

  // Control word 0 fields

  // Tag fields
  localparam integer TAG_MARKER = 14;
  localparam integer TAG_SOS = 13;
  localparam integer TAG_EOS = 12;
  localparam integer TAG_SOC = 11;
  localparam integer TAG_EOC = 10;
  localparam integer TAG_ERASE = 9;

  // --------------------------------------------------------------------------
  // Clock gate
  // --------------------------------------------------------------------------
  wire gated_clk;
  wire busy;
  wire gate_enable = !rst_n | ffit_eq_valid | ls_eq_cpe_valid | busy;

  mrx_clock_gate u_gate (
      .clk        (clk),
      .enable     (gate_enable),
      .test_enable(scan_enable),
      .gated_clk  (gated_clk)
  );

  assign gate_en = gate_enable;

  // --------------------------------------------------------------------------
  // Intake register
  // --------------------------------------------------------------------------
  // eq_ffit_ready leaves a flop. It is high while the intake register is
  // empty, except in the clock after a take, so the link carries at most one
  // beat every second clock. A beat taken in a clock that follows a clock
  // without an accepted beat enters the pipeline at once when it can.
  // Otherwise it waits in the intake register, so the pipeline also takes a
  // beat at most every second clock.
  reg                    intake_valid_reg;
  reg                    intake_sos_reg;
  reg                    intake_eos_reg;
  reg                    intake_marker_reg;
  reg  [`MRX_DESC_W-1:0] intake_desc_reg;
  reg  [            8:0] intake_cluster_reg;
  reg                    intake_soc_reg;
  reg                    intake_eoc_reg;
  reg  [     32*A*L-1:0] intake_h_reg;
  reg  [           31:0] intake_noise_reg;
  reg                    intake_erase_reg;
  reg                    accepted_reg;
  reg                    taken_reg;
  wire                   accept;

  wire                   take_beat = ffit_eq_valid && eq_ffit_ready;
  wire                   hold_beat = take_beat && !accept;

  always @(posedge gated_clk) begin
    if (!rst_n) begin
      intake_valid_reg <= 1'b0;
      accepted_reg     <= 1'b0;
      taken_reg        <= 1'b0;
    end else begin
      taken_reg <= take_beat;
      if (hold_beat) intake_valid_reg <= 1'b1;
      else if (accept) intake_valid_reg <= 1'b0;
      accepted_reg <= accept;
    end
  end

  always @(posedge gated_clk) begin
    if (hold_beat) begin
      intake_sos_reg     <= ffit_eq_sos;
      intake_eos_reg     <= ffit_eq_eos;
      intake_marker_reg  <= ffit_eq_marker;
      intake_desc_reg    <= ffit_eq_desc;
      intake_cluster_reg <= ffit_eq_cluster;
      intake_soc_reg     <= ffit_eq_soc;
      intake_eoc_reg     <= ffit_eq_eoc;
      intake_h_reg       <= ffit_eq_h;
      intake_noise_reg   <= ffit_eq_noise;
      intake_erase_reg   <= ffit_eq_erase;
    end
  end

  // The beat offered to the pipeline, from the intake register or the link
  wire beat_offered = intake_valid_reg || (ffit_eq_valid && !accepted_reg);
  wire beat_sos = intake_valid_reg ? intake_sos_reg : ffit_eq_sos;
  wire beat_eos = intake_valid_reg ? intake_eos_reg : ffit_eq_eos;
  wire beat_marker = intake_valid_reg ? intake_marker_reg : ffit_eq_marker;
  wire [`MRX_DESC_W-1:0] beat_desc = intake_valid_reg ? intake_desc_reg : ffit_eq_desc;
  wire [8:0] beat_cluster = intake_valid_reg ? intake_cluster_reg : ffit_eq_cluster;
  wire beat_soc = intake_valid_reg ? intake_soc_reg : ffit_eq_soc;
  wire beat_eoc = intake_valid_reg ? intake_eoc_reg : ffit_eq_eoc;
  wire [32*A*L-1:0] beat_h = intake_valid_reg ? intake_h_reg : ffit_eq_h;
  wire [31:0] beat_noise = intake_valid_reg ? intake_noise_reg : ffit_eq_noise;
  wire beat_erase = intake_valid_reg ? intake_erase_reg : ffit_eq_erase;

  // --------------------------------------------------------------------------
  // Pipeline entry
  // --------------------------------------------------------------------------
  reg cpe_full_reg;
  reg cpe_ready_reg;
  reg [31:0] cpe_phasor_reg;
  reg [31:0] symbol_phasor_reg;
  reg [23:0] noise_floor_reg;
  reg [A-1:0] ant_mask_reg;
  reg [5:0] inflight_reg;
  wire [LEVEL_W-1:0] fifo_level;
  wire desc_s_ready;

  wire is_re = !beat_marker;
  wire needs_cpe = beat_sos && !beat_desc[`MRX_DESC_DROP]
      && (beat_desc[`MRX_DESC_KIND] == `MRX_KIND_DATA);
  wire cpe_ok = !needs_cpe || cpe_full_reg;
  wire [6:0] credit_used = {1'b0, inflight_reg} + {1'b0, fifo_level};
  wire credit_ok = credit_used < FIFO_DEPTH[6:0];
  wire desc_ok = !beat_sos || desc_s_ready;
  wire take_cpe = ls_eq_cpe_valid && eq_ls_cpe_ready;

  assign accept          = rst_n && beat_offered && cpe_ok && credit_ok && desc_ok;
  assign eq_ffit_ready   = rst_n && !intake_valid_reg && !taken_reg;
  assign eq_ls_cpe_ready = rst_n && cpe_ready_reg;

  wire [23:0] noise_floor = beat_sos ? beat_desc[`MRX_DESC_NOISE_FLOOR] : noise_floor_reg;
  wire [3:0] desc_ant_mask = beat_desc[`MRX_DESC_ANT_MASK];
  wire [A-1:0] ant_mask = beat_sos ? desc_ant_mask[A-1:0] : ant_mask_reg;
  wire [31:0] phasor = needs_cpe ? cpe_phasor_reg : symbol_phasor_reg;

  // CPE holding register
  reg cpe_full_next;

  always @(*) begin
    cpe_full_next = cpe_full_reg;
    if (take_cpe) cpe_full_next = 1'b1;
    else if (accept && needs_cpe) cpe_full_next = 1'b0;
  end

  always @(posedge gated_clk) begin
    if (!rst_n) begin
      cpe_full_reg  <= 1'b0;
      cpe_ready_reg <= 1'b1;
    end else begin
      cpe_full_reg  <= cpe_full_next;
      cpe_ready_reg <= !cpe_full_next;
    end
  end

  always @(posedge gated_clk) begin
    if (take_cpe) cpe_phasor_reg <= ls_eq_cpe_phasor;
  end

  // Rank threshold, 2^-10 of g(0) g(1) unless firmware sets its own
  reg [3:0] rank_log2_reg;

  always @(posedge gated_clk) begin
    if (!rst_n) rank_log2_reg <= 4'd10;
    else rank_log2_reg <= cfg_rank_own ? cfg_rank_log2 : 4'd10;
  end

  // Per-symbol state
  always @(posedge gated_clk) begin
    if (!rst_n) begin
      noise_floor_reg   <= 24'd0;
      ant_mask_reg      <= {A{1'b0}};
      symbol_phasor_reg <= 32'd0;
    end else begin
      if (accept && beat_sos) begin
        noise_floor_reg <= noise_floor;
        ant_mask_reg    <= ant_mask;
      end
      if (accept && needs_cpe) symbol_phasor_reg <= cpe_phasor_reg;
    end
  end

  // --------------------------------------------------------------------------
  // Read of the data RE buffer
  // --------------------------------------------------------------------------
  reg                  read_en_reg;
  reg [    ADDR_W-1:0] read_addr_reg;
  reg [     PTR_W-1:0] release_ptr_reg;
  reg [READ_DELAY-1:0] read_pending_reg;

  always @(posedge gated_clk) begin
    if (!rst_n) begin
      read_en_reg      <= 1'b0;
      read_addr_reg    <= {ADDR_W{1'b0}};
      release_ptr_reg  <= {PTR_W{1'b0}};
      read_pending_reg <= {READ_DELAY{1'b0}};
    end else begin
      read_en_reg      <= accept && is_re;
      read_pending_reg <= {read_pending_reg[READ_DELAY-2:0], read_en_reg};
      if (read_en_reg) read_addr_reg <= read_addr_reg + 1'b1;
      if (read_pending_reg[READ_DELAY-1]) release_ptr_reg <= release_ptr_reg + 1'b1;
    end
  end

  assign eq_rebuf_rd_en   = read_en_reg;
  assign eq_rebuf_rd_addr = read_addr_reg;
  assign eq_rebuf_rd_ptr  = release_ptr_reg;

  // --------------------------------------------------------------------------
  // Beat delay to the returning RE
  // --------------------------------------------------------------------------
  // The channel terms start from the accepted beat. H, the phasor and the
  // antenna mask wait here for y, which z needs.
  reg [READ_DELAY:0] beat_valid_reg;
  reg [32*A*L-1:0] beat_h_reg[0:READ_DELAY];
  reg [31:0] beat_phasor_reg[0:READ_DELAY];
  reg [A-1:0] beat_mask_reg[0:READ_DELAY];

  wire [A-1:0] beat_mask = beat_marker ? {A{1'b0}} : ant_mask;
  wire [TAG_W-1:0] beat_tag = {
    beat_marker, beat_sos, beat_eos, beat_soc, beat_eoc, beat_erase, beat_cluster
  };

  always @(posedge gated_clk) begin
    if (!rst_n) beat_valid_reg <= {(READ_DELAY + 1) {1'b0}};
    else beat_valid_reg <= {beat_valid_reg[READ_DELAY-1:0], accept};
  end

  always @(posedge gated_clk) begin : p_beat_delay
    integer step;

    beat_h_reg[0] <= beat_h;
    beat_phasor_reg[0] <= phasor;
    beat_mask_reg[0] <= beat_mask;
    for (step = 1; step <= READ_DELAY; step = step + 1) begin
      beat_h_reg[step]      <= beat_h_reg[step-1];
      beat_phasor_reg[step] <= beat_phasor_reg[step-1];
      beat_mask_reg[step]   <= beat_mask_reg[step-1];
    end
  end

  // Absent antennas
  wire [32*A*L-1:0] masked_h;
  wire [32*A*L-1:0] masked_y_h;
  wire [  32*A-1:0] masked_y;

  genvar ant;
  generate
    for (ant = 0; ant < A; ant = ant + 1) begin : g_mask
      assign masked_h[32*L*ant+:32*L] = beat_mask[ant] ? beat_h[32*L*ant+:32*L] : {(32 * L) {1'b0}};
      assign masked_y_h[32*L*ant+:32*L] = beat_mask_reg[READ_DELAY][ant] ?
          beat_h_reg[READ_DELAY][32*L*ant+:32*L] : {(32 * L) {1'b0}};
      assign masked_y[32*ant+:32] = beat_mask_reg[READ_DELAY][ant] ?
          map_rebuf_rd_data[32*ant+:32] : 32'd0;
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Arithmetic
  // --------------------------------------------------------------------------
  localparam integer SUM_W = 35;
  localparam integer MINOR_W = 34;
  localparam integer PAIRS = (L == 2) ? A * (A - 1) / 2 : 1;

  wire                       gram_valid;
  wire [          TAG_W-1:0] gram_tag;
  wire [        SUM_W*L-1:0] gram_power;
  wire [        SUM_W*L-1:0] gram_total;
  wire [        2*SUM_W-1:0] gram_cross;
  wire [2*MINOR_W*PAIRS-1:0] gram_minor;
  wire [               31:0] gram_noise;
  wire                       gram_z_valid;
  wire [      2*SUM_W*L-1:0] gram_z;
  wire [               31:0] gram_phasor;

  mrx_eq_gram #(
      .NUM_ANT  (A),
      .NUM_LAYER(L),
      .TAG_W    (TAG_W),
      .SUM_W    (SUM_W),
      .MINOR_W  (MINOR_W),
      .PAIRS    (PAIRS)
  ) u_gram (
      .clk        (gated_clk),
      .rst_n      (rst_n),
      .in_valid   (accept),
      .in_tag     (beat_tag),
      .in_h       (masked_h),
      .in_noise   (beat_noise),
      .in_floor   (noise_floor),
      .in_y_valid (beat_valid_reg[READ_DELAY]),
      .in_y_h     (masked_y_h),
      .in_y       (masked_y),
      .in_y_phasor(beat_phasor_reg[READ_DELAY]),
      .out_valid  (gram_valid),
      .out_tag    (gram_tag),
      .out_power  (gram_power),
      .out_total  (gram_total),
      .out_cross  (gram_cross),
      .out_minor  (gram_minor),
      .out_noise  (gram_noise),
      .out_z_valid(gram_z_valid),
      .out_z      (gram_z),
      .out_phasor (gram_phasor)
  );

  wire             norm_valid;
  wire [TAG_W-1:0] norm_tag;
  wire [ 16*L-1:0] norm_power;
  wire [     15:0] norm_noise;
  wire [      4:0] norm_noise_diff;
  wire [     31:0] norm_cross;
  wire [ 32*L-1:0] norm_bias_u;
  wire [ 32*L-1:0] norm_bias_v;
  wire [     31:0] norm_det_part;
  wire [ 32*L-1:0] norm_z;
  wire [    L-1:0] norm_absent;

  mrx_eq_norm #(
      .NUM_LAYER(L),
      .TAG_W    (TAG_W),
      .SUM_W    (SUM_W),
      .MINOR_W  (MINOR_W),
      .PAIRS    (PAIRS)
  ) u_norm (
      .clk           (gated_clk),
      .rst_n         (rst_n),
      .in_valid      (gram_valid),
      .in_tag        (gram_tag),
      .in_power      (gram_power),
      .in_total      (gram_total),
      .in_cross      (gram_cross),
      .in_minor      (gram_minor),
      .in_noise      (gram_noise),
      .in_z_valid    (gram_z_valid),
      .in_z          (gram_z),
      .in_phasor     (gram_phasor),
      .out_valid     (norm_valid),
      .out_tag       (norm_tag),
      .out_power     (norm_power),
      .out_noise     (norm_noise),
      .out_noise_diff(norm_noise_diff),
      .out_cross     (norm_cross),
      .out_bias_u    (norm_bias_u),
      .out_bias_v    (norm_bias_v),
      .out_det_part  (norm_det_part),
      .out_z         (norm_z),
      .out_absent    (norm_absent)
  );

  wire             solve_valid;
  wire [TAG_W-1:0] solve_tag;
  wire [ 32*L-1:0] solve_symbol;
  wire [ 16*L-1:0] solve_sinr;
  wire             solve_rank;

  mrx_eq_solve #(
      .NUM_LAYER(L),
      .TAG_W    (TAG_W)
  ) u_solve (
      .clk          (gated_clk),
      .rst_n        (rst_n),
      .in_valid     (norm_valid),
      .in_tag       (norm_tag),
      .in_power     (norm_power),
      .in_noise     (norm_noise),
      .in_noise_diff(norm_noise_diff),
      .in_cross     (norm_cross),
      .in_bias_u    (norm_bias_u),
      .in_bias_v    (norm_bias_v),
      .in_det_part  (norm_det_part),
      .in_z         (norm_z),
      .in_absent    (norm_absent),
      .rank_log2    (rank_log2_reg),
      .out_valid    (solve_valid),
      .out_tag      (solve_tag),
      .out_symbol   (solve_symbol),
      .out_sinr     (solve_sinr),
      .out_rank     (solve_rank)
  );

  // --------------------------------------------------------------------------
  // Output FIFO and descriptor queue
  // --------------------------------------------------------------------------
  wire                    fifo_valid;
  wire [       OUT_W-1:0] fifo_data;
  wire [       OUT_W-1:0] solve_data = {solve_sinr, solve_symbol, solve_tag};
  wire [ `MRX_DESC_W-1:0] desc_data;
  reg                     out_valid_reg;
  reg  [       OUT_W-1:0] out_data_reg;
  reg  [ `MRX_DESC_W-1:0] out_desc_reg;

  // An RE that finds the FIFO empty goes straight into the output register,
  // and enters the FIFO only when that register is held.
  wire                    out_free = !out_valid_reg || llr_eq_ready;
  wire                    out_load = out_free && (fifo_valid || solve_valid);
  wire [       OUT_W-1:0] next_data = fifo_valid ? fifo_data : solve_data;
  wire                    fifo_push = solve_valid && (fifo_valid || !out_free);
  wire                    desc_pop = out_load && next_data[TAG_SOS];
  wire                    out_take = eq_llr_valid && llr_eq_ready;

  // Credits keep the FIFO from filling, so its ready is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire                    fifo_s_ready;
  wire [DESC_LEVEL_W-1:0] desc_level;
  wire                    desc_m_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  mrx_fifo #(
      .DATA_W (OUT_W),
      .DEPTH  (FIFO_DEPTH),
      .LEVEL_W(LEVEL_W)
  ) u_out_fifo (
      .clk    (gated_clk),
      .rst_n  (rst_n),
      .s_valid(fifo_push),
      .s_ready(fifo_s_ready),
      .s_data (solve_data),
      .m_valid(fifo_valid),
      .m_ready(out_free),
      .m_data (fifo_data),
      .level  (fifo_level)
  );

  mrx_fifo #(
      .DATA_W (`MRX_DESC_W),
      .DEPTH  (DESC_DEPTH),
      .LEVEL_W(DESC_LEVEL_W)
  ) u_desc_fifo (
      .clk    (gated_clk),
      .rst_n  (rst_n),
      .s_valid(accept && beat_sos),
      .s_ready(desc_s_ready),
      .s_data (beat_desc),
      .m_valid(desc_m_valid),
      .m_ready(desc_pop),
      .m_data (desc_data),
      .level  (desc_level)
  );

  // Output register
  always @(posedge gated_clk) begin
    if (!rst_n) out_valid_reg <= 1'b0;
    else if (out_free) out_valid_reg <= fifo_valid || solve_valid;
  end

  always @(posedge gated_clk) begin
    if (out_load) out_data_reg <= next_data;
    if (desc_pop) out_desc_reg <= desc_data;
  end

  assign eq_llr_valid   = rst_n && out_valid_reg;
  assign eq_llr_marker  = out_data_reg[TAG_MARKER];
  assign eq_llr_sos     = out_data_reg[TAG_SOS];
  assign eq_llr_eos     = out_data_reg[TAG_EOS];
  assign eq_llr_soc     = out_data_reg[TAG_SOC];
  assign eq_llr_eoc     = out_data_reg[TAG_EOC];
  assign eq_llr_erase   = out_data_reg[TAG_ERASE];
  assign eq_llr_cluster = out_data_reg[8:0];
  assign eq_llr_symbol  = out_data_reg[TAG_W+:32*L];
  assign eq_llr_sinr    = out_data_reg[TAG_W+32*L+:16*L];
  assign eq_llr_desc    = out_desc_reg;

  // --------------------------------------------------------------------------
  // Credits, status and events
  // --------------------------------------------------------------------------
  reg [31:0] re_count_reg;
  reg        rank_event_reg;

  always @(posedge gated_clk) begin
    if (!rst_n) begin
      inflight_reg   <= 6'd0;
      re_count_reg   <= 32'd0;
      rank_event_reg <= 1'b0;
    end else begin
      inflight_reg   <= inflight_reg + {5'd0, accept} - {5'd0, solve_valid};
      rank_event_reg <= solve_valid && solve_rank && !solve_tag[TAG_MARKER];
      if (solve_valid && !solve_tag[TAG_MARKER]) re_count_reg <= re_count_reg + 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // SINR report wake
  // --------------------------------------------------------------------------
  // The report DMA opens a SINR record on the take of a symbol's first RE by
  // mrx_llr, whose ready is not registered. The flag is high from a register
  // while such an RE is inside the unit, so the DMA gate is open when it leaves.
  // The descriptor queue and the intake and output registers bound the count
  // at DESC_DEPTH + 2 symbols.
  localparam integer REPORT_SINR = 1;

  /* verilator lint_off UNUSEDSIGNAL */
  wire [2:0] in_report = ffit_eq_desc[`MRX_DESC_REPORT];
  wire [2:0] out_report = eq_llr_desc[`MRX_DESC_REPORT];
  /* verilator lint_on UNUSEDSIGNAL */
  wire report_enter = take_beat && ffit_eq_sos && !ffit_eq_marker && in_report[REPORT_SINR];
  wire report_leave = out_take && eq_llr_sos && !eq_llr_marker && out_report[REPORT_SINR];
  reg [DESC_LEVEL_W-1:0] report_count_reg;
  reg [DESC_LEVEL_W-1:0] report_count_next;
  reg report_pending_reg;

  always @(*) begin
    report_count_next = report_count_reg;
    if (report_enter) report_count_next = report_count_next + 1'b1;
    if (report_leave) report_count_next = report_count_next - 1'b1;
  end

  always @(posedge gated_clk) begin
    if (!rst_n) begin
      report_count_reg   <= {DESC_LEVEL_W{1'b0}};
      report_pending_reg <= 1'b0;
    end else begin
      report_count_reg   <= report_count_next;
      report_pending_reg <= (report_count_next != {DESC_LEVEL_W{1'b0}});
    end
  end

  assign eq_dma_sinr_pending = report_pending_reg;

  assign busy = intake_valid_reg || (inflight_reg != 6'd0) || out_valid_reg || fifo_valid
      || (|read_pending_reg) || read_en_reg || rank_event_reg;

  assign events = {{(31 - `MRX_EVT_RANK) {1'b0}}, rank_event_reg, {`MRX_EVT_RANK{1'b0}}};

  assign sts_res = re_count_reg;

  // Unused inputs
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_inputs = |{ffit_eq_sc, ls_eq_cpe_angle, desc_ant_mask};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
