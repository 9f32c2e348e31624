// ============================================================================
// mrx_ffit_ml_bank.v : ML RAM, one sub-bank per antenna and layer
// ============================================================================

module mrx_ffit_ml_bank #(
    parameter integer PAIRS  = 8,
    parameter integer SUB_W  = 3,
    parameter integer ADDR_W = 10,
    parameter integer WORD_W = 152
) (
    input  wire                    clk,
    // pass, yields to accumulation
    input  wire                    pass_req_valid,
    input  wire                    pass_req_write,
    input  wire                    pass_req_bank,
    input  wire [       SUB_W-1:0] pass_req_sub,
    input  wire [      ADDR_W-1:0] pass_req_addr,
    input  wire [      WORD_W-1:0] pass_req_wdata,
    output wire                    pass_req_grant,
    output wire [      WORD_W-1:0] pass_rd_data,
    // accumulation, always granted
    input  wire                    acc_req_valid,
    input  wire                    acc_req_write,
    input  wire                    acc_req_bank,
    input  wire [       SUB_W-1:0] acc_req_sub,
    input  wire [      ADDR_W-1:0] acc_req_addr,
    input  wire [      WORD_W-1:0] acc_req_wdata,
    output wire [      WORD_W-1:0] acc_rd_data,
    // equalizer reads, every sub-bank at once, only while eq_free
    output wire                    eq_free,
    input  wire                    eq_req_valid,
    input  wire                    eq_req_bank,
    input  wire [      ADDR_W-1:0] eq_req_addr,
    output wire [WORD_W*PAIRS-1:0] eq_rd_data,
    // CPE reads, granted when nothing else takes the sub-bank
    input  wire                    cpe_req_valid,
    input  wire                    cpe_req_bank,
    input  wire [       SUB_W-1:0] cpe_req_sub,
    input  wire [      ADDR_W-1:0] cpe_req_addr,
    output wire                    cpe_req_grant,
    output wire [      WORD_W-1:0] cpe_rd_data,
    // activity per bank and sub-bank, observed by the bound checker
    output reg  [     2*PAIRS-1:0] ram_write,
    output reg  [     2*PAIRS-1:0] ram_read
);

  // Both banks of a sub-bank share its macros, the bank being the top address bit
  localparam integer DEPTH = 2 << ADDR_W;

  // --------------------------------------------------------------------------
  // Arbitration: accumulation, pass, equalizer, CPE
  // --------------------------------------------------------------------------
  wire pass_hit_acc = acc_req_valid & (acc_req_sub == pass_req_sub);
  wire pass_go = pass_req_valid & !pass_hit_acc;

  assign pass_req_grant = !pass_hit_acc;
  assign eq_free = !acc_req_valid & !pass_req_valid;

  wire eq_go = eq_req_valid & eq_free;

  assign cpe_req_grant = !eq_req_valid & !(acc_req_valid & (acc_req_sub == cpe_req_sub)) &
      !(pass_req_valid & (pass_req_sub == cpe_req_sub));

  wire cpe_go = cpe_req_valid & cpe_req_grant;

  reg  [ PAIRS-1:0] enable;
  reg  [ PAIRS-1:0] write;
  reg  [ PAIRS-1:0] bank;
  reg  [ADDR_W-1:0] addr    [0:PAIRS-1];
  reg  [WORD_W-1:0] wdata   [0:PAIRS-1];
  wire [WORD_W-1:0] rdata   [0:PAIRS-1];
  integer sub;

  always @(*) begin
    for (sub = 0; sub < PAIRS; sub = sub + 1) begin
      enable[sub] = 1'b0;
      write[sub]  = 1'b0;
      bank[sub]   = eq_req_bank;
      addr[sub]   = eq_req_addr;
      wdata[sub]  = pass_req_wdata;
      if (acc_req_valid && (acc_req_sub == sub[SUB_W-1:0])) begin
        enable[sub] = 1'b1;
        write[sub]  = acc_req_write;
        bank[sub]   = acc_req_bank;
        addr[sub]   = acc_req_addr;
        wdata[sub]  = acc_req_wdata;
      end else if (pass_go && (pass_req_sub == sub[SUB_W-1:0])) begin
        enable[sub] = 1'b1;
        write[sub]  = pass_req_write;
        bank[sub]   = pass_req_bank;
        addr[sub]   = pass_req_addr;
      end else if (eq_go) begin
        enable[sub] = 1'b1;
      end else if (cpe_go && (cpe_req_sub == sub[SUB_W-1:0])) begin
        enable[sub] = 1'b1;
        bank[sub]   = cpe_req_bank;
        addr[sub]   = cpe_req_addr;
      end
    end
  end

  genvar g_sub;
  generate
    for (g_sub = 0; g_sub < PAIRS; g_sub = g_sub + 1) begin : g_sub_bank
      mrx_ram_sp #(
          .DATA_W(WORD_W),
          .DEPTH (DEPTH),
          .ADDR_W(ADDR_W + 1)
      ) u_ram (
          .clk   (clk),
          .enable(enable[g_sub]),
          .write (write[g_sub]),
          .addr  ({bank[g_sub], addr[g_sub]}),
          .wdata (wdata[g_sub]),
          .rdata (rdata[g_sub])
      );
    end
  endgenerate

  // Requests as the wrappers take them, a cycle before the macro pins
  always @(*) begin
    ram_write = {2 * PAIRS{1'b0}};
    ram_read  = {2 * PAIRS{1'b0}};
    for (sub = 0; sub < PAIRS; sub = sub + 1) begin
      ram_write[sub]       = enable[sub] & write[sub] & !bank[sub];
      ram_write[PAIRS+sub] = enable[sub] & write[sub] & bank[sub];
      ram_read[sub]        = enable[sub] & !write[sub] & !bank[sub];
      ram_read[PAIRS+sub]  = enable[sub] & !write[sub] & bank[sub];
    end
  end

  // --------------------------------------------------------------------------
  // Read data, three cycles after the request
  // --------------------------------------------------------------------------
  reg [SUB_W-1:0] pass_tag_reg[0:2];
  reg [SUB_W-1:0] acc_tag_reg [0:2];
  reg [SUB_W-1:0] cpe_tag_reg [0:2];
  integer stage;

  always @(posedge clk) begin
    pass_tag_reg[0] <= pass_req_sub;
    acc_tag_reg[0]  <= acc_req_sub;
    cpe_tag_reg[0]  <= cpe_req_sub;
    for (stage = 1; stage < 3; stage = stage + 1) begin
      pass_tag_reg[stage] <= pass_tag_reg[stage-1];
      acc_tag_reg[stage]  <= acc_tag_reg[stage-1];
      cpe_tag_reg[stage]  <= cpe_tag_reg[stage-1];
    end
  end

  assign pass_rd_data = rdata[pass_tag_reg[2]];
  assign acc_rd_data  = rdata[acc_tag_reg[2]];
  assign cpe_rd_data  = rdata[cpe_tag_reg[2]];

  generate
    for (g_sub = 0; g_sub < PAIRS; g_sub = g_sub + 1) begin : g_eq_data
      assign eq_rd_data[g_sub*WORD_W+:WORD_W] = rdata[g_sub];
    end
  endgenerate

endmodule
