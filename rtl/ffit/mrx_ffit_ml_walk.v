// ============================================================================
// mrx_ffit_ml_walk.v : allocated cluster walk of one ML frame
// ============================================================================

module mrx_ffit_ml_walk (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         restart,
    input  wire         bank,
    input  wire [ 11:0] first_sc,
    input  wire [  5:0] cluster_size,
    input  wire [  9:0] num_clusters,
    input  wire [1023:0] allocation,
    input  wire         pop,
    output wire         head_valid,
    output wire [ 11:0] head_base
);

  localparam integer DEPTH = 4;

  // --------------------------------------------------------------------------
  // Search, 32 clusters per cycle
  // --------------------------------------------------------------------------
  reg         active_reg;
  reg  [ 9:0] position_reg;
  reg         bank_reg;
  reg  [11:0] first_sc_reg;
  reg  [ 5:0] cluster_size_reg;
  reg  [ 9:0] num_clusters_reg;
  reg         found_valid_reg;
  reg  [ 8:0] found_reg;
  reg  [ 2:0] count_reg;

  wire [31:0] word = allocation[{bank_reg, position_reg[8:5], 5'd0}+:32];
  reg  [31:0] candidates;
  reg  [ 4:0] first_set;
  reg         any_set;
  integer     bit_index;

  always @(*) begin
    for (bit_index = 0; bit_index < 32; bit_index = bit_index + 1) begin
      candidates[bit_index] = word[bit_index] && (bit_index >= position_reg[4:0]) &&
          ({position_reg[9:5], bit_index[4:0]} < num_clusters_reg);
    end
    any_set   = |candidates;
    first_set = 5'd0;
    for (bit_index = 31; bit_index >= 0; bit_index = bit_index - 1)
      if (candidates[bit_index]) first_set = bit_index[4:0];
  end

  // One entry may be in flight between the search and the queue
  wire       space = ({1'b0, count_reg} + {3'd0, found_valid_reg}) < DEPTH[3:0];
  wire       step = active_reg & space;
  wire [9:0] found_index = {position_reg[9:5], first_set};
  wire [9:0] next_word = {position_reg[9:5] + 5'd1, 5'd0};

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg      <= 1'b0;
      position_reg    <= 10'd0;
      found_valid_reg <= 1'b0;
    end else if (restart) begin
      active_reg      <= 1'b1;
      position_reg    <= 10'd0;
      found_valid_reg <= 1'b0;
    end else begin
      found_valid_reg <= step & any_set;
      if (step) begin
        if (any_set) begin
          position_reg <= found_index + 10'd1;
          if (found_index + 10'd1 >= num_clusters_reg) active_reg <= 1'b0;
        end else begin
          position_reg <= next_word;
          if (next_word >= num_clusters_reg) active_reg <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (restart) begin
      bank_reg         <= bank;
      first_sc_reg     <= first_sc;
      cluster_size_reg <= cluster_size;
      num_clusters_reg <= num_clusters;
    end
    if (step & any_set) found_reg <= found_index[8:0];
  end

  // --------------------------------------------------------------------------
  // Queue of cluster bases
  // --------------------------------------------------------------------------
  reg  [11:0] queue_reg[0:DEPTH-1];
  reg  [ 1:0] write_reg;
  reg  [ 1:0] read_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  // Bases stay below 4096, the top bits are zero
  wire [14:0] base_full = {3'd0, first_sc_reg} + found_reg * cluster_size_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (!rst_n || restart) begin
      write_reg <= 2'd0;
      read_reg  <= 2'd0;
      count_reg <= 3'd0;
    end else begin
      if (found_valid_reg) write_reg <= write_reg + 2'd1;
      if (pop && head_valid) read_reg <= read_reg + 2'd1;
      count_reg <= count_reg + {2'd0, found_valid_reg} - {2'd0, pop & head_valid};
    end
  end

  always @(posedge clk) begin
    if (found_valid_reg) queue_reg[write_reg] <= base_full[11:0];
  end

  assign head_valid = (count_reg != 3'd0);
  assign head_base  = queue_reg[read_reg];

endmodule
