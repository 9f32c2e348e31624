// ============================================================================
// mrx_ctl_power.v : power manager registers, RF outputs and power states
// ============================================================================

`include "mrx_defs.vh"

module mrx_ctl_power #(
    parameter integer NUM_ANT = 4
) (
    input wire clk,
    input wire rst_n,

    // Register access
    input  wire                    wr_en,
    input  wire [`MRX_PADDR_W-1:0] wr_addr,
    input  wire [            31:0] wr_data,
    input  wire [`MRX_PADDR_W-1:0] rd_addr,
    output reg  [            31:0] rd_data,
    output reg                     rd_hit,

    // Measurements and timing
    input wire                  running,
    input wire                  frame_end,
    input wire [32*NUM_ANT-1:0] power_words,
    input wire [   NUM_ANT-1:0] cp_ant_hold,
    input wire                  cp_sym_start,
    input wire                  tfit_snr_valid,
    input wire [           1:0] tfit_snr_ant,
    input wire [          31:0] tfit_snr_signal,
    input wire [          31:0] tfit_snr_resid,

    // RF and power states
    output wire [        7:0] rf_gain,
    output wire [NUM_ANT-1:0] rf_ant_en,
    output wire [NUM_ANT-1:0] pm_ant_request,
    output wire [NUM_ANT-1:0] pm_ant_active
);

  // --------------------------------------------------------------------------
  // Address map
  // --------------------------------------------------------------------------
  localparam [`MRX_PADDR_W-1:0] RF_GAIN_ADDR = 24'h000030;
  localparam [`MRX_PADDR_W-1:0] RF_ANT_EN_ADDR = 24'h000034;
  localparam [`MRX_PADDR_W-1:0] ANT_ACTIVE_ADDR = 24'h000038;
  localparam [`MRX_PADDR_W-1:0] ANT_STATUS_ADDR = 24'h00003C;
  localparam [`MRX_PADDR_W-1:0] AGC_CTRL_ADDR = 24'h0000C0;
  localparam [`MRX_PADDR_W-1:0] AGC_LIMIT_ADDR = 24'h0000C4;
  localparam [`MRX_PADDR_W-1:0] AGC_LOW_ADDR = 24'h0000C8;
  localparam [`MRX_PADDR_W-1:0] AGC_HIGH_ADDR = 24'h0000CC;
  localparam [`MRX_PADDR_W-1:0] AGC_PERIOD_ADDR = 24'h0000D0;
  localparam [`MRX_PADDR_W-1:0] AGC_LEVEL_ADDR = 24'h0000D4;
  localparam [`MRX_PADDR_W-1:0] ANT_SEL_ADDR = 24'h0000D8;
  localparam [`MRX_PADDR_W-1:0] ANT_PROBE_ADDR = 24'h0000DC;
  localparam [`MRX_PADDR_W-1:0] ANT_SNR_BASE = 24'h0000E0;

  localparam integer MAX_ANT = 4;

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  reg  [NUM_ANT-1:0] rf_ant_en_cfg_reg;
  reg  [NUM_ANT-1:0] allowed_reg;
  reg                agc_enable_reg;
  reg  [        7:0] agc_step_reg;
  reg  [        7:0] agc_min_reg;
  reg  [        7:0] agc_max_reg;
  reg  [       31:0] agc_low_reg;
  reg  [       31:0] agc_high_reg;
  reg  [       23:0] agc_period_reg;
  reg                sel_enable_reg;
  reg  [        2:0] sel_min_reg;
  reg  [        3:0] sel_hyst_reg;
  reg  [       15:0] probe_interval_reg;
  reg  [       15:0] probe_period_reg;

  wire               gain_write = wr_en & (wr_addr == RF_GAIN_ADDR);

  always @(posedge clk) begin
    if (!rst_n) begin
      rf_ant_en_cfg_reg  <= {NUM_ANT{1'b0}};
      allowed_reg        <= {NUM_ANT{1'b1}};
      agc_enable_reg     <= 1'b0;
      agc_step_reg       <= 8'd0;
      agc_min_reg        <= 8'd0;
      agc_max_reg        <= 8'hFF;
      agc_low_reg        <= 32'd0;
      agc_high_reg       <= 32'd0;
      agc_period_reg     <= 24'd0;
      sel_enable_reg     <= 1'b0;
      sel_min_reg        <= 3'd0;
      sel_hyst_reg       <= 4'd0;
      probe_interval_reg <= 16'd0;
      probe_period_reg   <= 16'd0;
    end else if (wr_en) begin
      case (wr_addr)
        RF_ANT_EN_ADDR: rf_ant_en_cfg_reg <= wr_data[NUM_ANT-1:0];
        ANT_ACTIVE_ADDR: allowed_reg <= wr_data[NUM_ANT-1:0];
        AGC_CTRL_ADDR: begin
          agc_enable_reg <= wr_data[0];
          agc_step_reg   <= wr_data[15:8];
        end
        AGC_LIMIT_ADDR: begin
          agc_min_reg <= wr_data[7:0];
          agc_max_reg <= wr_data[15:8];
        end
        AGC_LOW_ADDR: agc_low_reg <= wr_data;
        AGC_HIGH_ADDR: agc_high_reg <= wr_data;
        AGC_PERIOD_ADDR: agc_period_reg <= wr_data[23:0];
        ANT_SEL_ADDR: begin
          sel_enable_reg <= wr_data[0];
          sel_min_reg    <= wr_data[6:4];
          sel_hyst_reg   <= wr_data[11:8];
        end
        ANT_PROBE_ADDR: begin
          probe_interval_reg <= wr_data[15:0];
          probe_period_reg   <= wr_data[31:16];
        end
        default: ;
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // AGC and antenna selection
  // --------------------------------------------------------------------------
  wire [           7:0] gain;
  wire [          31:0] agc_level;
  wire [   NUM_ANT-1:0] request;
  wire [   NUM_ANT-1:0] selected;
  wire                  probing;
  wire [32*NUM_ANT-1:0] snr_signal_words;
  wire [32*NUM_ANT-1:0] snr_resid_words;
  reg  [   NUM_ANT-1:0] applied_reg;
  reg  [   NUM_ANT-1:0] rf_ant_en_reg;

  mrx_ctl_agc #(
      .NUM_ANT(NUM_ANT)
  ) u_agc (
      .clk        (clk),
      .rst_n      (rst_n),
      .enable     (agc_enable_reg),
      .step       (agc_step_reg),
      .gain_min   (agc_min_reg),
      .gain_max   (agc_max_reg),
      .level_low  (agc_low_reg),
      .level_high (agc_high_reg),
      .period     (agc_period_reg),
      .gain_write (gain_write),
      .gain_wdata (wr_data[7:0]),
      .running    (running),
      .frame_end  (frame_end),
      .applied    (applied_reg),
      .power_words(power_words),
      .gain       (gain),
      .level      (agc_level)
  );

  mrx_ctl_antsel #(
      .NUM_ANT(NUM_ANT)
  ) u_antsel (
      .clk           (clk),
      .rst_n         (rst_n),
      .sel_enable    (sel_enable_reg),
      .min_active    (sel_min_reg),
      .hyst          (sel_hyst_reg),
      .probe_interval(probe_interval_reg),
      .probe_period  (probe_period_reg),
      .allowed       (allowed_reg),
      .sym_start     (cp_sym_start),
      .snr_valid     (tfit_snr_valid),
      .snr_ant       (tfit_snr_ant),
      .snr_signal    (tfit_snr_signal),
      .snr_resid     (tfit_snr_resid),
      .request       (request),
      .selected      (selected),
      .probing       (probing),
      .signal_words  (snr_signal_words),
      .resid_words   (snr_resid_words)
  );

  // An antenna stays powered while mrx_cp still needs its samples
  always @(posedge clk) begin
    if (!rst_n) begin
      applied_reg   <= {NUM_ANT{1'b1}};
      rf_ant_en_reg <= {NUM_ANT{1'b0}};
    end else begin
      applied_reg   <= request | cp_ant_hold;
      rf_ant_en_reg <= rf_ant_en_cfg_reg & applied_reg;
    end
  end

  assign rf_gain        = gain;
  assign rf_ant_en      = rf_ant_en_reg;
  assign pm_ant_request = request;
  assign pm_ant_active  = applied_reg;

  // --------------------------------------------------------------------------
  // Read port
  // --------------------------------------------------------------------------
  // Masks are padded to four antennas, the upper pad bits are unused
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MAX_ANT+NUM_ANT-1:0] request_pad = {{MAX_ANT{1'b0}}, request};
  wire [MAX_ANT+NUM_ANT-1:0] applied_pad = {{MAX_ANT{1'b0}}, applied_reg};
  wire [MAX_ANT+NUM_ANT-1:0] selected_pad = {{MAX_ANT{1'b0}}, selected};
  wire [MAX_ANT+NUM_ANT-1:0] rf_ant_en_pad = {{MAX_ANT{1'b0}}, rf_ant_en_cfg_reg};
  wire [MAX_ANT+NUM_ANT-1:0] allowed_pad = {{MAX_ANT{1'b0}}, allowed_reg};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [1:0] snr_ant = rd_addr[4:3];
  wire snr_hit = (rd_addr[23:5] == ANT_SNR_BASE[23:5]) & (rd_addr[1:0] == 2'd0);
  wire [32*MAX_ANT-1:0] signal_pad = {{(32 * (MAX_ANT - NUM_ANT)) {1'b0}}, snr_signal_words};
  wire [32*MAX_ANT-1:0] resid_pad = {{(32 * (MAX_ANT - NUM_ANT)) {1'b0}}, snr_resid_words};
  wire [31:0] snr_word = rd_addr[2] ? resid_pad[32*snr_ant+:32] : signal_pad[32*snr_ant+:32];

  always @(*) begin
    rd_hit  = 1'b1;
    rd_data = 32'd0;
    case (rd_addr)
      RF_GAIN_ADDR: rd_data[7:0] = gain;
      RF_ANT_EN_ADDR: rd_data[MAX_ANT-1:0] = rf_ant_en_pad[MAX_ANT-1:0];
      ANT_ACTIVE_ADDR: rd_data[MAX_ANT-1:0] = allowed_pad[MAX_ANT-1:0];
      ANT_STATUS_ADDR: begin
        rd_data[3:0]  = request_pad[MAX_ANT-1:0];
        rd_data[7:4]  = applied_pad[MAX_ANT-1:0];
        rd_data[11:8] = selected_pad[MAX_ANT-1:0];
        rd_data[16]   = probing;
      end
      AGC_CTRL_ADDR: rd_data[15:0] = {agc_step_reg, 7'd0, agc_enable_reg};
      AGC_LIMIT_ADDR: rd_data[15:0] = {agc_max_reg, agc_min_reg};
      AGC_LOW_ADDR: rd_data = agc_low_reg;
      AGC_HIGH_ADDR: rd_data = agc_high_reg;
      AGC_PERIOD_ADDR: rd_data[23:0] = agc_period_reg;
      AGC_LEVEL_ADDR: rd_data = agc_level;
      ANT_SEL_ADDR: rd_data[11:0] = {sel_hyst_reg, 1'b0, sel_min_reg, 3'd0, sel_enable_reg};
      ANT_PROBE_ADDR: rd_data = {probe_period_reg, probe_interval_reg};
      default: begin
        if (snr_hit) rd_data = snr_word;
        else rd_hit = 1'b0;
      end
    endcase
  end

endmodule
