// ============================================================================
// mrx_ctl_dma_sinr.v : mean SINR per cluster and layer
// ============================================================================

module mrx_ctl_dma_sinr #(
    parameter integer NUM_LAYER = 2
) (
    input wire clk,
    input wire rst_n,
    input wire flush,

    // RE beats of a kept record
    input wire                    beat_valid,
    input wire                    beat_soc,
    input wire                    beat_eoc,
    input wire                    beat_slot,
    input wire [             8:0] beat_cluster,
    input wire                    beat_erase,
    input wire [16*NUM_LAYER-1:0] beat_sinr,

    // One entry per cluster
    output reg          entry_valid,
    output wire [127:0] entry_data,
    output reg          entry_slot
);

  localparam integer L = NUM_LAYER;
  localparam integer LAST_LAYER = L - 1;

  // --------------------------------------------------------------------------
  // Reciprocal table, R(n) = floor(2^16 / n + 1/2)
  // --------------------------------------------------------------------------
  wire [16:0] recip_table[0:31];

  genvar n;
  generate
    for (n = 1; n <= 32; n = n + 1) begin : g_recip
      localparam integer VALUE = (131072 + n) / (2 * n);
      assign recip_table[n-1] = VALUE[16:0];
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Linear value of each SINR word
  // --------------------------------------------------------------------------
  reg            valid1_reg;
  reg            soc1_reg;
  reg            eoc1_reg;
  reg            slot1_reg;
  reg     [ 8:0] cluster1_reg;
  reg            erase1_reg;
  reg     [26:0] value1_reg   [0:L-1];
  integer        layer;

  always @(posedge clk) begin
    if (!rst_n || flush) valid1_reg <= 1'b0;
    else valid1_reg <= beat_valid;
  end

  always @(posedge clk) begin
    if (beat_valid) begin
      soc1_reg     <= beat_soc;
      eoc1_reg     <= beat_eoc;
      slot1_reg    <= beat_slot;
      cluster1_reg <= beat_cluster;
      erase1_reg   <= beat_erase;
      for (layer = 0; layer < L; layer = layer + 1) begin
        value1_reg[layer] <= {15'd0, beat_sinr[16*layer+:12]} << beat_sinr[16*layer+12+:4];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Cluster sums
  // --------------------------------------------------------------------------
  reg  [31:0] sum_reg                                              [0:L-1];
  reg  [ 5:0] count_reg;
  reg  [ 8:0] cluster_reg;
  reg         erase_reg;

  reg         valid2_reg;
  reg         slot2_reg;
  reg  [ 8:0] cluster2_reg;
  reg         erase2_reg;
  reg  [ 5:0] count2_reg;
  reg  [16:0] recip2_reg;
  reg  [31:0] sum2_reg                                             [0:L-1];

  wire [ 5:0] count_next = soc1_reg ? 6'd1 : count_reg + 6'd1;
  wire [ 8:0] cluster_next = soc1_reg ? cluster1_reg : cluster_reg;
  wire        erase_next = soc1_reg ? erase1_reg : erase_reg;
  reg  [31:0] sum_next                                             [0:L-1];

  always @(*) begin
    for (layer = 0; layer < L; layer = layer + 1) begin
      sum_next[layer] = (soc1_reg ? 32'd0 : sum_reg[layer]) + {5'd0, value1_reg[layer]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) valid2_reg <= 1'b0;
    else valid2_reg <= valid1_reg & eoc1_reg;
  end

  always @(posedge clk) begin
    if (valid1_reg) begin
      count_reg   <= count_next;
      cluster_reg <= cluster_next;
      erase_reg   <= erase_next;
      for (layer = 0; layer < L; layer = layer + 1) sum_reg[layer] <= sum_next[layer];
    end
    if (valid1_reg && eoc1_reg) begin
      slot2_reg    <= slot1_reg;
      cluster2_reg <= cluster_next;
      erase2_reg   <= erase_next;
      count2_reg   <= count_next;
      recip2_reg   <= recip_table[count_next[4:0]-5'd1];
      for (layer = 0; layer < L; layer = layer + 1) sum2_reg[layer] <= sum_next[layer];
    end
  end

  // --------------------------------------------------------------------------
  // Mean, S * R(n) rounded, as two 16x17 products
  // --------------------------------------------------------------------------
  reg        valid3_reg;
  reg        slot3_reg;
  reg [ 8:0] cluster3_reg;
  reg        erase3_reg;
  reg [ 5:0] count3_reg;
  reg [32:0] high3_reg    [0:L-1];
  reg [32:0] low3_reg     [0:L-1];

  reg        valid4_reg;
  reg        slot4_reg;
  reg [ 8:0] cluster4_reg;
  reg        erase4_reg;
  reg [ 5:0] count4_reg;
  reg [32:0] high4_reg    [0:L-1];
  reg [16:0] carry4_reg   [0:L-1];

  reg [27:0] mean5_reg    [0:L-1];
  reg [ 8:0] cluster5_reg;
  reg        erase5_reg;
  reg [ 5:0] count5_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      valid3_reg  <= 1'b0;
      valid4_reg  <= 1'b0;
      entry_valid <= 1'b0;
    end else begin
      valid3_reg  <= valid2_reg;
      valid4_reg  <= valid3_reg;
      entry_valid <= valid4_reg;
    end
  end

  reg [32:0] rounded[0:L-1];

  always @(*) begin
    for (layer = 0; layer < L; layer = layer + 1)
    rounded[layer] = low3_reg[layer] + 33'h0_0000_8000;
  end

  // Products
  always @(posedge clk) begin
    if (valid2_reg) begin
      slot3_reg    <= slot2_reg;
      cluster3_reg <= cluster2_reg;
      erase3_reg   <= erase2_reg;
      count3_reg   <= count2_reg;
      for (layer = 0; layer < L; layer = layer + 1) begin
        high3_reg[layer] <= sum2_reg[layer][31:16] * recip2_reg;
        low3_reg[layer]  <= sum2_reg[layer][15:0] * recip2_reg;
      end
    end
  end

  // Rounding of the low product
  always @(posedge clk) begin
    if (valid3_reg) begin
      slot4_reg    <= slot3_reg;
      cluster4_reg <= cluster3_reg;
      erase4_reg   <= erase3_reg;
      count4_reg   <= count3_reg;
      for (layer = 0; layer < L; layer = layer + 1) begin
        high4_reg[layer]  <= high3_reg[layer];
        carry4_reg[layer] <= rounded[layer][32:16];
      end
    end
  end

  // Sum of both parts
  always @(posedge clk) begin
    if (valid4_reg) begin
      entry_slot   <= slot4_reg;
      cluster5_reg <= cluster4_reg;
      erase5_reg   <= erase4_reg;
      count5_reg   <= count4_reg;
      for (layer = 0; layer < L; layer = layer + 1) begin
        mean5_reg[layer] <= high4_reg[layer][27:0] + {11'd0, carry4_reg[layer]};
      end
    end
  end

  // --------------------------------------------------------------------------
  // Entry
  // --------------------------------------------------------------------------
  wire [31:0] mean1_word;

  generate
    if (L > 1) begin : g_two_layers
      assign mean1_word = {4'd0, mean5_reg[LAST_LAYER]};
    end else begin : g_one_layer
      assign mean1_word = 32'd0;
    end
  endgenerate

  assign entry_data = {
    32'd0, mean1_word, 4'd0, mean5_reg[0], 2'd0, count5_reg, 7'd0, erase5_reg, 7'd0, cluster5_reg
  };

endmodule
