// ============================================================================
// mrx_ram_sp.v : single-port RAM wrapper, two-cycle read
// ============================================================================

module mrx_ram_sp #(
    parameter integer DATA_W = 32,
    parameter integer DEPTH  = 256,
    parameter integer ADDR_W = $clog2(DEPTH)
) (
    input  wire              clk,
    input  wire              enable,
    input  wire              write,
    input  wire [ADDR_W-1:0] addr,
    input  wire [DATA_W-1:0] wdata,
    output reg  [DATA_W-1:0] rdata
);

`ifdef MRX_SRAM_MACROS
  localparam integer USE_MACRO = (DATA_W * DEPTH > 4096) ? 1 : 0;
`else
  localparam integer USE_MACRO = 0;
`endif

  reg               read_pending_reg;
  wire [DATA_W-1:0] array_rdata;

  always @(posedge clk) begin
    read_pending_reg <= enable & ~write;
  end

  // Output register
  always @(posedge clk) begin
    if (read_pending_reg) rdata <= array_rdata;
  end

  generate
    if (USE_MACRO != 0) begin : g_macro
      mrx_ram_sp_macro #(
          .DATA_W(DATA_W),
          .DEPTH (DEPTH),
          .ADDR_W(ADDR_W)
      ) u_macro (
          .clk   (clk),
          .enable(enable),
          .write (write),
          .addr  (addr),
          .wdata (wdata),
          .rdata (array_rdata)
      );
    end else begin : g_array
      reg [DATA_W-1:0] storage  [0:DEPTH-1];
      reg [DATA_W-1:0] read_reg;

      always @(posedge clk) begin
        if (enable) begin
          if (write) storage[addr] <= wdata;
          else read_reg <= storage[addr];
        end
      end

      assign array_rdata = read_reg;
    end
  endgenerate

endmodule
