// ============================================================================
// mrx_map_tables.v : cluster, pattern and pilot sequence tables
// ============================================================================

`include "mrx_defs.vh"

module mrx_map_tables #(
    parameter integer NUM_LAYER    = 2,
    parameter integer FFT_LOG2_MAX = 12,
    parameter integer SEQ_ADDR_W   = 1 + 2 + FFT_LOG2_MAX - 3
) (
    input  wire                  clk,
    input  wire                  rst_n,
    // table bus
    input  wire                  tbl_req_valid,
    input  wire                  tbl_req_write,
    input  wire                  tbl_req_bank,
    input  wire [           5:0] tbl_req_id,
    input  wire [          13:0] tbl_req_addr,
    // No table of the unit has a field above bit 23
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [          31:0] tbl_req_wdata,
    /* verilator lint_on UNUSEDSIGNAL */
    output reg                   tbl_rsp_valid,
    output reg  [          31:0] tbl_rsp_rdata,
    output wire                  busy,
    // flop tables
    output wire [        1023:0] cluster_both,
    output wire [         511:0] pattern_both,
    // pilot sequence port of the mapper, both layers in one read
    input  wire                  seq_rd_en,
    input  wire [SEQ_ADDR_W-1:0] seq_rd_addr,
    output wire [24*NUM_LAYER-1:0] seq_rd_data
);

  localparam integer WORD_W = FFT_LOG2_MAX - 3;
  localparam integer SEQ_DEPTH = 1 << SEQ_ADDR_W;

  // --------------------------------------------------------------------------
  // Request decode
  // --------------------------------------------------------------------------
  wire is_cluster = tbl_req_valid & (tbl_req_id == `MRX_TBL_CLUSTER);
  wire is_pattern = tbl_req_valid & (tbl_req_id == `MRX_TBL_PATTERN);
  wire is_seq = tbl_req_valid & (tbl_req_id == `MRX_TBL_PILOT_SEQ);

  wire cluster_in_range = (tbl_req_addr < 14'd512);
  wire pattern_in_range = (tbl_req_addr < 14'd128);
  wire seq_layer_ok = (NUM_LAYER > 1) ? 1'b1 : ~tbl_req_addr[9];
  wire seq_word_ok = ({5'd0, tbl_req_addr[8:0]} < (14'd1 << WORD_W));
  wire seq_in_range = (tbl_req_addr[13:12] == 2'd0) & seq_layer_ok & seq_word_ok;

  // --------------------------------------------------------------------------
  // Cluster and pattern flops
  // --------------------------------------------------------------------------
  reg [511:0] cluster_bank0_reg;
  reg [511:0] cluster_bank1_reg;
  reg [255:0] pattern_bank0_reg;
  reg [255:0] pattern_bank1_reg;

  wire [8:0] cluster_index = tbl_req_addr[8:0];
  wire [6:0] pattern_index = tbl_req_addr[6:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      cluster_bank0_reg <= 512'd0;
      cluster_bank1_reg <= 512'd0;
      pattern_bank0_reg <= 256'd0;
      pattern_bank1_reg <= 256'd0;
    end else if (tbl_req_write) begin
      if (is_cluster & cluster_in_range) begin
        if (tbl_req_bank) cluster_bank1_reg[cluster_index] <= tbl_req_wdata[0];
        else cluster_bank0_reg[cluster_index] <= tbl_req_wdata[0];
      end
      if (is_pattern & pattern_in_range) begin
        if (tbl_req_bank) pattern_bank1_reg[pattern_index*2+:2] <= tbl_req_wdata[1:0];
        else pattern_bank0_reg[pattern_index*2+:2] <= tbl_req_wdata[1:0];
      end
    end
  end

  assign cluster_both = {cluster_bank1_reg, cluster_bank0_reg};
  assign pattern_both = {pattern_bank1_reg, pattern_bank0_reg};

  // --------------------------------------------------------------------------
  // Pilot sequence RAMs
  // --------------------------------------------------------------------------
  // One RAM per layer, read together by the mapper. The mapper reads a word
  // only when its address changes, at most twice in eight cycles, so a table
  // request takes a free cycle within two and the mapper never waits.
  reg                   seq_pending_reg;
  reg                   seq_write_reg;
  reg                   seq_layer_reg;
  reg  [SEQ_ADDR_W-1:0] seq_addr_reg;
  reg  [          23:0] seq_wdata_reg;
  reg                   seq_read_d1_reg;
  reg                   seq_read_d2_reg;
  reg                   seq_read_d3_reg;
  reg                   seq_write_d1_reg;
  reg                   seq_layer_d1_reg;
  reg                   seq_layer_d2_reg;
  reg                   seq_layer_d3_reg;

  wire [SEQ_ADDR_W-1:0] request_seq_addr = {
    tbl_req_bank, tbl_req_addr[11:10], tbl_req_addr[WORD_W-1:0]
  };
  wire seq_go = seq_pending_reg & ~seq_rd_en;

  always @(posedge clk) begin
    if (!rst_n) begin
      seq_pending_reg <= 1'b0;
      seq_read_d1_reg <= 1'b0;
      seq_read_d2_reg <= 1'b0;
      seq_read_d3_reg <= 1'b0;
      seq_write_d1_reg <= 1'b0;
    end else begin
      if (is_seq & seq_in_range) seq_pending_reg <= 1'b1;
      else if (seq_go) seq_pending_reg <= 1'b0;
      seq_read_d1_reg <= seq_go & ~seq_write_reg;
      seq_read_d2_reg <= seq_read_d1_reg;
      seq_read_d3_reg <= seq_read_d2_reg;
      seq_write_d1_reg <= seq_go & seq_write_reg;
    end
  end

  always @(posedge clk) begin
    if (is_seq) begin
      seq_write_reg <= tbl_req_write;
      seq_layer_reg <= (NUM_LAYER > 1) & tbl_req_addr[9];
      seq_addr_reg  <= request_seq_addr;
      seq_wdata_reg <= tbl_req_wdata[23:0];
    end
    seq_layer_d1_reg <= seq_layer_reg;
    seq_layer_d2_reg <= seq_layer_d1_reg;
    seq_layer_d3_reg <= seq_layer_d2_reg;
  end

  genvar layer;
  generate
    for (layer = 0; layer < NUM_LAYER; layer = layer + 1) begin : g_seq
      wire request_here = seq_go & (seq_layer_reg == layer[0]);

      mrx_ram_sp #(
          .DATA_W(24),
          .DEPTH (SEQ_DEPTH),
          .ADDR_W(SEQ_ADDR_W)
      ) u_seq_ram (
          .clk(clk),
          .enable(request_here | seq_rd_en),
          .write(request_here & seq_write_reg),
          .addr(seq_go ? seq_addr_reg : seq_rd_addr),
          .wdata(seq_wdata_reg),
          .rdata(seq_rd_data[24*layer+:24])
      );
    end
  endgenerate

  wire [23:0] seq_response = (NUM_LAYER > 1 && seq_layer_d3_reg) ?
      seq_rd_data[24*NUM_LAYER-1-:24] : seq_rd_data[23:0];

  // --------------------------------------------------------------------------
  // Responses
  // --------------------------------------------------------------------------
  wire [511:0] cluster_read_bank = tbl_req_bank ? cluster_bank1_reg : cluster_bank0_reg;
  wire [255:0] pattern_read_bank = tbl_req_bank ? pattern_bank1_reg : pattern_bank0_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      tbl_rsp_valid <= 1'b0;
      tbl_rsp_rdata <= 32'd0;
    end else begin
      tbl_rsp_valid <= 1'b0;
      if (is_cluster) begin
        tbl_rsp_valid <= 1'b1;
        tbl_rsp_rdata <= {31'd0, cluster_in_range & cluster_read_bank[cluster_index]};
      end else if (is_pattern) begin
        tbl_rsp_valid <= 1'b1;
        tbl_rsp_rdata <= {30'd0, pattern_in_range ? pattern_read_bank[pattern_index*2+:2] : 2'd0};
      end else if (is_seq & ~seq_in_range) begin
        tbl_rsp_valid <= 1'b1;
        tbl_rsp_rdata <= 32'd0;
      end else if (seq_go & seq_write_reg) begin
        tbl_rsp_valid <= 1'b1;
      end else if (seq_read_d3_reg) begin
        tbl_rsp_valid <= 1'b1;
        tbl_rsp_rdata <= {8'd0, seq_response};
      end
    end
  end

  assign busy = seq_pending_reg | seq_read_d1_reg | seq_read_d2_reg | seq_read_d3_reg | seq_write_d1_reg |
      tbl_rsp_valid;

endmodule
