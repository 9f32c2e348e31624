// ============================================================================
// mrx_ffit_emit.v : RE beats, line evaluation and ML channel reads
// ============================================================================

module mrx_ffit_emit #(
    parameter integer NUM_ANT      = 4,
    parameter integer NUM_LAYER    = 2,
    parameter integer FFT_LOG2_MAX = 12,
    parameter integer WORD_W       = 152
) (
    input  wire                                clk,
    input  wire                                rst_n,
    // symbol state
    input  wire                                run,
    input  wire                                marker,
    input  wire [                        31:0] data_mask,
    input  wire [                         9:0] slot_done,
    input  wire                                slot_final,
    input  wire                                erase,
    input  wire [                 NUM_ANT-1:0] ant_mask,
    input  wire                                ml_symbol,
    input  wire                                ml_read,
    input  wire [                        31:0] ml_noise,
    // cluster coefficients
    input  wire                                entry_valid,
    input  wire [   128*NUM_ANT*NUM_LAYER-1:0] entry_coef,
    input  wire [                         8:0] entry_cluster,
    input  wire [                        31:0] entry_noise,
    input  wire [            FFT_LOG2_MAX-4:0] entry_ordinal,
    input  wire [                        11:0] entry_sc,
    output wire                                buffer_pop,
    // ML RAM reads
    input  wire                                ml_free,
    output wire                                ml_issue,
    output wire [            FFT_LOG2_MAX-3:0] ml_issue_addr,
    input  wire [WORD_W*NUM_ANT*NUM_LAYER-1:0] ml_rd_data,
    // equalizer link
    output wire                                ffit_eq_valid,
    input  wire                                eq_ffit_ready,
    output wire                                ffit_eq_sos,
    output wire                                ffit_eq_eos,
    output wire                                ffit_eq_marker,
    output wire [                         8:0] ffit_eq_cluster,
    output wire                                ffit_eq_soc,
    output wire                                ffit_eq_eoc,
    output wire [                        11:0] ffit_eq_sc,
    output wire [    32*NUM_ANT*NUM_LAYER-1:0] ffit_eq_h,
    output wire [                        31:0] ffit_eq_noise,
    output wire                                ffit_eq_erase,
    output wire                                dma_first,
    // symbol progress and gate
    output wire                                run_done,
    output wire                                marker_taken,
    output wire                                waiting,
    output wire                                reading
);

  localparam integer PAIRS = NUM_ANT * NUM_LAYER;
  localparam integer CLUSTER_W = FFT_LOG2_MAX - 3;
  localparam integer COEF_W = 128 * PAIRS;

  integer       item;
  integer       position;

  // --------------------------------------------------------------------------
  // RE beats: position, product, output
  // --------------------------------------------------------------------------
  reg     [4:0] emit_position_reg;
  reg           emit_started_reg;
  reg           symbol_started_reg;

  // Next data position at or after the current one
  reg     [4:0] next_position;
  reg           next_found;
  reg     [4:0] after_position;
  reg           after_found;
  always @(*) begin
    next_found     = 1'b0;
    next_position  = 5'd0;
    after_found    = 1'b0;
    after_position = 5'd0;
    for (position = 31; position >= 0; position = position - 1) begin
      if (data_mask[position] && (position >= emit_position_reg)) begin
        next_found    = 1'b1;
        next_position = position[4:0];
      end
    end
    for (position = 31; position >= 0; position = position - 1) begin
      if (data_mask[position] && (position > next_position)) begin
        after_found    = 1'b1;
        after_position = position[4:0];
      end
    end
  end

  wire current_valid = entry_valid & run;
  wire [10:0] next_ordinal = {{(11 - CLUSTER_W) {1'b0}}, entry_ordinal} + 11'd1;
  wire more_clusters = next_ordinal < {1'b0, slot_done};
  wire no_more = !more_clusters & slot_final;
  wire last_in_cluster = !after_found;
  wire end_known = !last_in_cluster | more_clusters | no_more;

  // Stall-able pipeline: P1 position and coefficients, P2 slope products, P3 sums, output
  reg p1_valid_reg;
  reg p2_valid_reg;
  reg p3_valid_reg;
  reg out_valid_reg;
  reg spare_valid_reg;
  // The pipeline stalls on the spare beat of the output skid alone, so
  // eq_ffit_ready reaches only the output registers
  wire advance = !spare_valid_reg;
  wire out_free = !out_valid_reg | eq_ffit_ready;
  // An RE of an ML symbol waits for a cycle in which no pass or accumulation
  // takes the ML RAM, because the two banks share every sub-bank's port
  wire issue = advance & current_valid & next_found & end_known & (ml_free | !ml_read);

  assign buffer_pop = issue & last_in_cluster;

  always @(posedge clk) begin
    if (!rst_n) begin
      emit_position_reg  <= 5'd0;
      emit_started_reg   <= 1'b0;
      symbol_started_reg <= 1'b0;
    end else if (!run) begin
      emit_position_reg  <= 5'd0;
      emit_started_reg   <= 1'b0;
      symbol_started_reg <= 1'b0;
    end else if (issue) begin
      symbol_started_reg <= 1'b1;
      if (last_in_cluster) begin
        emit_position_reg <= 5'd0;
        emit_started_reg  <= 1'b0;
      end else begin
        emit_position_reg <= after_position;
        emit_started_reg  <= 1'b1;
      end
    end
  end

  reg        [  COEF_W-1:0] p1_coef_reg;
  reg        [         4:0] p1_position_reg;
  reg                       p1_sos_reg;
  reg                       p1_eos_reg;
  reg                       p1_soc_reg;
  reg                       p1_eoc_reg;
  reg        [         8:0] p1_cluster_reg;
  reg        [        31:0] p1_noise_reg;
  reg        [        11:0] p1_sc_reg;

  reg        [74*PAIRS-1:0] p2_slope_reg;
  reg        [64*PAIRS-1:0] p2_intercept_reg;
  reg                       p2_sos_reg;
  reg                       p2_eos_reg;
  reg                       p2_soc_reg;
  reg                       p2_eoc_reg;
  reg        [         8:0] p2_cluster_reg;
  reg        [        31:0] p2_noise_reg;
  reg        [        11:0] p2_sc_reg;

  reg        [60*PAIRS-1:0] p3_sum_reg;
  reg                       p3_sos_reg;
  reg                       p3_eos_reg;
  reg                       p3_soc_reg;
  reg                       p3_eoc_reg;
  reg        [         8:0] p3_cluster_reg;
  reg        [        31:0] p3_noise_reg;
  reg        [        11:0] p3_sc_reg;

  reg        [32*PAIRS-1:0] out_h_reg;
  reg                       out_sos_reg;
  reg                       out_eos_reg;
  reg                       out_marker_reg;
  reg                       out_soc_reg;
  reg                       out_eoc_reg;
  reg        [         8:0] out_cluster_reg;
  reg        [        31:0] out_noise_reg;
  reg        [        11:0] out_sc_reg;
  reg                       out_erase_reg;

  reg        [32*PAIRS-1:0] spare_h_reg;
  reg                       spare_sos_reg;
  reg                       spare_eos_reg;
  reg                       spare_marker_reg;
  reg                       spare_soc_reg;
  reg                       spare_eoc_reg;
  reg        [         8:0] spare_cluster_reg;
  reg        [        31:0] spare_noise_reg;
  reg        [        11:0] spare_sc_reg;
  reg                       spare_erase_reg;

  // Slope times position, then the line A + x*B with its rounding constant
  reg        [74*PAIRS-1:0] p2_slope_next;
  reg        [64*PAIRS-1:0] p2_intercept_next;
  reg        [60*PAIRS-1:0] p3_sum_next;
  /* verilator lint_off UNUSEDSIGNAL */
  // The eight fraction bits are dropped once the rounding constant is in
  reg signed [        37:0] line_i;
  reg signed [        37:0] line_q;
  /* verilator lint_on UNUSEDSIGNAL */
  always @(*) begin
    for (item = 0; item < PAIRS; item = item + 1) begin
      p2_slope_next[item*74+:37] = $signed(p1_coef_reg[item*128+64+:32]) * $signed({1'b0, p1_position_reg});
      p2_slope_next[item*74+37+:37] = $signed(p1_coef_reg[item*128+96+:32]) *
          $signed({1'b0, p1_position_reg});
      p2_intercept_next[item*64+:64] = p1_coef_reg[item*128+:64];
      line_i = $signed({{6{p2_intercept_reg[item*64+31]}}, p2_intercept_reg[item*64+:32]}) +
          $signed({p2_slope_reg[item*74+36], p2_slope_reg[item*74+:37]}) + 38'sd128;
      line_q = $signed({{6{p2_intercept_reg[item*64+63]}}, p2_intercept_reg[item*64+32+:32]}) +
          $signed({p2_slope_reg[item*74+73], p2_slope_reg[item*74+37+:37]}) + 38'sd128;
      p3_sum_next[item*60+:30] = line_i[37:8];
      p3_sum_next[item*60+30+:30] = line_q[37:8];
    end
  end

  // The rounding constant was added before the shift
  function automatic [15:0] round_channel(input signed [29:0] shifted);
    begin
      if (shifted > 30'sd32767) round_channel = 16'h7fff;
      else if (shifted < -30'sd32768) round_channel = 16'h8000;
      else round_channel = shifted[15:0];
    end
  endfunction

  // --------------------------------------------------------------------------
  // ML reads: issued with the RE, completed into a skid buffer
  // --------------------------------------------------------------------------
  localparam integer ML_W = 32 * PAIRS;
  localparam integer VALUE_W = WORD_W / 4;
  localparam integer PART_W = VALUE_W / 2;

  wire [11:0] issue_sc = entry_sc + {7'd0, next_position};
  /* verilator lint_off UNUSEDSIGNAL */
  // The top subcarrier bit is beyond the small build's ML RAM
  wire        issue_sc_top = issue_sc[11];
  /* verilator lint_on UNUSEDSIGNAL */
  assign ml_issue      = issue & ml_read;
  assign ml_issue_addr = issue_sc[FFT_LOG2_MAX-1:2];
  reg     [     2:0] ml_read_valid_reg;
  reg     [     1:0] ml_read_field_reg [0:2];
  reg     [ML_W-1:0] ml_arrived;
  integer            stage;

  always @(posedge clk) begin
    if (!rst_n) ml_read_valid_reg <= 3'd0;
    else ml_read_valid_reg <= {ml_read_valid_reg[1:0], ml_issue};
  end

  always @(posedge clk) begin
    ml_read_field_reg[0] <= issue_sc[1:0];
    for (stage = 1; stage < 3; stage = stage + 1) ml_read_field_reg[stage] <= ml_read_field_reg[stage-1];
  end

  always @(*) begin
    for (item = 0; item < PAIRS; item = item + 1)
    ml_arrived[item*32+:32] = {
      ml_rd_data[item*WORD_W+ml_read_field_reg[2]*VALUE_W+PART_W+:16],
      ml_rd_data[item*WORD_W+ml_read_field_reg[2]*VALUE_W+:16]
    };
  end

  reg  [ML_W-1:0] skid_reg                                                      [0:3];
  reg  [     1:0] skid_write_reg;
  reg  [     1:0] skid_read_reg;
  reg  [     2:0] skid_count_reg;
  wire            skid_empty = (skid_count_reg == 3'd0);
  wire            ml_consume = advance & p3_valid_reg & ml_read;
  wire            skid_push = ml_read_valid_reg[2] & !(ml_consume & skid_empty);
  wire            skid_pop = ml_consume & !skid_empty;
  wire [ML_W-1:0] ml_value = skid_empty ? ml_arrived : skid_reg[skid_read_reg];

  always @(posedge clk) begin
    if (!rst_n) begin
      skid_write_reg <= 2'd0;
      skid_read_reg  <= 2'd0;
      skid_count_reg <= 3'd0;
    end else begin
      if (skid_push) skid_write_reg <= skid_write_reg + 2'd1;
      if (skid_pop) skid_read_reg <= skid_read_reg + 2'd1;
      skid_count_reg <= skid_count_reg + {2'd0, skid_push} - {2'd0, skid_pop};
    end
  end

  always @(posedge clk) begin
    if (skid_push) skid_reg[skid_write_reg] <= ml_arrived;
  end

  reg [32*PAIRS-1:0] out_h_next;
  always @(*) begin
    for (item = 0; item < PAIRS; item = item + 1) begin
      if (erase || !ant_mask[item/NUM_LAYER]) out_h_next[item*32+:32] = 32'd0;
      else if (ml_read) out_h_next[item*32+:32] = ml_value[item*32+:32];
      else
        out_h_next[item*32+:32] = {
          round_channel(p3_sum_reg[item*60+30+:30]), round_channel(p3_sum_reg[item*60+:30])
        };
    end
  end

  reg  marker_sent_reg;
  wire marker_load = marker & advance & !p1_valid_reg & !p2_valid_reg & !p3_valid_reg & !marker_sent_reg;

  always @(posedge clk) begin
    if (!rst_n) marker_sent_reg <= 1'b0;
    else if (!marker) marker_sent_reg <= 1'b0;
    else if (marker_load) marker_sent_reg <= 1'b1;
  end

  assign marker_taken = marker_sent_reg & !out_valid_reg & !spare_valid_reg;

  wire beat_in = advance & (p3_valid_reg | marker_load);

  always @(posedge clk) begin
    if (!rst_n) begin
      p1_valid_reg <= 1'b0;
      p2_valid_reg <= 1'b0;
      p3_valid_reg <= 1'b0;
    end else if (advance) begin
      p1_valid_reg <= issue;
      p2_valid_reg <= p1_valid_reg;
      p3_valid_reg <= p2_valid_reg;
    end
  end

  // Output skid: a beat that finds the output held waits in the spare
  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg   <= 1'b0;
      spare_valid_reg <= 1'b0;
    end else begin
      if (out_free) out_valid_reg <= spare_valid_reg | beat_in;
      if (out_free) spare_valid_reg <= 1'b0;
      else if (beat_in) spare_valid_reg <= 1'b1;
    end
  end

  // Slope multiply operands hold while no RE is issued
  always @(posedge clk) begin
    if (issue) begin
      p1_coef_reg     <= entry_coef;
      p1_position_reg <= next_position;
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      p1_sos_reg       <= !symbol_started_reg;
      p1_eos_reg       <= last_in_cluster & no_more;
      p1_soc_reg       <= !emit_started_reg;
      p1_eoc_reg       <= last_in_cluster;
      p1_cluster_reg   <= entry_cluster;
      p1_noise_reg     <= entry_noise;
      p1_sc_reg        <= entry_sc + {7'd0, next_position};

      p2_slope_reg     <= p2_slope_next;
      p2_intercept_reg <= p2_intercept_next;
      p2_sos_reg       <= p1_sos_reg;
      p2_eos_reg       <= p1_eos_reg;
      p2_soc_reg       <= p1_soc_reg;
      p2_eoc_reg       <= p1_eoc_reg;
      p2_cluster_reg   <= p1_cluster_reg;
      p2_noise_reg     <= p1_noise_reg;
      p2_sc_reg        <= p1_sc_reg;

      p3_sum_reg       <= p3_sum_next;
      p3_sos_reg       <= p2_sos_reg;
      p3_eos_reg       <= p2_eos_reg;
      p3_soc_reg       <= p2_soc_reg;
      p3_eoc_reg       <= p2_eoc_reg;
      p3_cluster_reg   <= p2_cluster_reg;
      p3_noise_reg     <= p2_noise_reg;
      p3_sc_reg        <= p2_sc_reg;
    end
  end

  wire [32*PAIRS-1:0] in_h = marker_load ? {32 * PAIRS{1'b0}} : out_h_next;
  wire                in_sos = marker_load | p3_sos_reg;
  wire                in_eos = marker_load | p3_eos_reg;
  wire                in_soc = !marker_load & p3_soc_reg;
  wire                in_eoc = !marker_load & p3_eoc_reg;
  wire [         8:0] in_cluster = marker_load ? 9'd0 : p3_cluster_reg;
  wire [        31:0] in_noise = marker_load ? 32'd0 : ml_symbol ? ml_noise : p3_noise_reg;
  wire [        11:0] in_sc = marker_load ? 12'd0 : p3_sc_reg;
  wire                in_erase = !marker_load & erase;

  always @(posedge clk) begin
    if (out_free) begin
      out_h_reg       <= spare_valid_reg ? spare_h_reg : in_h;
      out_sos_reg     <= spare_valid_reg ? spare_sos_reg : in_sos;
      out_eos_reg     <= spare_valid_reg ? spare_eos_reg : in_eos;
      out_marker_reg  <= spare_valid_reg ? spare_marker_reg : marker_load;
      out_soc_reg     <= spare_valid_reg ? spare_soc_reg : in_soc;
      out_eoc_reg     <= spare_valid_reg ? spare_eoc_reg : in_eoc;
      out_cluster_reg <= spare_valid_reg ? spare_cluster_reg : in_cluster;
      out_noise_reg   <= spare_valid_reg ? spare_noise_reg : in_noise;
      out_sc_reg      <= spare_valid_reg ? spare_sc_reg : in_sc;
      out_erase_reg   <= spare_valid_reg ? spare_erase_reg : in_erase;
    end
  end

  always @(posedge clk) begin
    if (beat_in && !out_free) begin
      spare_h_reg       <= in_h;
      spare_sos_reg     <= in_sos;
      spare_eos_reg     <= in_eos;
      spare_marker_reg  <= marker_load;
      spare_soc_reg     <= in_soc;
      spare_eoc_reg     <= in_eoc;
      spare_cluster_reg <= in_cluster;
      spare_noise_reg   <= in_noise;
      spare_sc_reg      <= in_sc;
      spare_erase_reg   <= in_erase;
    end
  end

  // The symbol ends when its last beat is accepted
  assign run_done = run & out_valid_reg & eq_ffit_ready & out_eos_reg;

  assign ffit_eq_valid = out_valid_reg;
  assign ffit_eq_sos = out_sos_reg;
  assign ffit_eq_eos = out_eos_reg;
  assign ffit_eq_marker = out_marker_reg;
  assign ffit_eq_cluster = out_cluster_reg;
  assign ffit_eq_soc = out_soc_reg;
  assign ffit_eq_eoc = out_eoc_reg;
  assign ffit_eq_sc = out_sc_reg;
  assign ffit_eq_h = out_h_reg;
  assign ffit_eq_noise = out_noise_reg;
  assign ffit_eq_erase = out_erase_reg;

  // A first RE in P3, in the spare or on the link, a cycle ahead of every first-RE offer
  assign dma_first = (p3_valid_reg & p3_sos_reg) | (spare_valid_reg & spare_sos_reg & !spare_marker_reg) |
      (out_valid_reg & out_sos_reg & !out_marker_reg);

  // The gate may close only when nothing is on its way out
  assign waiting = !p1_valid_reg & !p2_valid_reg & !p3_valid_reg & !out_valid_reg & !spare_valid_reg &
      !(current_valid & next_found & end_known);
  assign reading = (ml_read_valid_reg != 3'd0);

endmodule
