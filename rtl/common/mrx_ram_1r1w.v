// ============================================================================
// mrx_ram_1r1w.v : one-read one-write RAM wrapper
// ============================================================================

module mrx_ram_1r1w #(
    parameter integer DATA_W = 32,
    parameter integer DEPTH  = 256,
    parameter integer ADDR_W = $clog2(DEPTH)
) (
    input  wire              clk,
    input  wire              wr_enable,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [DATA_W-1:0] wr_data,
    input  wire              rd_enable,
    input  wire [ADDR_W-1:0] rd_addr,
    output reg  [DATA_W-1:0] rd_data
);

`ifdef MRX_SRAM_MACROS
  localparam integer USE_MACRO = (DATA_W * DEPTH > 4096) ? 1 : 0;
`else
  localparam integer USE_MACRO = 0;
`endif

  reg  [       1:0] read_pending_reg;
  wire [DATA_W-1:0] array_rdata;

  // Read tracking
  always @(posedge clk) begin
    read_pending_reg <= {read_pending_reg[0], rd_enable};
  end

  // Output register
  always @(posedge clk) begin
    if (read_pending_reg[1]) rd_data <= array_rdata;
  end

  generate
    if (USE_MACRO != 0) begin : g_macro
      mrx_ram_1r1w_macro #(
          .DATA_W(DATA_W),
          .DEPTH (DEPTH),
          .ADDR_W(ADDR_W)
      ) u_macro (
          .clk      (clk),
          .wr_enable(wr_enable),
          .wr_addr  (wr_addr),
          .wr_data  (wr_data),
          .rd_enable(rd_enable),
          .rd_addr  (rd_addr),
          .rd_data  (array_rdata)
      );
    end else begin : g_array
      reg [DATA_W-1:0] storage       [0:DEPTH-1];
      reg [DATA_W-1:0] read_reg;
      reg              wr_enable_reg;
      reg [ADDR_W-1:0] wr_addr_reg;
      reg [DATA_W-1:0] wr_data_reg;
      reg              rd_enable_reg;
      reg [ADDR_W-1:0] rd_addr_reg;

      // Input registers
      always @(posedge clk) begin
        wr_enable_reg <= wr_enable;
        rd_enable_reg <= rd_enable;
        if (wr_enable) begin
          wr_addr_reg <= wr_addr;
          wr_data_reg <= wr_data;
        end
        if (rd_enable) rd_addr_reg <= rd_addr;
      end

      // Read before write, so a same-address read returns the old word
      always @(posedge clk) begin
        if (rd_enable_reg) read_reg <= storage[rd_addr_reg];
        if (wr_enable_reg) storage[wr_addr_reg] <= wr_data_reg;
      end

      assign array_rdata = read_reg;
    end
  endgenerate

endmodule
