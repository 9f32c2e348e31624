// ============================================================================
// mrx_fifo.v : synchronous first-word fall-through FIFO
// ============================================================================

module mrx_fifo #(
    parameter integer DATA_W  = 32,
    parameter integer DEPTH   = 16,
    parameter integer LEVEL_W = $clog2(DEPTH + 1)
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               s_valid,
    output wire               s_ready,
    input  wire [ DATA_W-1:0] s_data,
    output wire               m_valid,
    input  wire               m_ready,
    output wire [ DATA_W-1:0] m_data,
    output wire [LEVEL_W-1:0] level
);

  localparam integer PTR_W = $clog2(DEPTH);

  reg  [DATA_W-1:0] storage                             [0:DEPTH-1];
  reg  [   PTR_W:0] write_ptr_reg;
  reg  [   PTR_W:0] read_ptr_reg;

  wire [   PTR_W:0] used = write_ptr_reg - read_ptr_reg;
  wire              full = (used == DEPTH[PTR_W:0]);
  wire              push = s_valid & ~full;
  wire              pop = m_valid & m_ready;

  // Pointers
  always @(posedge clk) begin
    if (!rst_n) begin
      write_ptr_reg <= {(PTR_W + 1) {1'b0}};
      read_ptr_reg  <= {(PTR_W + 1) {1'b0}};
    end else begin
      if (push) write_ptr_reg <= write_ptr_reg + 1'b1;
      if (pop) read_ptr_reg <= read_ptr_reg + 1'b1;
    end
  end

  // Storage
  always @(posedge clk) begin
    if (push) storage[write_ptr_reg[PTR_W-1:0]] <= s_data;
  end

  assign s_ready = ~full;
  assign m_valid = (used != {(PTR_W + 1) {1'b0}});
  assign m_data  = storage[read_ptr_reg[PTR_W-1:0]];
  assign level   = used;

endmodule
