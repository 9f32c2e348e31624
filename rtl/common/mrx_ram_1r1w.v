// ============================================================================
// mrx_ram_1r1w.v : one-read one-write RAM wrapper
// ============================================================================

module mrx_ram_1r1w #(
    parameter integer DATA_W    = 32,
    parameter integer DEPTH     = 256,
    parameter integer ADDR_W    = $clog2(DEPTH),
    parameter integer INPUT_REG = 0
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

  localparam integer READ_STAGES = (INPUT_REG != 0) ? 2 : 1;

  reg  [READ_STAGES-1:0] read_pending_reg;
  wire [     DATA_W-1:0] array_rdata;

  // Read tracking
  generate
    if (READ_STAGES > 1) begin : g_pending_shift
      always @(posedge clk) begin
        read_pending_reg <= {read_pending_reg[READ_STAGES-2:0], rd_enable};
      end
    end else begin : g_pending_one
      always @(posedge clk) begin
        read_pending_reg <= rd_enable;
      end
    end
  endgenerate

  // Output register
  always @(posedge clk) begin
    if (read_pending_reg[READ_STAGES-1]) rd_data <= array_rdata;
  end

  generate
    if (USE_MACRO != 0) begin : g_macro
      mrx_ram_1r1w_macro #(
          .DATA_W   (DATA_W),
          .DEPTH    (DEPTH),
          .ADDR_W   (ADDR_W),
          .INPUT_REG(INPUT_REG)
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
      reg  [DATA_W-1:0] storage         [0:DEPTH-1];
      reg  [DATA_W-1:0] read_reg;
      wire              array_wr_enable;
      wire [ADDR_W-1:0] array_wr_addr;
      wire [DATA_W-1:0] array_wr_data;
      wire              array_rd_enable;
      wire [ADDR_W-1:0] array_rd_addr;

      // Input registers
      if (INPUT_REG != 0) begin : g_input_reg
        reg              wr_enable_reg;
        reg [ADDR_W-1:0] wr_addr_reg;
        reg [DATA_W-1:0] wr_data_reg;
        reg              rd_enable_reg;
        reg [ADDR_W-1:0] rd_addr_reg;

        always @(posedge clk) begin
          wr_enable_reg <= wr_enable;
          rd_enable_reg <= rd_enable;
          if (wr_enable) begin
            wr_addr_reg <= wr_addr;
            wr_data_reg <= wr_data;
          end
          if (rd_enable) rd_addr_reg <= rd_addr;
        end

        assign array_wr_enable = wr_enable_reg;
        assign array_wr_addr   = wr_addr_reg;
        assign array_wr_data   = wr_data_reg;
        assign array_rd_enable = rd_enable_reg;
        assign array_rd_addr   = rd_addr_reg;
      end else begin : g_input_direct
        assign array_wr_enable = wr_enable;
        assign array_wr_addr   = wr_addr;
        assign array_wr_data   = wr_data;
        assign array_rd_enable = rd_enable;
        assign array_rd_addr   = rd_addr;
      end

      // Read before write, so a same-address read returns the old word
      always @(posedge clk) begin
        if (array_rd_enable) read_reg <= storage[array_rd_addr];
        if (array_wr_enable) storage[array_wr_addr] <= array_wr_data;
      end

      assign array_rdata = read_reg;
    end
  endgenerate

endmodule
