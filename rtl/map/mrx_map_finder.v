// ============================================================================
// mrx_map_finder.v : ascending scan of the allocated clusters
// ============================================================================

module mrx_map_finder (
    input  wire          clk,
    input  wire          rst_n,
    // scan of one frame, fields taken at start
    input  wire          start,
    input  wire          start_bank,
    input  wire [   9:0] start_num_clusters,
    input  wire [   5:0] start_cluster_size,
    input  wire [  11:0] start_first_sc,
    input  wire [1023:0] cluster_both,
    // cluster starts in ascending order
    output wire          m_valid,
    input  wire          m_ready,
    output wire [  11:0] m_first_sc,
    output wire          m_tag,
    output wire [   2:0] level,
    output wire          scanning,
    output wire          final_word,
    output wire          tag,
    output wire          idle
);

  localparam integer QUEUE_DEPTH = 4;
  localparam integer LEVEL_W = 3;

  // --------------------------------------------------------------------------
  // Word scan
  // --------------------------------------------------------------------------
  reg                scanning_reg;
  reg                tag_reg;
  reg                bank_reg;
  reg  [        9:0] num_clusters_reg;
  reg  [        3:0] last_word_reg;
  reg  [        5:0] cluster_size_reg;
  reg  [       11:0] first_sc_reg;
  reg  [        3:0] word_index_reg;
  reg  [       31:0] word_reg;
  reg                found_valid_reg;
  reg  [        8:0] found_cluster_reg;

  wire [LEVEL_W-1:0] queue_level;
  /* verilator lint_off UNUSEDSIGNAL */
  // Observed by the bound checker only, hold keeps the queue from filling
  wire               queue_s_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [  LEVEL_W:0] queue_claim = {1'b0, queue_level} + {{LEVEL_W{1'b0}}, found_valid_reg};
  wire               hold = (queue_claim >= QUEUE_DEPTH[LEVEL_W:0]);

  // Clusters at or above NUM_CLUSTERS are masked when a word is loaded
  function [31:0] word_mask;
    input [9:0] clusters;
    input [3:0] word;
    reg [9:0] remaining;
    integer bit_index;
    begin
      remaining = (clusters > {1'b0, word, 5'd0}) ? clusters - {1'b0, word, 5'd0} : 10'd0;
      for (bit_index = 0; bit_index < 32; bit_index = bit_index + 1) begin
        word_mask[bit_index] = (remaining > bit_index[9:0]);
      end
    end
  endfunction

  wire [511:0] cluster_map = bank_reg ? cluster_both[1023:512] : cluster_both[511:0];
  wire [31:0] start_map = start_bank ? cluster_both[543:512] : cluster_both[31:0];
  wire [3:0] next_word_index = word_index_reg + 4'd1;
  wire [31:0] next_word = cluster_map[next_word_index*32+:32] & word_mask(
      num_clusters_reg, next_word_index
  );
  wire [31:0] first_word = start_map & word_mask(start_num_clusters, 4'd0);

  // The scan ends at the word of cluster NUM_CLUSTERS - 1
  /* verilator lint_off UNUSEDSIGNAL */
  wire [9:0] last_cluster = start_num_clusters - 10'd1;
  /* verilator lint_on UNUSEDSIGNAL */

  // Lowest set bit
  reg [4:0] lowest_bit;
  integer scan_index;
  always @(*) begin
    lowest_bit = 5'd0;
    for (scan_index = 31; scan_index >= 0; scan_index = scan_index - 1) begin
      if (word_reg[scan_index]) lowest_bit = scan_index[4:0];
    end
  end

  wire word_empty = (word_reg == 32'd0);

  always @(posedge clk) begin
    if (!rst_n) begin
      scanning_reg    <= 1'b0;
      tag_reg         <= 1'b0;
      word_index_reg  <= 4'd0;
      word_reg        <= 32'd0;
      found_valid_reg <= 1'b0;
    end else begin
      found_valid_reg <= 1'b0;
      if (start) begin
        scanning_reg   <= 1'b1;
        tag_reg        <= ~tag_reg;
        word_index_reg <= 4'd0;
        word_reg       <= first_word;
      end else if (scanning_reg && !hold) begin
        if (word_empty) begin
          if (word_index_reg == last_word_reg) begin
            scanning_reg <= 1'b0;
          end else begin
            word_index_reg <= next_word_index;
            word_reg       <= next_word;
          end
        end else begin
          found_valid_reg <= 1'b1;
          word_reg        <= word_reg & (word_reg - 32'd1);
        end
      end
    end
  end

  always @(posedge clk) begin
    found_cluster_reg <= {word_index_reg, lowest_bit};
    if (start) begin
      bank_reg         <= start_bank;
      num_clusters_reg <= start_num_clusters;
      last_word_reg    <= last_cluster[8:5];
      cluster_size_reg <= start_cluster_size;
      first_sc_reg     <= start_first_sc;
    end
  end

  // --------------------------------------------------------------------------
  // Cluster start and queue
  // --------------------------------------------------------------------------
  // Clusters lie inside [0, N), so the offset fits in 12 bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire [14:0] cluster_offset = found_cluster_reg * cluster_size_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [11:0] cluster_first_sc = first_sc_reg + cluster_offset[11:0];

  // Entries carry the scan's tag, so the end of a frame is seen at the head
  mrx_fifo #(
      .DATA_W (13),
      .DEPTH  (QUEUE_DEPTH),
      .LEVEL_W(LEVEL_W)
  ) u_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(found_valid_reg),
      .s_ready(queue_s_ready),
      .s_data ({tag_reg, cluster_first_sc}),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data ({m_tag, m_first_sc}),
      .level  (queue_level)
  );

  assign level      = queue_level;
  assign scanning   = scanning_reg | found_valid_reg;
  assign final_word = scanning_reg & (word_index_reg == last_word_reg);
  assign tag        = tag_reg;
  assign idle       = ~scanning_reg & ~found_valid_reg & ~m_valid;

endmodule
