// ============================================================================
// mrx_ffit_coef.v : stream reads and per-cluster line coefficients
// ============================================================================

`include "mrx_defs.vh"

module mrx_ffit_coef #(
    parameter integer NUM_ANT      = 4,
    parameter integer NUM_LAYER    = 2,
    parameter integer FFT_LOG2_MAX = 12
) (
    input  wire                             clk,
    input  wire                             rst_n,
    // symbol
    input  wire                             run,
    input  wire                             drain_done,
    input  wire [                      3:0] info_streams,
    input  wire                             info_slot,
    input  wire [                      9:0] slot_done,
    input  wire [                      9:0] noise_done,
    input  wire                             slot_final,
    input  wire [                   1023:0] weights,
    input  wire [                     11:0] first_sc,
    input  wire [                      5:0] cluster_size,
    input  wire                             mask_invalid,
    // stream buffer
    output wire                             ffit_tfit_rd_en,
    output wire                             ffit_tfit_rd_slot,
    output wire [         FFT_LOG2_MAX-2:0] ffit_tfit_rd_addr,
    input  wire [           32*NUM_ANT-1:0] tfit_ffit_rd_data,
    output wire                             ffit_tfit_crd_en,
    output wire                             ffit_tfit_crd_slot,
    output wire [         FFT_LOG2_MAX-4:0] ffit_tfit_crd_addr,
    input  wire [                     40:0] tfit_ffit_crd_data,
    output reg                              ffit_tfit_free,
    // oldest coefficient entry
    input  wire                             buffer_pop,
    output wire                             entry_valid,
    output wire [128*NUM_ANT*NUM_LAYER-1:0] entry_coef,
    output wire [                      8:0] entry_cluster,
    output wire [                     31:0] entry_noise,
    output wire [         FFT_LOG2_MAX-4:0] entry_ordinal,
    output wire [                     11:0] entry_sc,
    output wire                             coef_write,
    output wire                             released,
    output wire [                      9:0] released_count,
    output reg  [                     31:0] erased_count,
    output wire                             blocked
);

  localparam integer PAIRS = NUM_ANT * NUM_LAYER;
  localparam integer CLUSTER_W = FFT_LOG2_MAX - 3;
  localparam integer COUNT_W = CLUSTER_W + 1;
  localparam integer BASE_W = FFT_LOG2_MAX - 1;
  localparam integer READ_LATENCY = 3;
  localparam integer VALUE_STAGE = READ_LATENCY;
  localparam integer SUM_STAGE = READ_LATENCY + 3;

  // --------------------------------------------------------------------------
  // Cluster coefficients
  // --------------------------------------------------------------------------
  localparam [1:0] COEF_WAIT = 2'd0, COEF_READ = 2'd1, COEF_DRAIN = 2'd2, COEF_END = 2'd3;

  reg  [        1:0] coef_state_reg;
  reg  [COUNT_W-1:0] coef_ordinal_reg;
  reg  [ BASE_W-1:0] coef_base_reg;
  reg  [        3:0] coef_step_reg;
  reg  [        3:0] coef_drain_reg;
  wire [        3:0] coef_steps = (info_streams != 4'd0) ? info_streams : 4'd1;
  wire               coef_running = run;
  wire               buffer_space;

  // The count is one bit wider than the cluster index so it can reach a full cluster count
  wire [       10:0] ordinal_wide = {{(11 - COUNT_W) {1'b0}}, coef_ordinal_reg};
  wire               cluster_ready = (ordinal_wide < {1'b0, slot_done});
  wire               noise_ready = (ordinal_wide < {1'b0, noise_done});

  always @(posedge clk) begin
    if (!rst_n) begin
      coef_state_reg   <= COEF_WAIT;
      coef_ordinal_reg <= {COUNT_W{1'b0}};
      coef_base_reg    <= {BASE_W{1'b0}};
      coef_step_reg    <= 4'd0;
      coef_drain_reg   <= 4'd0;
      ffit_tfit_free   <= 1'b0;
    end else begin
      ffit_tfit_free <= 1'b0;
      if (!coef_running) begin
        coef_state_reg   <= COEF_WAIT;
        coef_ordinal_reg <= {COUNT_W{1'b0}};
        coef_base_reg    <= {BASE_W{1'b0}};
        if (drain_done) ffit_tfit_free <= 1'b1;
      end else begin
        case (coef_state_reg)
          COEF_WAIT: begin
            if (cluster_ready && buffer_space) begin
              coef_state_reg <= COEF_READ;
              coef_step_reg  <= 4'd0;
            end else if (!cluster_ready && slot_final) begin
              coef_state_reg <= COEF_END;
              ffit_tfit_free <= 1'b1;
            end
          end
          COEF_READ: begin
            coef_step_reg <= coef_step_reg + 4'd1;
            if (coef_step_reg == coef_steps - 4'd1) begin
              coef_state_reg <= COEF_DRAIN;
              coef_drain_reg <= 4'd0;
            end
          end
          COEF_DRAIN: begin
            coef_drain_reg <= coef_drain_reg + 4'd1;
            if (coef_write) begin
              coef_state_reg   <= COEF_WAIT;
              coef_ordinal_reg <= coef_ordinal_reg + 1'b1;
              coef_base_reg    <= coef_base_reg + {{(BASE_W - 4) {1'b0}}, info_streams};
            end
          end
          default: ;
        endcase
      end
    end
  end

  wire coef_reading = coef_running & (coef_state_reg == COEF_READ);

  // Read enables leave from flops, so they can open the gate of mrx_tfit.
  // Each is set from the state's next value and equals the decode of
  // coef_reading a cycle later. info_streams changes only while run is low.
  wire read_enter = coef_running & (coef_state_reg == COEF_WAIT) & cluster_ready & buffer_space;
  wire read_stay = coef_reading & (coef_step_reg != coef_steps - 4'd1);
  reg  stream_read_reg;
  reg  cluster_read_reg;

  // Cluster word read
  // mrx_tfit counts a cluster once its streams are written, and its cluster
  // word follows within the lag of noise_done. The word is read with the
  // first stream when the lag has passed, and otherwise as soon as it has.
  reg  noise_wait_reg;
  wire noise_need = coef_running & (read_enter | noise_wait_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      stream_read_reg  <= 1'b0;
      cluster_read_reg <= 1'b0;
      noise_wait_reg   <= 1'b0;
    end else begin
      stream_read_reg  <= (read_enter | read_stay) & (info_streams != 4'd0);
      cluster_read_reg <= noise_need & noise_ready;
      noise_wait_reg   <= noise_need & !noise_ready;
    end
  end

  // Cluster count of a slot already handed back
  assign released           = coef_running & (coef_state_reg == COEF_END);
  assign released_count     = ordinal_wide[9:0];

  assign ffit_tfit_rd_en    = stream_read_reg;
  assign ffit_tfit_rd_slot  = info_slot;
  assign ffit_tfit_rd_addr  = coef_base_reg + {{(BASE_W - 4) {1'b0}}, coef_step_reg};
  assign ffit_tfit_crd_en   = cluster_read_reg;
  assign ffit_tfit_crd_slot = info_slot;
  assign ffit_tfit_crd_addr = coef_ordinal_reg[CLUSTER_W-1:0];

  // Read tags: valid, first, last, stream
  reg [6:0] read_tag_reg[1:SUM_STAGE];
  wire [6:0] read_tag_now = {
    coef_reading,
    coef_step_reg == 4'd0,
    coef_step_reg == coef_steps - 4'd1,
    coef_step_reg < info_streams,
    coef_step_reg[2:0]
  };
  integer stage;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (stage = 1; stage <= SUM_STAGE; stage = stage + 1) read_tag_reg[stage] <= 7'd0;
    end else begin
      read_tag_reg[1] <= read_tag_now;
      for (stage = 2; stage <= SUM_STAGE; stage = stage + 1) read_tag_reg[stage] <= read_tag_reg[stage-1];
    end
  end

  // Cluster word tags, bit k-1 is the read of k cycles ago and the data
  // arrive with bit VALUE_STAGE-1
  reg [VALUE_STAGE:0] word_tag_reg;

  always @(posedge clk) begin
    if (!rst_n) word_tag_reg <= {(VALUE_STAGE + 1) {1'b0}};
    else word_tag_reg <= {word_tag_reg[VALUE_STAGE-1:0], cluster_read_reg};
  end

  reg [40:0] cluster_word_reg;
  always @(posedge clk) begin
    if (word_tag_reg[VALUE_STAGE-1]) cluster_word_reg <= tfit_ffit_crd_data;
  end

  // Products of every antenna and layer, valid with read_tag_reg[SUM_STAGE]
  wire [2:0] data_stream = read_tag_reg[VALUE_STAGE][2:0];
  wire signed [47:0] prod_a_i[0:PAIRS-1];
  wire signed [47:0] prod_a_q[0:PAIRS-1];
  wire signed [47:0] prod_b_i[0:PAIRS-1];
  wire signed [47:0] prod_b_q[0:PAIRS-1];
  reg signed [50:0] sum_a_i_reg[0:PAIRS-1];
  reg signed [50:0] sum_a_q_reg[0:PAIRS-1];
  reg signed [50:0] sum_b_i_reg[0:PAIRS-1];
  reg signed [50:0] sum_b_q_reg[0:PAIRS-1];

  genvar pair;
  generate
    for (pair = 0; pair < PAIRS; pair = pair + 1) begin : g_pair
      localparam integer ANT = pair / NUM_LAYER;
      localparam integer LAYER = pair % NUM_LAYER;
      wire [31:0] value = tfit_ffit_rd_data[ANT*32+:32];
      reg signed [15:0] value_i;
      reg signed [15:0] value_q;
      reg [31:0] weight_a;
      reg [31:0] weight_b;

      // Operands hold between stream reads
      always @(posedge clk) begin
        if (read_tag_reg[VALUE_STAGE][6]) begin
          value_i  <= read_tag_reg[VALUE_STAGE][3] ? value[15:0] : 16'sd0;
          value_q  <= read_tag_reg[VALUE_STAGE][3] ? value[31:16] : 16'sd0;
          weight_a <= weights[(LAYER*16+data_stream*2)*32+:32];
          weight_b <= weights[(LAYER*16+data_stream*2+1)*32+:32];
        end
      end

      mrx_mul_split #(
          .A_W(32),
          .B_W(16)
      ) u_mul_a_i (
          .clk    (clk),
          .enable (read_tag_reg[VALUE_STAGE+1][6] | read_tag_reg[VALUE_STAGE+2][6]),
          .a      (weight_a),
          .b      (value_i),
          .product(prod_a_i[pair])
      );

      mrx_mul_split #(
          .A_W(32),
          .B_W(16)
      ) u_mul_a_q (
          .clk    (clk),
          .enable (read_tag_reg[VALUE_STAGE+1][6] | read_tag_reg[VALUE_STAGE+2][6]),
          .a      (weight_a),
          .b      (value_q),
          .product(prod_a_q[pair])
      );

      mrx_mul_split #(
          .A_W(32),
          .B_W(16)
      ) u_mul_b_i (
          .clk    (clk),
          .enable (read_tag_reg[VALUE_STAGE+1][6] | read_tag_reg[VALUE_STAGE+2][6]),
          .a      (weight_b),
          .b      (value_i),
          .product(prod_b_i[pair])
      );

      mrx_mul_split #(
          .A_W(32),
          .B_W(16)
      ) u_mul_b_q (
          .clk    (clk),
          .enable (read_tag_reg[VALUE_STAGE+1][6] | read_tag_reg[VALUE_STAGE+2][6]),
          .a      (weight_b),
          .b      (value_q),
          .product(prod_b_q[pair])
      );

      // Sums restart at the first stream of a cluster
      always @(posedge clk) begin
        if (read_tag_reg[SUM_STAGE][6]) begin
          if (read_tag_reg[SUM_STAGE][5]) begin
            sum_a_i_reg[pair] <= {{3{prod_a_i[pair][47]}}, prod_a_i[pair]};
            sum_a_q_reg[pair] <= {{3{prod_a_q[pair][47]}}, prod_a_q[pair]};
            sum_b_i_reg[pair] <= {{3{prod_b_i[pair][47]}}, prod_b_i[pair]};
            sum_b_q_reg[pair] <= {{3{prod_b_q[pair][47]}}, prod_b_q[pair]};
          end else begin
            sum_a_i_reg[pair] <= sum_a_i_reg[pair] + {{3{prod_a_i[pair][47]}}, prod_a_i[pair]};
            sum_a_q_reg[pair] <= sum_a_q_reg[pair] + {{3{prod_a_q[pair][47]}}, prod_a_q[pair]};
            sum_b_i_reg[pair] <= sum_b_i_reg[pair] + {{3{prod_b_i[pair][47]}}, prod_b_i[pair]};
            sum_b_q_reg[pair] <= sum_b_q_reg[pair] + {{3{prod_b_q[pair][47]}}, prod_b_q[pair]};
          end
        end
      end
    end
  endgenerate

  // Sums complete the cycle after the last stream leaves read_tag_reg[SUM_STAGE]
  // The cluster is written once its sums and its cluster word are both in.
  // The sum registers hold until then, because no stream of the next
  // cluster is read before the write.
  reg sums_ready_reg;
  reg sums_held_reg;
  reg word_held_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      sums_ready_reg <= 1'b0;
      sums_held_reg  <= 1'b0;
      word_held_reg  <= 1'b0;
    end else if (!run) begin
      sums_ready_reg <= 1'b0;
      sums_held_reg  <= 1'b0;
      word_held_reg  <= 1'b0;
    end else begin
      sums_ready_reg <= read_tag_reg[SUM_STAGE][6] & read_tag_reg[SUM_STAGE][4];
      sums_held_reg  <= (sums_held_reg | sums_ready_reg) & !coef_write;
      word_held_reg  <= (word_held_reg | word_tag_reg[VALUE_STAGE]) & !coef_write;
    end
  end

  assign coef_write = (coef_state_reg == COEF_DRAIN) & (sums_ready_reg | sums_held_reg) & word_held_reg;

  function automatic signed [31:0] round_coefficient(input signed [50:0] sum);
    reg signed [51:0] rounded;
    begin
      rounded = ($signed({sum[50], sum}) + 52'sd32768) >>> 16;
      if (rounded > 52'sh0_0000_7fff_ffff) round_coefficient = 32'sh7fffffff;
      else if (rounded < -52'sh0_0000_8000_0000) round_coefficient = 32'sh80000000;
      else round_coefficient = rounded[31:0];
    end
  endfunction

  // --------------------------------------------------------------------------
  // Coefficient buffer, two clusters
  // --------------------------------------------------------------------------
  localparam integer COEF_W = 128 * PAIRS;

  reg     [   COEF_W-1:0] buffer_coef_reg   [0:1];
  reg     [          8:0] buffer_cluster_reg[0:1];
  reg     [         31:0] buffer_noise_reg  [0:1];
  reg     [CLUSTER_W-1:0] buffer_ordinal_reg[0:1];
  reg     [         11:0] buffer_sc_reg     [0:1];
  reg     [          1:0] buffer_valid_reg;
  reg                     buffer_write_reg;
  reg                     buffer_read_reg;
  reg     [   COEF_W-1:0] coef_now;
  integer                 item;

  always @(*) begin
    for (item = 0; item < PAIRS; item = item + 1) begin
      coef_now[item*128+:32]    = round_coefficient(sum_a_i_reg[item]);
      coef_now[item*128+32+:32] = round_coefficient(sum_a_q_reg[item]);
      coef_now[item*128+64+:32] = round_coefficient(sum_b_i_reg[item]);
      coef_now[item*128+96+:32] = round_coefficient(sum_b_q_reg[item]);
    end
  end

  // First subcarrier of the cluster, ready with word_held_reg
  reg [11:0] cluster_sc_reg;
  always @(posedge clk) begin
    if (word_tag_reg[VALUE_STAGE])
      cluster_sc_reg <= first_sc + cluster_word_reg[40:32] * {6'd0, cluster_size};
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      buffer_valid_reg <= 2'b00;
      buffer_write_reg <= 1'b0;
      buffer_read_reg <= 1'b0;
      erased_count <= 32'd0;
    end else begin
      if (!run) begin
        buffer_valid_reg <= 2'b00;
        buffer_write_reg <= 1'b0;
        buffer_read_reg  <= 1'b0;
      end else begin
        if (coef_write) begin
          buffer_valid_reg[buffer_write_reg] <= 1'b1;
          buffer_write_reg <= ~buffer_write_reg;
          if (mask_invalid) erased_count <= erased_count + 32'd1;
        end
        if (buffer_pop) begin
          buffer_valid_reg[buffer_read_reg] <= 1'b0;
          buffer_read_reg <= ~buffer_read_reg;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (coef_write) begin
      buffer_coef_reg[buffer_write_reg]    <= coef_now;
      buffer_cluster_reg[buffer_write_reg] <= cluster_word_reg[40:32];
      buffer_noise_reg[buffer_write_reg]   <= cluster_word_reg[31:0];
      buffer_ordinal_reg[buffer_write_reg] <= coef_ordinal_reg[CLUSTER_W-1:0];
      buffer_sc_reg[buffer_write_reg]      <= cluster_sc_reg;
    end
  end

  assign buffer_space = !buffer_valid_reg[buffer_write_reg];

  // An empty buffer offers the cluster in the cycle its sums complete. A pop
  // in that cycle clears the entry being written, because the read and write
  // places are the same when the buffer is empty.
  wire entry_direct = !buffer_valid_reg[buffer_read_reg] & coef_write;

  assign entry_valid   = buffer_valid_reg[buffer_read_reg] | coef_write;
  assign entry_coef    = entry_direct ? coef_now : buffer_coef_reg[buffer_read_reg];
  assign entry_cluster = entry_direct ? cluster_word_reg[40:32] : buffer_cluster_reg[buffer_read_reg];
  assign entry_noise   = entry_direct ? cluster_word_reg[31:0] : buffer_noise_reg[buffer_read_reg];
  assign entry_ordinal = entry_direct ? coef_ordinal_reg[CLUSTER_W-1:0] : buffer_ordinal_reg[buffer_read_reg];
  assign entry_sc      = entry_direct ? cluster_sc_reg : buffer_sc_reg[buffer_read_reg];

  // Nothing can move until mrx_tfit writes a cluster or the entries drain
  reg     reads_in_flight;
  integer flight;

  always @(*) begin
    reads_in_flight = sums_ready_reg | (word_tag_reg != {(VALUE_STAGE + 1) {1'b0}});
    for (flight = 1; flight <= SUM_STAGE; flight = flight + 1)
      reads_in_flight = reads_in_flight | read_tag_reg[flight][6];
  end

  assign blocked = !reads_in_flight & ((coef_state_reg == COEF_END) |
      ((coef_state_reg == COEF_WAIT) & !(cluster_ready & buffer_space) &
       (cluster_ready | !slot_final)));

endmodule
