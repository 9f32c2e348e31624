// ============================================================================
// mrx_tfit_tables.v : weight, shape, scale and reciprocal tables
// ============================================================================

`include "mrx_defs.vh"

module mrx_tfit_tables (
    input  wire        clk,
    input  wire        rst_n,
    // table bus
    input  wire        tbl_req_valid,
    input  wire        tbl_req_write,
    input  wire        tbl_req_bank,
    input  wire [ 5:0] tbl_req_id,
    input  wire [13:0] tbl_req_addr,
    input  wire [31:0] tbl_req_wdata,
    output reg         tbl_rsp_valid,
    output reg  [31:0] tbl_rsp_rdata,
    // setup reads, data three cycles after a granted request
    input  wire        weight_rd_en,
    input  wire [12:0] weight_rd_addr,
    output wire        weight_rd_grant,
    output wire [23:0] weight_a,
    output wire [23:0] weight_b,
    input  wire        shape_rd_en,
    input  wire [ 8:0] shape_rd_addr,
    output wire        shape_rd_grant,
    output wire [ 7:0] shape_data,
    input  wire        scale_rd_en,
    input  wire [ 8:0] scale_rd_addr,
    output wire        scale_rd_grant,
    output wire [17:0] scale_data,
    // reciprocals, combinational
    input  wire        recip_spacing_bank,
    input  wire [ 5:0] recip_spacing_index,
    output wire [19:0] recip_spacing,
    input  wire        recip_count_bank,
    input  wire [ 5:0] recip_count_index,
    output wire [19:0] recip_count,
    output wire        busy
);

  // --------------------------------------------------------------------------
  // Request decode
  // --------------------------------------------------------------------------
  wire own_weight = tbl_req_id == `MRX_TBL_TFIT_WEIGHT;
  wire own_shape = tbl_req_id == `MRX_TBL_TFIT_SHAPE;
  wire own_scale = tbl_req_id == `MRX_TBL_TFIT_SCALE;
  wire own_recip = tbl_req_id == `MRX_TBL_TFIT_RECIP;
  wire own = tbl_req_valid & (own_weight | own_shape | own_scale | own_recip);

  wire weight_term_ok = (tbl_req_addr[13] == 1'b0) & (tbl_req_addr[4:1] < 4'd14);
  wire weight_access = tbl_req_valid & own_weight & weight_term_ok;
  wire weight_select_b = tbl_req_addr[0];
  wire shape_index_ok = (tbl_req_addr[13:8] == 6'd0) & (!tbl_req_addr[7] | (tbl_req_addr[6:5] == 2'd0));
  wire shape_access = tbl_req_valid & own_shape & shape_index_ok;
  wire scale_access = tbl_req_valid & own_scale & (tbl_req_addr[13:8] == 6'd0);
  wire recip_access = tbl_req_valid & own_recip & (tbl_req_addr[13:6] == 8'd0);

  // --------------------------------------------------------------------------
  // RAMs
  // --------------------------------------------------------------------------
  wire [12:0] weight_addr = weight_access ? {tbl_req_bank, tbl_req_addr[12:1]} : weight_rd_addr;
  wire [23:0] weight_a_rdata;
  wire [23:0] weight_b_rdata;

  mrx_ram_sp #(
      .DATA_W(24),
      .DEPTH (8192),
      .ADDR_W(13)
  ) u_weight_a (
      .clk   (clk),
      .enable((weight_access & !weight_select_b) | (!weight_access & weight_rd_en)),
      .write (weight_access & tbl_req_write),
      .addr  (weight_addr),
      .wdata (tbl_req_wdata[23:0]),
      .rdata (weight_a_rdata)
  );

  mrx_ram_sp #(
      .DATA_W(24),
      .DEPTH (8192),
      .ADDR_W(13)
  ) u_weight_b (
      .clk   (clk),
      .enable((weight_access & weight_select_b) | (!weight_access & weight_rd_en)),
      .write (weight_access & tbl_req_write),
      .addr  (weight_addr),
      .wdata (tbl_req_wdata[23:0]),
      .rdata (weight_b_rdata)
  );

  mrx_ram_sp #(
      .DATA_W(8),
      .DEPTH (512),
      .ADDR_W(9)
  ) u_shape (
      .clk   (clk),
      .enable(shape_access | shape_rd_en),
      .write (shape_access & tbl_req_write),
      .addr  (shape_access ? {tbl_req_bank, tbl_req_addr[7:0]} : shape_rd_addr),
      .wdata (tbl_req_wdata[7:0]),
      .rdata (shape_data)
  );

  mrx_ram_sp #(
      .DATA_W(18),
      .DEPTH (512),
      .ADDR_W(9)
  ) u_scale (
      .clk   (clk),
      .enable(scale_access | scale_rd_en),
      .write (scale_access & tbl_req_write),
      .addr  (scale_access ? {tbl_req_bank, tbl_req_addr[7:0]} : scale_rd_addr),
      .wdata (tbl_req_wdata[17:0]),
      .rdata (scale_data)
  );

  assign weight_a        = weight_a_rdata;
  assign weight_b        = weight_b_rdata;
  assign weight_rd_grant = !weight_access;
  assign shape_rd_grant  = !shape_access;
  assign scale_rd_grant  = !scale_access;

  // --------------------------------------------------------------------------
  // Reciprocals
  // --------------------------------------------------------------------------
  reg [19:0] recip_reg[0:127];
  integer entry;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (entry = 0; entry < 128; entry = entry + 1) recip_reg[entry] <= 20'd0;
    end else if (recip_access & tbl_req_write) begin
      recip_reg[{tbl_req_bank, tbl_req_addr[5:0]}] <= tbl_req_wdata[19:0];
    end
  end

  assign recip_spacing = recip_reg[{recip_spacing_bank, recip_spacing_index}];
  assign recip_count   = recip_reg[{recip_count_bank, recip_count_index}];

  // --------------------------------------------------------------------------
  // Response, four cycles after the request
  // --------------------------------------------------------------------------
  localparam [1:0] SOURCE_NONE = 2'd0, SOURCE_RAM = 2'd1, SOURCE_RECIP = 2'd2;

  reg [2:0] respond_reg;
  reg [1:0] source_reg[0:2];
  reg [1:0] ram_reg[0:2];
  reg [19:0] recip_data_reg;
  reg [19:0] recip_hold_reg;
  reg [19:0] recip_late_reg;
  integer stage;

  wire [1:0] source_now = (weight_access | shape_access | scale_access) & !tbl_req_write ?
      SOURCE_RAM : (recip_access & !tbl_req_write) ? SOURCE_RECIP : SOURCE_NONE;
  wire [1:0] ram_now = weight_access ? (weight_select_b ? 2'd1 : 2'd0) : shape_access ? 2'd2 : 2'd3;

  always @(posedge clk) begin
    if (!rst_n) begin
      respond_reg <= 3'd0;
      for (stage = 0; stage < 3; stage = stage + 1) begin
        source_reg[stage] <= SOURCE_NONE;
        ram_reg[stage]    <= 2'd0;
      end
      tbl_rsp_valid <= 1'b0;
      tbl_rsp_rdata <= 32'd0;
    end else begin
      respond_reg   <= {respond_reg[1:0], own};
      source_reg[0] <= source_now;
      ram_reg[0]    <= ram_now;
      for (stage = 1; stage < 3; stage = stage + 1) begin
        source_reg[stage] <= source_reg[stage-1];
        ram_reg[stage]    <= ram_reg[stage-1];
      end
      tbl_rsp_valid <= respond_reg[2];
      case (source_reg[2])
        SOURCE_RAM: begin
          case (ram_reg[2])
            2'd0: tbl_rsp_rdata <= {{8{weight_a_rdata[23]}}, weight_a_rdata};
            2'd1: tbl_rsp_rdata <= {{8{weight_b_rdata[23]}}, weight_b_rdata};
            2'd2: tbl_rsp_rdata <= {24'd0, shape_data};
            default: tbl_rsp_rdata <= {14'd0, scale_data};
          endcase
        end
        SOURCE_RECIP: tbl_rsp_rdata <= {12'd0, recip_late_reg};
        default: tbl_rsp_rdata <= 32'd0;
      endcase
    end
  end

  always @(posedge clk) begin
    recip_data_reg <= recip_reg[{tbl_req_bank, tbl_req_addr[5:0]}];
    recip_hold_reg <= recip_data_reg;
    recip_late_reg <= recip_hold_reg;
  end

  assign busy = own | (respond_reg != 3'd0) | tbl_rsp_valid;

  /* verilator lint_off UNUSEDSIGNAL */
  // Only the low bits of a table word are stored
  wire unused_wdata = ^tbl_req_wdata[31:24];
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
