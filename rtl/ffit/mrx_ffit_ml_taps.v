// ============================================================================
// mrx_ffit_ml_taps.v : ML_TAPS table and its frame-start check
// ============================================================================

`include "mrx_defs.vh"

module mrx_ffit_ml_taps #(
    parameter integer NUM_TAPS = 65
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   tbl_req_valid,
    input  wire                   tbl_req_write,
    input  wire                   tbl_req_bank,
    input  wire [            5:0] tbl_req_id,
    input  wire [           13:0] tbl_req_addr,
    /* verilator lint_off UNUSEDSIGNAL */
    // Bits above ROLLOFF are not stored
    input  wire [           31:0] tbl_req_wdata,
    /* verilator lint_on UNUSEDSIGNAL */
    output reg                    tbl_rsp_valid,
    output reg  [           31:0] tbl_rsp_rdata,
    // frame-start check, on the ungated clock
    input  wire                   check_clk,
    input  wire                   chk_bank,
    output reg                    chk_ok,
    // set of one bank for the pass
    input  wire                   set_bank,
    output wire [            4:0] set_q,
    output wire [            5:0] set_half,
    output wire [           15:0] set_ramp,
    output wire [16*NUM_TAPS-1:0] set_taps,
    // ramp and filter presence of both banks for the intake
    output wire [             31:0] ramp_both,
    output wire [              1:0] loaded_both,
    output wire [             43:0] noise_both,
    output wire                   busy
);

  localparam [13:0] INDEX_CONFIG = 14'd0;
  localparam [13:0] INDEX_RAMP = 14'd1;
  localparam [13:0] INDEX_NOISE = 14'd2;
  localparam [13:0] INDEX_TAP0 = 14'd16;

  // --------------------------------------------------------------------------
  // Storage
  // --------------------------------------------------------------------------
  reg  [ 4:0] q_reg          [0:1];
  reg  [ 5:0] half_reg       [0:1];
  reg  [ 8:0] rolloff_reg    [0:1];
  reg  [15:0] ramp_reg       [0:1];
  reg  [15:0] noise_scale_reg[0:1];
  reg  [ 5:0] noise_shift_reg[0:1];
  reg  [15:0] tap_reg        [0:2*NUM_TAPS-1];

  wire        own = tbl_req_valid & (tbl_req_id == `MRX_TBL_ML_TAPS);
  wire        write = own & tbl_req_write;
  wire [13:0] tap_index = tbl_req_addr - INDEX_TAP0;
  wire        tap_hit = (tbl_req_addr >= INDEX_TAP0) && (tap_index < NUM_TAPS[13:0]);
  wire [ 7:0] tap_slot = (tbl_req_bank ? NUM_TAPS[7:0] : 8'd0) + tap_index[7:0];
  integer     item;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (item = 0; item < 2; item = item + 1) begin
        q_reg[item]           <= 5'd0;
        half_reg[item]        <= 6'd0;
        rolloff_reg[item]     <= 9'd0;
        ramp_reg[item]        <= 16'd0;
        noise_scale_reg[item] <= 16'd0;
        noise_shift_reg[item] <= 6'd0;
      end
      for (item = 0; item < 2 * NUM_TAPS; item = item + 1) tap_reg[item] <= 16'd0;
    end else if (write) begin
      if (tbl_req_addr == INDEX_CONFIG) begin
        q_reg[tbl_req_bank]       <= tbl_req_wdata[4:0];
        half_reg[tbl_req_bank]    <= tbl_req_wdata[13:8];
        rolloff_reg[tbl_req_bank] <= tbl_req_wdata[24:16];
      end
      if (tbl_req_addr == INDEX_RAMP) ramp_reg[tbl_req_bank] <= tbl_req_wdata[15:0];
      if (tbl_req_addr == INDEX_NOISE) begin
        noise_scale_reg[tbl_req_bank] <= tbl_req_wdata[15:0];
        noise_shift_reg[tbl_req_bank] <= tbl_req_wdata[21:16];
      end
      if (tap_hit) tap_reg[tap_slot] <= tbl_req_wdata[15:0];
    end
  end

  // --------------------------------------------------------------------------
  // Read response, three cycles after the request
  // --------------------------------------------------------------------------
  reg [31:0] read_word;
  always @(*) begin
    read_word = 32'd0;
    if (tbl_req_addr == INDEX_CONFIG)
      read_word = {
        7'd0, rolloff_reg[tbl_req_bank], 2'd0, half_reg[tbl_req_bank], 3'd0, q_reg[tbl_req_bank]
      };
    if (tbl_req_addr == INDEX_RAMP) read_word = {16'd0, ramp_reg[tbl_req_bank]};
    if (tbl_req_addr == INDEX_NOISE)
      read_word = {10'd0, noise_shift_reg[tbl_req_bank], noise_scale_reg[tbl_req_bank]};
    if (tap_hit) read_word = {{16{tap_reg[tap_slot][15]}}, tap_reg[tap_slot]};
  end

  reg [1:0] respond_reg;
  reg [31:0] read_d1_reg;
  reg [31:0] read_d2_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      respond_reg   <= 2'd0;
      tbl_rsp_valid <= 1'b0;
      tbl_rsp_rdata <= 32'd0;
      read_d1_reg   <= 32'd0;
      read_d2_reg   <= 32'd0;
    end else begin
      respond_reg   <= {respond_reg[0], own};
      tbl_rsp_valid <= respond_reg[1];
      read_d1_reg   <= (own & !tbl_req_write) ? read_word : 32'd0;
      read_d2_reg   <= read_d1_reg;
      tbl_rsp_rdata <= respond_reg[1] ? read_d2_reg : 32'd0;
    end
  end

  assign busy = own | (respond_reg != 2'd0) | tbl_rsp_valid;

  // --------------------------------------------------------------------------
  // Rule R8: Q of 2 to 16, K = 2Q or 5Q <= 2K + 1 with K <= min(3Q, 32),
  // and Q > 1 + roll-off, or no filter (Q = 0)
  // --------------------------------------------------------------------------
  reg  chk_bank_reg;
  wire [4:0] chk_q = q_reg[chk_bank_reg];
  wire [5:0] chk_half = half_reg[chk_bank_reg];
  wire [8:0] chk_rolloff = rolloff_reg[chk_bank_reg];
  wire chk_q_range = (chk_q >= 5'd2) && (chk_q <= 5'd16);
  wire [7:0] chk_q_double = {2'd0, chk_q, 1'b0};
  wire [7:0] chk_q_triple = {3'd0, chk_q} + chk_q_double;
  wire [7:0] chk_q_five = {1'b0, chk_q, 2'b00} + {3'd0, chk_q};
  wire [7:0] chk_half_wide = {2'd0, chk_half};
  wire [7:0] chk_length = {1'b0, chk_half, 1'b1};
  wire chk_half_short = chk_half_wide == chk_q_double;
  wire chk_half_long = (chk_length >= chk_q_five) && (chk_half_wide <= chk_q_triple) && (chk_half <= 6'd32);
  wire chk_half_ok = chk_half_short | chk_half_long;
  wire chk_rolloff_ok = (chk_rolloff <= 9'd256) && ({chk_q, 8'd0} > (13'd256 + {4'd0, chk_rolloff}));

  always @(posedge check_clk) begin
    if (!rst_n) begin
      chk_bank_reg <= 1'b0;
      chk_ok       <= 1'b0;
    end else begin
      chk_bank_reg <= chk_bank;
      chk_ok       <= (chk_q == 5'd0) | (chk_q_range & chk_half_ok & chk_rolloff_ok);
    end
  end

  // --------------------------------------------------------------------------
  // Set of the running burst
  // --------------------------------------------------------------------------
  genvar tap;
  generate
    for (tap = 0; tap < NUM_TAPS; tap = tap + 1) begin : g_taps
      assign set_taps[tap*16+:16] = tap_reg[set_bank*NUM_TAPS+tap];
    end
  endgenerate

  assign ramp_both       = {ramp_reg[1], ramp_reg[0]};
  assign loaded_both     = {q_reg[1] != 5'd0, q_reg[0] != 5'd0};
  assign set_q           = q_reg[set_bank];
  assign set_half        = half_reg[set_bank];
  assign set_ramp        = ramp_reg[set_bank];
  assign noise_both      = {noise_shift_reg[1], noise_scale_reg[1], noise_shift_reg[0], noise_scale_reg[0]};

endmodule
