// ============================================================================
// mrx_map_rebuf.v : data RE buffer with staged writes
// ============================================================================

module mrx_map_rebuf #(
    parameter integer NUM_ANT      = 4,
    parameter integer FFT_LOG2_MAX = 12,
    parameter integer WORD_ADDR_W  = FFT_LOG2_MAX + 2,
    parameter integer RE_ADDR_W    = FFT_LOG2_MAX + 3,
    parameter integer STAGE_DEPTH  = 8,
    parameter integer LEVEL_W      = 4
) (
    input  wire                   clk,
    input  wire                   rst_n,
    // writes from the mapper
    input  wire                   wr_valid,
    input  wire [            1:0] wr_ant,
    input  wire [WORD_ADDR_W-1:0] wr_addr,
    input  wire [           63:0] wr_data,
    output wire [    LEVEL_W-1:0] wr_level,
    output wire                   wr_ready,
    // reads from mrx_eq
    input  wire                   rd_en,
    input  wire [  RE_ADDR_W-1:0] rd_addr,
    output wire [ 32*NUM_ANT-1:0] rd_data,
    output wire                   busy
);

  localparam integer STAGE_W = 2 + WORD_ADDR_W + 64;
  localparam integer DEPTH = 1 << WORD_ADDR_W;

  // --------------------------------------------------------------------------
  // Read request
  // --------------------------------------------------------------------------
  // A read goes to the wrappers in its own cycle. Their input registers take
  // the place of the request register, so the data still comes three cycles
  // after the request.
  reg                   read_reg;
  reg                   read_lane_reg;
  reg                   read_d1_reg;
  reg                   read_lane_d1_reg;
  reg                   lane_hold_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_reg    <= 1'b0;
      read_d1_reg <= 1'b0;
    end else begin
      read_reg    <= rd_en;
      read_d1_reg <= read_reg;
    end
  end

  always @(posedge clk) begin
    if (rd_en) read_lane_reg <= rd_addr[0];
    read_lane_d1_reg <= read_lane_reg;
    if (read_d1_reg) lane_hold_reg <= read_lane_d1_reg;
  end

  // --------------------------------------------------------------------------
  // Write staging
  // --------------------------------------------------------------------------
  wire               stage_valid;
  wire [STAGE_W-1:0] stage_data;
  wire               stage_pop = stage_valid & ~rd_en;

  // A word that finds the queue empty and the port free goes to the wrappers
  // at once, which saves the queue's cycle of an open gate after every frame
  wire               write_direct = wr_valid & ~stage_valid & ~rd_en;

  mrx_fifo #(
      .DATA_W (STAGE_W),
      .DEPTH  (STAGE_DEPTH),
      .LEVEL_W(LEVEL_W)
  ) u_stage (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(wr_valid & ~write_direct),
      .s_ready(wr_ready),
      .s_data ({wr_ant, wr_addr, wr_data}),
      .m_valid(stage_valid),
      .m_ready(stage_pop),
      .m_data (stage_data),
      .level  (wr_level)
  );

  wire [            1:0] stage_ant = stage_data[STAGE_W-1-:2];
  wire [WORD_ADDR_W-1:0] stage_addr = stage_data[64+:WORD_ADDR_W];
  wire [           63:0] stage_word = stage_data[63:0];

  wire                   write_any = stage_pop | write_direct;
  wire [            1:0] write_ant = write_direct ? wr_ant : stage_ant;
  wire [WORD_ADDR_W-1:0] write_addr = write_direct ? wr_addr : stage_addr;
  wire [           63:0] write_word = write_direct ? wr_data : stage_word;

  // The wrappers write one cycle after the pop or direct write, so the gate stays open for it
  reg                    write_reg;

  always @(posedge clk) begin
    if (!rst_n) write_reg <= 1'b0;
    else write_reg <= write_any;
  end

  // --------------------------------------------------------------------------
  // Antenna RAMs
  // --------------------------------------------------------------------------
  genvar ant;
  generate
    for (ant = 0; ant < NUM_ANT; ant = ant + 1) begin : g_ant
      wire [63:0] ram_rdata;
      wire        write_here = write_any & (write_ant == ant);

      mrx_ram_sp #(
          .DATA_W(64),
          .DEPTH (DEPTH),
          .ADDR_W(WORD_ADDR_W)
      ) u_ram (
          .clk   (clk),
          .enable(rd_en | write_here),
          .write (~rd_en),
          .addr  (rd_en ? rd_addr[RE_ADDR_W-1:1] : write_addr),
          .wdata (write_word),
          .rdata (ram_rdata)
      );

      assign rd_data[32*ant+:32] = lane_hold_reg ? ram_rdata[63:32] : ram_rdata[31:0];
    end
  endgenerate

  assign busy = stage_valid | write_reg | read_reg | read_d1_reg;

endmodule
