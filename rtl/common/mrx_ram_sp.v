// ============================================================================
// mrx_ram_sp.v : single-port RAM wrapper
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

  reg  [       1:0] read_pending_reg;
  wire [DATA_W-1:0] array_rdata;

  // Read tracking
  always @(posedge clk) begin
    read_pending_reg <= {read_pending_reg[0], enable & ~write};
  end

  // Output register
  always @(posedge clk) begin
    if (read_pending_reg[1]) rdata <= array_rdata;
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
      reg [DATA_W-1:0] storage    [0:DEPTH-1];
      reg [DATA_W-1:0] read_reg;
      reg              enable_reg;
      reg              write_reg;
      reg [ADDR_W-1:0] addr_reg;
      reg [DATA_W-1:0] wdata_reg;

      // Input registers
      always @(posedge clk) begin
        enable_reg <= enable;
        if (enable) begin
          write_reg <= write;
          addr_reg  <= addr;
          wdata_reg <= wdata;
        end
      end

      // Array port
      always @(posedge clk) begin
        if (enable_reg) begin
          if (write_reg) storage[addr_reg] <= wdata_reg;
          else read_reg <= storage[addr_reg];
        end
      end

      assign array_rdata = read_reg;
    end
  endgenerate

endmodule
