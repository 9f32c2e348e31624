// ============================================================================
// mrx_ctl_dma_regs.v : report DMA registers and counters
// ============================================================================

`include "mrx_defs.vh"

module mrx_ctl_dma_regs (
    input wire clk,
    input wire rst_n,

    // Register bus
    input  wire                    wr_en,
    input  wire [`MRX_PADDR_W-1:0] wr_addr,
    /* verilator lint_off UNUSEDSIGNAL */
    // Pointer bits below one beat are ignored
    input  wire [            31:0] wr_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [`MRX_PADDR_W-1:0] rd_addr,
    output reg  [            31:0] rd_data,
    output reg                     rd_hit,

    // Settings to the engine
    output wire        enable,
    output wire        enable_next,
    output wire [19:0] base_page,
    output wire [11:0] size_page,
    output wire [19:0] rd_ptr,
    output wire [ 1:0] snap_ant,
    output wire        snap_layer,
    output wire        error,
    output wire        size_write,

    // State from the engine
    input wire        busy,
    input wire        halt,
    input wire [19:0] wr_ptr,
    input wire [ 3:0] drop_count,
    input wire        commit,
    input wire        error_valid,
    input wire [ 1:0] error_bresp
);

  localparam [`MRX_PADDR_W-1:0] CTRL_ADDR = 24'h000400;
  localparam [`MRX_PADDR_W-1:0] STATUS_ADDR = 24'h000404;
  localparam [`MRX_PADDR_W-1:0] BASE_ADDR = 24'h000408;
  localparam [`MRX_PADDR_W-1:0] SIZE_ADDR = 24'h00040C;
  localparam [`MRX_PADDR_W-1:0] WR_PTR_ADDR = 24'h000410;
  localparam [`MRX_PADDR_W-1:0] RD_PTR_ADDR = 24'h000414;
  localparam [`MRX_PADDR_W-1:0] SNAP_ADDR = 24'h000418;
  localparam [`MRX_PADDR_W-1:0] DROPS_ADDR = 24'h00041C;
  localparam [`MRX_PADDR_W-1:0] RECORDS_ADDR = 24'h000420;

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------
  reg         enable_reg;
  reg  [19:0] base_reg;
  reg  [11:0] size_reg;
  reg  [19:0] rd_ptr_reg;
  reg  [ 1:0] snap_ant_reg;
  reg         snap_layer_reg;
  reg         size_write_reg;

  // Ring geometry changes only while the DMA is off and idle
  wire        ring_open = ~enable_reg & ~busy;
  wire        size_accept = wr_en & (wr_addr == SIZE_ADDR) & ring_open;

  always @(posedge clk) begin
    if (!rst_n) begin
      enable_reg     <= 1'b0;
      base_reg       <= 20'd0;
      size_reg       <= 12'd0;
      rd_ptr_reg     <= 20'd0;
      snap_ant_reg   <= 2'd0;
      snap_layer_reg <= 1'b0;
      size_write_reg <= 1'b0;
    end else begin
      size_write_reg <= size_accept;
      enable_reg     <= enable_next;
      if (wr_en && wr_addr == BASE_ADDR && ring_open) base_reg <= wr_data[31:12];
      if (size_accept) size_reg <= wr_data[23:12];
      if (size_accept) rd_ptr_reg <= 20'd0;
      else if (wr_en && wr_addr == RD_PTR_ADDR) rd_ptr_reg <= wr_data[23:4];
      if (wr_en && wr_addr == SNAP_ADDR) begin
        snap_ant_reg   <= wr_data[1:0];
        snap_layer_reg <= wr_data[8];
      end
    end
  end

  assign enable      = enable_reg;
  assign enable_next = (wr_en && wr_addr == CTRL_ADDR) ? wr_data[0] : enable_reg;
  assign base_page   = base_reg;
  assign size_page   = size_reg;
  assign rd_ptr      = rd_ptr_reg;
  assign snap_ant    = snap_ant_reg;
  assign snap_layer  = snap_layer_reg;
  assign size_write  = size_write_reg;

  // --------------------------------------------------------------------------
  // Error status and counters
  // --------------------------------------------------------------------------
  reg         error_reg;
  reg  [ 1:0] bresp_reg;
  reg  [31:0] drops_reg;
  reg  [31:0] records_reg;

  wire        error_clear = wr_en & (wr_addr == STATUS_ADDR) & wr_data[1];

  // A new error response wins over a clear in the same cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      error_reg   <= 1'b0;
      bresp_reg   <= 2'd0;
      drops_reg   <= 32'd0;
      records_reg <= 32'd0;
    end else begin
      if (error_valid) error_reg <= 1'b1;
      else if (error_clear) error_reg <= 1'b0;
      if (error_valid && (!error_reg || error_clear)) bresp_reg <= error_bresp;
      drops_reg   <= drops_reg + {28'd0, drop_count};
      records_reg <= records_reg + {31'd0, commit};
    end
  end

  assign error = error_reg;

  // --------------------------------------------------------------------------
  // Read port
  // --------------------------------------------------------------------------
  always @(*) begin
    rd_hit  = 1'b1;
    rd_data = 32'd0;
    case (rd_addr)
      CTRL_ADDR:    rd_data[0] = enable_reg;
      STATUS_ADDR:  rd_data[5:0] = {bresp_reg, 1'b0, error_reg | halt, error_reg, busy};
      BASE_ADDR:    rd_data[31:12] = base_reg;
      SIZE_ADDR:    rd_data[23:12] = size_reg;
      WR_PTR_ADDR:  rd_data[23:4] = wr_ptr;
      RD_PTR_ADDR:  rd_data[23:4] = rd_ptr_reg;
      SNAP_ADDR:    rd_data[8:0] = {snap_layer_reg, 6'd0, snap_ant_reg};
      DROPS_ADDR:   rd_data = drops_reg;
      RECORDS_ADDR: rd_data = records_reg;
      default:      rd_hit = 1'b0;
    endcase
  end

endmodule
