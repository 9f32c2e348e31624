// ============================================================================
// mrx_ctl_agc.v : gain word updates from the front-end power meters
// ============================================================================

module mrx_ctl_agc #(
    parameter integer NUM_ANT = 4
) (
    input wire clk,
    input wire rst_n,

    // Firmware settings
    input wire        enable,
    input wire [ 7:0] step,
    input wire [ 7:0] gain_min,
    input wire [ 7:0] gain_max,
    input wire [31:0] level_low,
    input wire [31:0] level_high,
    input wire [23:0] period,
    input wire        gain_write,
    input wire [ 7:0] gain_wdata,

    // Triggers and measurements
    input wire                  running,
    input wire                  frame_end,
    input wire [   NUM_ANT-1:0] applied,
    input wire [32*NUM_ANT-1:0] power_words,

    output wire [ 7:0] gain,
    output wire [31:0] level
);

  localparam integer MAX_ANT = 4;

  // --------------------------------------------------------------------------
  // Level: largest power of the powered antennas
  // --------------------------------------------------------------------------
  reg     [31:0] power_reg      [0:MAX_ANT-1];
  reg     [31:0] pair_max_reg   [        0:1];
  reg     [31:0] level_reg;
  reg            above_reg;
  reg            below_reg;
  reg     [31:0] level_held_reg;

  integer        a;

  always @(posedge clk) begin
    for (a = 0; a < MAX_ANT; a = a + 1) begin
      if (a < NUM_ANT && applied[a%NUM_ANT]) power_reg[a] <= power_words[32*(a%NUM_ANT)+:32];
      else power_reg[a] <= 32'd0;
    end
    pair_max_reg[0] <= (power_reg[0] > power_reg[1]) ? power_reg[0] : power_reg[1];
    pair_max_reg[1] <= (power_reg[2] > power_reg[3]) ? power_reg[2] : power_reg[3];
    level_reg <= (pair_max_reg[0] > pair_max_reg[1]) ? pair_max_reg[0] : pair_max_reg[1];
    above_reg <= level_reg > level_high;
    below_reg <= level_reg < level_low;
    level_held_reg <= level_reg;
  end

  // --------------------------------------------------------------------------
  // Acquisition period
  // --------------------------------------------------------------------------
  reg  [23:0] acq_count_reg;
  reg         acq_tick_reg;

  wire        acquiring = enable & ~running & (period != 24'd0);
  wire [23:0] acq_count_next = acq_count_reg + 24'd1;
  wire        acq_tick = acquiring & (acq_count_next == period);

  always @(posedge clk) begin
    if (!rst_n) begin
      acq_count_reg <= 24'd0;
      acq_tick_reg  <= 1'b0;
    end else begin
      acq_tick_reg <= acq_tick;
      if (!acquiring || acq_tick) acq_count_reg <= 24'd0;
      else acq_count_reg <= acq_count_next;
    end
  end

  // --------------------------------------------------------------------------
  // Update
  // --------------------------------------------------------------------------
  reg  [ 7:0] gain_reg;
  reg         move_reg;
  reg  [ 9:0] moved_reg;
  reg  [31:0] level_out_reg;

  wire        trigger = enable & (frame_end | acq_tick_reg);
  wire [ 9:0] gain_wide = {2'b00, gain_reg};
  wire [ 9:0] step_wide = {2'b00, step};
  wire [ 9:0] min_wide = {2'b00, gain_min};
  wire [ 9:0] max_wide = {2'b00, gain_max};
  wire [ 9:0] raised = (moved_reg[9] || moved_reg < min_wide) ? min_wide : moved_reg;
  wire [ 7:0] clamped = (raised > max_wide) ? gain_max : raised[7:0];

  // A firmware write cancels an update still in flight
  always @(posedge clk) begin
    if (!rst_n) begin
      move_reg      <= 1'b0;
      moved_reg     <= 10'd0;
      level_out_reg <= 32'd0;
    end else begin
      move_reg <= trigger & (above_reg | below_reg) & ~gain_write;
      if (above_reg) moved_reg <= gain_wide - step_wide;
      else moved_reg <= gain_wide + step_wide;
      if (trigger) level_out_reg <= level_held_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) gain_reg <= 8'd0;
    else if (gain_write) gain_reg <= gain_wdata;
    else if (move_reg) gain_reg <= clamped;
  end

  assign gain  = gain_reg;
  assign level = level_out_reg;

endmodule
