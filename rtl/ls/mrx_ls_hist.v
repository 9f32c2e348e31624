// ============================================================================
// mrx_ls_hist.v : pilot history store and cluster reads
// ============================================================================

module mrx_ls_hist #(
    parameter integer NUM_ANT      = 4,
    parameter integer FFT_LOG2_MAX = 12,
    parameter integer PTR_W        = FFT_LOG2_MAX + 2,
    parameter integer SLOT_W       = FFT_LOG2_MAX - 3
) (
    input  wire              clk,
    input  wire              rst_n,
    // slot description
    input  wire              meta_write,
    input  wire [SLOT_W-1:0] meta_slot,
    input  wire [ PTR_W-1:0] meta_base,
    input  wire [       5:0] meta_stride,
    input  wire              meta_preamble,
    // pilot writes
    input  wire              wr_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Antenna numbers at or above NUM_ANT do not occur
    input  wire [       1:0] wr_ant,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [ PTR_W-1:0] wr_addr,
    input  wire [      31:0] wr_data,
    // cluster reads
    input  wire              rd_en,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [       1:0] rd_ant,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [SLOT_W-1:0] rd_slot,
    input  wire [       8:0] rd_cluster,
    output wire [     127:0] rd_data,
    output wire              busy
);

  localparam integer NUM_SLOTS = 1 << SLOT_W;
  localparam integer ANT_W = (NUM_ANT > 1) ? $clog2(NUM_ANT) : 1;
  localparam integer WORD_W = PTR_W - 2;
  localparam integer RAM_ADDR_W = ANT_W + WORD_W;
  localparam integer RAM_DEPTH = 1 << RAM_ADDR_W;

  // --------------------------------------------------------------------------
  // Slot table
  // --------------------------------------------------------------------------
  // Every slot is described by the START beat of its frame before mrx_tfit is
  // told of it, so entries are never read before they are written.
  reg [PTR_W-1:0] slot_base_reg  [0:NUM_SLOTS-1];
  reg [      2:0] slot_stride_reg[0:NUM_SLOTS-1];

  always @(posedge clk) begin
    if (meta_write) begin
      slot_base_reg[meta_slot] <= meta_base;
      slot_stride_reg[meta_slot] <= (meta_preamble || meta_stride > 6'd4) ? 3'd4 : meta_stride[2:0];
    end
  end

  // --------------------------------------------------------------------------
  // Read address
  // --------------------------------------------------------------------------
  // The slot table is looked up while the request is registered, so the
  // address stage holds only the offset product and the sums.
  reg             request_reg;
  reg [ANT_W-1:0] request_ant_reg;
  reg [PTR_W-1:0] request_base_reg;
  reg [      2:0] request_stride_reg;
  reg [      8:0] request_cluster_reg;

  always @(posedge clk) begin
    if (!rst_n) request_reg <= 1'b0;
    else request_reg <= rd_en;
  end

  always @(posedge clk) begin
    if (rd_en) begin
      request_ant_reg     <= rd_ant[ANT_W-1:0];
      request_base_reg    <= slot_base_reg[rd_slot];
      request_stride_reg  <= slot_stride_reg[rd_slot];
      request_cluster_reg <= rd_cluster;
    end
  end

  wire [11:0] read_offset = request_cluster_reg * request_stride_reg;
  wire [PTR_W-1:0] read_first = request_base_reg + {{(PTR_W - 12) {1'b0}}, read_offset};
  wire [1:0] rotation = read_first[1:0];

  reg [1:0] rotation_d1_reg;
  reg [1:0] rotation_d2_reg;
  reg [1:0] rotation_d3_reg;

  always @(posedge clk) begin
    rotation_d1_reg <= rotation;
    rotation_d2_reg <= rotation_d1_reg;
    rotation_d3_reg <= rotation_d2_reg;
  end

  // The wrappers write a cycle after wr_valid, which holds the gate open
  reg read_d1_reg;
  reg read_d2_reg;
  reg read_d3_reg;
  reg write_d1_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      read_d1_reg  <= 1'b0;
      read_d2_reg  <= 1'b0;
      read_d3_reg  <= 1'b0;
      write_d1_reg <= 1'b0;
    end else begin
      read_d1_reg  <= request_reg;
      read_d2_reg  <= read_d1_reg;
      read_d3_reg  <= read_d2_reg;
      write_d1_reg <= wr_valid;
    end
  end

  // --------------------------------------------------------------------------
  // Banks
  // --------------------------------------------------------------------------
  wire [31:0] bank_data[0:3];

  genvar bank;
  generate
    for (bank = 0; bank < 4; bank = bank + 1) begin : g_bank
      wire [1:0] lane = bank[1:0] - rotation;
      // The two low bits select the bank and are dropped from the word address
      /* verilator lint_off UNUSEDSIGNAL */
      wire [PTR_W-1:0] lane_addr = read_first + {{(PTR_W - 2) {1'b0}}, lane};
      /* verilator lint_on UNUSEDSIGNAL */

      mrx_ram_1r1w #(
          .DATA_W(32),
          .DEPTH (RAM_DEPTH),
          .ADDR_W(RAM_ADDR_W)
      ) u_ram (
          .clk      (clk),
          .wr_enable(wr_valid & (wr_addr[1:0] == bank)),
          .wr_addr  ({wr_ant[ANT_W-1:0], wr_addr[PTR_W-1:2]}),
          .wr_data  (wr_data),
          .rd_enable(request_reg),
          .rd_addr  ({request_ant_reg, lane_addr[PTR_W-1:2]}),
          .rd_data  (bank_data[bank])
      );
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Lane order
  // --------------------------------------------------------------------------
  genvar lane_index;
  generate
    for (lane_index = 0; lane_index < 4; lane_index = lane_index + 1) begin : g_lane
      wire [1:0] source = rotation_d3_reg + lane_index[1:0];
      assign rd_data[32*lane_index+:32] = bank_data[source];
    end
  endgenerate

  assign busy = request_reg | read_d1_reg | read_d2_reg | read_d3_reg | write_d1_reg;

endmodule
