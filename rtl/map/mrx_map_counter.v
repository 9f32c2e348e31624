// ============================================================================
// mrx_map_counter.v : allocated RE count of a frame
// ============================================================================

module mrx_map_counter #(
    parameter integer FFT_LOG2_MAX = 12
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  start,
    input  wire                  start_bank,
    input  wire [           9:0] start_num_clusters,
    input  wire [           5:0] start_cluster_size,
    input  wire [        1023:0] cluster_both,
    output reg                   count_valid,
    output reg  [FFT_LOG2_MAX:0] count_reads
);

  // --------------------------------------------------------------------------
  // Word walk
  // --------------------------------------------------------------------------
  reg         walking_reg;
  reg         bank_reg;
  reg  [ 9:0] num_clusters_reg;
  reg  [ 5:0] cluster_size_reg;
  reg  [ 3:0] word_index_reg;
  reg  [ 3:0] last_word_reg;
  reg         word_valid_reg;
  reg  [31:0] word_reg;
  reg         sum_valid_reg;
  reg  [ 5:0] word_count_reg;
  reg         total_valid_reg;
  reg  [ 9:0] total_reg;
  reg         walk_end_reg;
  reg         word_end_reg;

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

  function [5:0] popcount;
    input [31:0] value;
    integer bit_index;
    begin
      popcount = 6'd0;
      for (bit_index = 0; bit_index < 32; bit_index = bit_index + 1)
      popcount = popcount + {5'd0, value[bit_index]};
    end
  endfunction

  wire [511:0] cluster_map = bank_reg ? cluster_both[1023:512] : cluster_both[511:0];
  wire         walk_end = (word_index_reg == last_word_reg);

  // The walk ends at the word of cluster NUM_CLUSTERS - 1
  /* verilator lint_off UNUSEDSIGNAL */
  wire [9:0] last_cluster = start_num_clusters - 10'd1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [3:0] start_last_word = last_cluster[8:5];
  wire [31:0] start_map = start_bank ? cluster_both[543:512] : cluster_both[31:0];
  wire [31:0] first_word = start_map & word_mask(start_num_clusters, 4'd0);

  always @(posedge clk) begin
    if (!rst_n) begin
      walking_reg     <= 1'b0;
      word_valid_reg  <= 1'b0;
      sum_valid_reg   <= 1'b0;
      total_valid_reg <= 1'b0;
      count_valid     <= 1'b0;
    end else begin
      if (start) walking_reg <= (start_last_word != 4'd0);
      else if (walking_reg && walk_end) walking_reg <= 1'b0;
      word_valid_reg <= start | walking_reg;
      sum_valid_reg  <= word_valid_reg;

      if (start) total_valid_reg <= 1'b0;
      else if (sum_valid_reg && word_end_reg) total_valid_reg <= 1'b1;

      if (start) count_valid <= 1'b0;
      else count_valid <= total_valid_reg;
    end
  end

  // Word 0 is loaded with the start, and the walk goes on from word 1
  always @(posedge clk) begin
    if (start) begin
      bank_reg         <= start_bank;
      num_clusters_reg <= start_num_clusters;
      cluster_size_reg <= start_cluster_size;
      last_word_reg    <= start_last_word;
      word_index_reg   <= 4'd1;
      word_reg         <= first_word;
      walk_end_reg     <= (start_last_word == 4'd0);
    end else begin
      if (walking_reg) word_index_reg <= word_index_reg + 4'd1;
      word_reg     <= cluster_map[word_index_reg*32+:32] & word_mask(num_clusters_reg, word_index_reg);
      walk_end_reg <= walk_end;
    end

    word_count_reg <= popcount(word_reg);
    word_end_reg   <= walk_end_reg;
  end

  // --------------------------------------------------------------------------
  // Sum and scale
  // --------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */
  // Allocated clusters lie inside [0, N), so the count fits in FFT_LOG2_MAX + 1 bits
  wire [15:0] reads_wide = total_reg * cluster_size_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (start) total_reg <= 10'd0;
    else if (sum_valid_reg) total_reg <= total_reg + {4'd0, word_count_reg};
    count_reads <= reads_wide[FFT_LOG2_MAX:0];
  end

endmodule
