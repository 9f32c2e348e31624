// ============================================================================
// mrx_ls_queue.v : deep queue in RAM with a prefetch FIFO
// ============================================================================

module mrx_ls_queue #(
    parameter integer DATA_W      = 8,
    parameter integer DEPTH       = 256,
    parameter integer ADDR_W      = 8,
    parameter integer SINGLE_PORT = 0
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              s_valid,
    output wire              s_ready,
    input  wire [DATA_W-1:0] s_data,
    output wire              m_valid,
    input  wire              m_ready,
    output wire [DATA_W-1:0] m_data,
    output reg  [  ADDR_W:0] level,
    output wire              busy
);

  // Entries wait in the RAM and the oldest few in a prefetch FIFO, so the
  // head is ready when it is asked for. An entry goes straight to the
  // prefetch FIFO while nothing older is in the RAM or in flight.
  localparam integer PREFETCH = 4;
  localparam integer READ_DELAY = 3;

  reg [ADDR_W:0] write_ptr_reg;
  reg [ADDR_W:0] read_ptr_reg;
  reg [READ_DELAY-1:0] read_pipe_reg;
  wire [2:0] prefetch_level;
  wire [DATA_W-1:0] ram_rdata;
  // The level counter bounds the prefetch FIFO, so its ready is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire prefetch_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [         2:0] reads_in_flight = {2'd0, read_pipe_reg[0]} + {2'd0, read_pipe_reg[1]} +
      {2'd0, read_pipe_reg[2]};
  wire ram_empty = (write_ptr_reg == read_ptr_reg);
  wire prefetch_room = ({1'b0, prefetch_level} + {1'b0, reads_in_flight}) < PREFETCH[3:0];
  wire push = s_valid & s_ready;
  wire direct = push & ram_empty & (read_pipe_reg == {READ_DELAY{1'b0}}) & prefetch_room;
  wire ram_write = push & !direct;

  // A push takes a single port at once, and reads use the other cycles
  wire ram_read = !ram_empty & prefetch_room & ((SINGLE_PORT == 0) | !ram_write);

  assign s_ready = (level != DEPTH[ADDR_W:0]);

  always @(posedge clk) begin
    if (!rst_n) begin
      write_ptr_reg <= {(ADDR_W + 1) {1'b0}};
      read_ptr_reg  <= {(ADDR_W + 1) {1'b0}};
      level         <= {(ADDR_W + 1) {1'b0}};
      read_pipe_reg <= {READ_DELAY{1'b0}};
    end else begin
      if (ram_write) write_ptr_reg <= write_ptr_reg + {{ADDR_W{1'b0}}, 1'b1};
      if (ram_read) read_ptr_reg <= read_ptr_reg + {{ADDR_W{1'b0}}, 1'b1};
      level         <= level + {{ADDR_W{1'b0}}, push} - {{ADDR_W{1'b0}}, m_valid & m_ready};
      read_pipe_reg <= {read_pipe_reg[READ_DELAY-2:0], ram_read};
    end
  end

  // Storage
  generate
    if (SINGLE_PORT != 0) begin : g_single
      mrx_ram_sp #(
          .DATA_W(DATA_W),
          .DEPTH (DEPTH),
          .ADDR_W(ADDR_W)
      ) u_ram (
          .clk   (clk),
          .enable(ram_write | ram_read),
          .write (ram_write),
          .addr  (ram_write ? write_ptr_reg[ADDR_W-1:0] : read_ptr_reg[ADDR_W-1:0]),
          .wdata (s_data),
          .rdata (ram_rdata)
      );
    end else begin : g_dual
      mrx_ram_1r1w #(
          .DATA_W(DATA_W),
          .DEPTH (DEPTH),
          .ADDR_W(ADDR_W)
      ) u_ram (
          .clk      (clk),
          .wr_enable(ram_write),
          .wr_addr  (write_ptr_reg[ADDR_W-1:0]),
          .wr_data  (s_data),
          .rd_enable(ram_read),
          .rd_addr  (read_ptr_reg[ADDR_W-1:0]),
          .rd_data  (ram_rdata)
      );
    end
  endgenerate

  mrx_fifo #(
      .DATA_W (DATA_W),
      .DEPTH  (PREFETCH),
      .LEVEL_W(3)
  ) u_prefetch (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(direct | read_pipe_reg[READ_DELAY-1]),
      .s_ready(prefetch_ready),
      .s_data (read_pipe_reg[READ_DELAY-1] ? ram_rdata : s_data),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (m_data),
      .level  (prefetch_level)
  );

  assign busy = (read_pipe_reg != {READ_DELAY{1'b0}}) | ram_read;

endmodule
