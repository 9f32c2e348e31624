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

  reg  [PTR_W:0] write_ptr_reg;
  reg  [PTR_W:0] read_ptr_reg;
  reg            filled_reg;

  wire [PTR_W:0] used = write_ptr_reg - read_ptr_reg;
  wire           full = (used == DEPTH[PTR_W:0]);
  wire           push = s_valid & ~full;
  wire           pop = filled_reg & m_ready;

  wire [PTR_W:0] write_ptr_next = write_ptr_reg + {{PTR_W{1'b0}}, push};
  wire [PTR_W:0] read_ptr_next = read_ptr_reg + {{PTR_W{1'b0}}, pop};

  // Pointers and fill
  // m_valid leaves from a flop, so users may put it into a clock-gate enable.
  always @(posedge clk) begin
    if (!rst_n) begin
      write_ptr_reg <= {(PTR_W + 1) {1'b0}};
      read_ptr_reg  <= {(PTR_W + 1) {1'b0}};
      filled_reg    <= 1'b0;
    end else begin
      write_ptr_reg <= write_ptr_next;
      read_ptr_reg  <= read_ptr_next;
      filled_reg    <= (write_ptr_next != read_ptr_next);
    end
  end

  // Storage
  reg [DATA_W-1:0] storage[0:DEPTH-1];

  always @(posedge clk) begin
    if (push) storage[write_ptr_reg[PTR_W-1:0]] <= s_data;
  end

  assign s_ready = ~full;
  assign m_valid = filled_reg;
  assign m_data  = storage[read_ptr_reg[PTR_W-1:0]];
  assign level   = used;

endmodule
