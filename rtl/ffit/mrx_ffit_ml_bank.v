// ============================================================================
// mrx_ffit_ml_bank.v : ML RAM, two banks of sub-banks per antenna and layer
// ============================================================================

module mrx_ffit_ml_bank #(
    parameter integer PAIRS  = 8,
    parameter integer SUB_W  = 3,
    parameter integer ADDR_W = 10
) (
    input  wire                  clk,
    // pass
    input  wire                  pass_req_valid,
    input  wire                  pass_req_write,
    input  wire                  pass_req_bank,
    input  wire [     SUB_W-1:0] pass_req_sub,
    input  wire [    ADDR_W-1:0] pass_req_addr,
    input  wire [           159:0] pass_req_wdata,
    output wire [           159:0] pass_rd_data,
    // accumulation
    input  wire                  acc_req_valid,
    input  wire                  acc_req_write,
    input  wire                  acc_req_bank,
    input  wire [     SUB_W-1:0] acc_req_sub,
    input  wire [    ADDR_W-1:0] acc_req_addr,
    input  wire [           159:0] acc_req_wdata,
    output wire [           159:0] acc_rd_data,
    // equalizer reads, every sub-bank of one bank
    input  wire                  eq_req_valid,
    input  wire                  eq_req_bank,
    input  wire [    ADDR_W-1:0] eq_req_addr,
    output wire [160*PAIRS-1:0] eq_rd_data,
    // CPE reads, granted when no equalizer read takes the bank
    input  wire                  cpe_req_valid,
    input  wire                  cpe_req_bank,
    input  wire [     SUB_W-1:0] cpe_req_sub,
    input  wire [    ADDR_W-1:0] cpe_req_addr,
    output wire                  cpe_req_grant,
    output wire [           159:0] cpe_rd_data,
    // port activity, observed by the bound checker
    output wire [     2*PAIRS-1:0] ram_write,
    output wire [     2*PAIRS-1:0] ram_read
);

  localparam integer RAMS = 2 * PAIRS;
  localparam integer DEPTH = 1 << ADDR_W;

  // --------------------------------------------------------------------------
  // Request selection, registered by each RAM wrapper in front of its macros
  // --------------------------------------------------------------------------
  assign cpe_req_grant = cpe_req_valid & !(eq_req_valid & (eq_req_bank == cpe_req_bank)) &
      !(pass_req_valid & (pass_req_bank == cpe_req_bank) & (pass_req_sub == cpe_req_sub)) &
      !(acc_req_valid & (acc_req_bank == cpe_req_bank) & (acc_req_sub == cpe_req_sub));

  reg  [  RAMS-1:0] enable;
  reg  [  RAMS-1:0] write;
  reg  [ADDR_W-1:0] addr    [0:RAMS-1];
  reg  [     159:0] wdata   [0:RAMS-1];
  wire [     159:0] rdata   [0:RAMS-1];
  integer ram;

  always @(*) begin
    for (ram = 0; ram < RAMS; ram = ram + 1) begin
      enable[ram] = 1'b0;
      write[ram]  = 1'b0;
      addr[ram]   = eq_req_addr;
      wdata[ram]  = pass_req_wdata;
      if (pass_req_valid && ({pass_req_bank, pass_req_sub} == ram[SUB_W:0])) begin
        enable[ram] = 1'b1;
        write[ram]  = pass_req_write;
        addr[ram]   = pass_req_addr;
      end else if (acc_req_valid && ({acc_req_bank, acc_req_sub} == ram[SUB_W:0])) begin
        enable[ram] = 1'b1;
        write[ram]  = acc_req_write;
        addr[ram]   = acc_req_addr;
        wdata[ram]  = acc_req_wdata;
      end else if (eq_req_valid && (eq_req_bank == ram[SUB_W])) begin
        enable[ram] = 1'b1;
      end else if (cpe_req_grant && ({cpe_req_bank, cpe_req_sub} == ram[SUB_W:0])) begin
        enable[ram] = 1'b1;
        addr[ram]   = cpe_req_addr;
      end
    end
  end

  genvar g_ram;
  generate
    for (g_ram = 0; g_ram < RAMS; g_ram = g_ram + 1) begin : g_sub_bank
      mrx_ram_sp #(
          .DATA_W(160),
          .DEPTH (DEPTH),
          .ADDR_W(ADDR_W)
      ) u_ram (
          .clk   (clk),
          .enable(enable[g_ram]),
          .write (write[g_ram]),
          .addr  (addr[g_ram]),
          .wdata (wdata[g_ram]),
          .rdata (rdata[g_ram])
      );
    end
  endgenerate

  // Requests as the wrappers take them, a cycle before the macro pins
  assign ram_write = enable & write;
  assign ram_read  = enable & ~write;

  // --------------------------------------------------------------------------
  // Read data, three cycles after the request
  // --------------------------------------------------------------------------
  reg [SUB_W:0] pass_tag_reg[0:2];
  reg [SUB_W:0] acc_tag_reg [0:2];
  reg [SUB_W:0] cpe_tag_reg [0:2];
  reg           eq_tag_reg  [0:2];
  integer stage;

  always @(posedge clk) begin
    pass_tag_reg[0] <= {pass_req_bank, pass_req_sub};
    acc_tag_reg[0]  <= {acc_req_bank, acc_req_sub};
    cpe_tag_reg[0]  <= {cpe_req_bank, cpe_req_sub};
    eq_tag_reg[0]   <= eq_req_bank;
    for (stage = 1; stage < 3; stage = stage + 1) begin
      pass_tag_reg[stage] <= pass_tag_reg[stage-1];
      acc_tag_reg[stage]  <= acc_tag_reg[stage-1];
      cpe_tag_reg[stage]  <= cpe_tag_reg[stage-1];
      eq_tag_reg[stage]   <= eq_tag_reg[stage-1];
    end
  end

  assign pass_rd_data = rdata[pass_tag_reg[2]];
  assign acc_rd_data  = rdata[acc_tag_reg[2]];
  assign cpe_rd_data  = rdata[cpe_tag_reg[2]];

  generate
    for (g_ram = 0; g_ram < PAIRS; g_ram = g_ram + 1) begin : g_eq_data
      assign eq_rd_data[g_ram*160+:160] = eq_tag_reg[2] ? rdata[PAIRS+g_ram] : rdata[g_ram];
    end
  endgenerate

endmodule
