// ============================================================================
// mrx_ffit_tables.v : frequency weight and mask tables
// ============================================================================

`include "mrx_defs.vh"

module mrx_ffit_tables (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        tbl_req_valid,
    input  wire        tbl_req_write,
    input  wire        tbl_req_bank,
    input  wire [ 5:0] tbl_req_id,
    input  wire [13:0] tbl_req_addr,
    input  wire [31:0] tbl_req_wdata,
    output reg         tbl_rsp_valid,
    output wire [31:0] tbl_rsp_rdata,
    // setup reads, data three cycles after a granted request
    input  wire        mask_rd_en,
    input  wire [ 9:0] mask_rd_addr,
    output wire        mask_rd_grant,
    output wire [ 6:0] mask_data,
    input  wire        weight_rd_en,
    input  wire [10:0] weight_rd_addr,
    output wire        weight_rd_grant,
    output wire [31:0] weight_data,
    output wire        busy
);

  // --------------------------------------------------------------------------
  // Request decode
  // --------------------------------------------------------------------------
  wire own_weight = tbl_req_id == `MRX_TBL_FFIT_WEIGHT;
  wire own_mask = tbl_req_id == `MRX_TBL_FFIT_MASK;
  wire own = tbl_req_valid & (own_weight | own_mask);
  wire weight_access = tbl_req_valid & own_weight & (tbl_req_addr[13:10] == 4'd0);
  wire mask_access = tbl_req_valid & own_mask & (tbl_req_addr[13:9] == 5'd0);

  // --------------------------------------------------------------------------
  // RAMs
  // --------------------------------------------------------------------------
  mrx_ram_sp #(
      .DATA_W(32),
      .DEPTH (2048),
      .ADDR_W(11)
  ) u_weight (
      .clk   (clk),
      .enable(weight_access | weight_rd_en),
      .write (weight_access & tbl_req_write),
      .addr  (weight_access ? {tbl_req_bank, tbl_req_addr[9:0]} : weight_rd_addr),
      .wdata (tbl_req_wdata),
      .rdata (weight_data)
  );

  mrx_ram_sp #(
      .DATA_W(7),
      .DEPTH (1024),
      .ADDR_W(10)
  ) u_mask (
      .clk   (clk),
      .enable(mask_access | mask_rd_en),
      .write (mask_access & tbl_req_write),
      .addr  (mask_access ? {tbl_req_bank, tbl_req_addr[8:0]} : mask_rd_addr),
      .wdata (tbl_req_wdata[6:0]),
      .rdata (mask_data)
  );

  assign weight_rd_grant = !weight_access;
  assign mask_rd_grant   = !mask_access;

  // --------------------------------------------------------------------------
  // Response, three cycles after the request, straight from the RAM's
  // output register
  // --------------------------------------------------------------------------
  reg [2:0] respond_reg;
  reg [2:0] read_weight_reg;
  reg [2:0] read_mask_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      respond_reg     <= 3'd0;
      read_weight_reg <= 3'd0;
      read_mask_reg   <= 3'd0;
      tbl_rsp_valid   <= 1'b0;
    end else begin
      respond_reg     <= {respond_reg[1:0], own};
      read_weight_reg <= {read_weight_reg[1:0], weight_access & !tbl_req_write};
      read_mask_reg   <= {read_mask_reg[1:0], mask_access & !tbl_req_write};
      tbl_rsp_valid   <= respond_reg[1];
    end
  end

  assign tbl_rsp_rdata = read_weight_reg[2] ? weight_data : read_mask_reg[2] ? {25'd0, mask_data} : 32'd0;

  assign busy = own | (respond_reg != 3'd0) | tbl_rsp_valid;

endmodule
