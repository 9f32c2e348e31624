// ============================================================================
// mrx_ram_sp.v : single-port RAM wrapper
// ============================================================================

module mrx_ram_sp #(
    parameter integer DATA_W    = 32,
    parameter integer DEPTH     = 256,
    parameter integer ADDR_W    = $clog2(DEPTH),
    parameter integer INPUT_REG = 0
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

  localparam integer READ_STAGES = (INPUT_REG != 0) ? 2 : 1;

  reg  [READ_STAGES-1:0] read_pending_reg;
  wire [     DATA_W-1:0] array_rdata;

  // Read tracking
  generate
    if (READ_STAGES > 1) begin : g_pending_shift
      always @(posedge clk) begin
        read_pending_reg <= {read_pending_reg[READ_STAGES-2:0], enable & ~write};
      end
    end else begin : g_pending_one
      always @(posedge clk) begin
        read_pending_reg <= enable & ~write;
      end
    end
  endgenerate

  // Output register
  always @(posedge clk) begin
    if (read_pending_reg[READ_STAGES-1]) rdata <= array_rdata;
  end

  generate
    if (USE_MACRO != 0) begin : g_macro
      mrx_ram_sp_macro #(
          .DATA_W   (DATA_W),
          .DEPTH    (DEPTH),
          .ADDR_W   (ADDR_W),
          .INPUT_REG(INPUT_REG)
      ) u_macro (
          .clk   (clk),
          .enable(enable),
          .write (write),
          .addr  (addr),
          .wdata (wdata),
          .rdata (array_rdata)
      );
    end else begin : g_array
      reg  [DATA_W-1:0] storage      [0:DEPTH-1];
      reg  [DATA_W-1:0] read_reg;
      wire              array_enable;
      wire              array_write;
      wire [ADDR_W-1:0] array_addr;
      wire [DATA_W-1:0] array_wdata;

      // Input registers
      if (INPUT_REG != 0) begin : g_input_reg
        reg              enable_reg;
        reg              write_reg;
        reg [ADDR_W-1:0] addr_reg;
        reg [DATA_W-1:0] wdata_reg;

        always @(posedge clk) begin
          enable_reg <= enable;
          if (enable) begin
            write_reg <= write;
            addr_reg  <= addr;
            wdata_reg <= wdata;
          end
        end

        assign array_enable = enable_reg;
        assign array_write  = write_reg;
        assign array_addr   = addr_reg;
        assign array_wdata  = wdata_reg;
      end else begin : g_input_direct
        assign array_enable = enable;
        assign array_write  = write;
        assign array_addr   = addr;
        assign array_wdata  = wdata;
      end

      always @(posedge clk) begin
        if (array_enable) begin
          if (array_write) storage[array_addr] <= array_wdata;
          else read_reg <= storage[array_addr];
        end
      end

      assign array_rdata = read_reg;
    end
  endgenerate

endmodule
