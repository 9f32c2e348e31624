// ============================================================================
// mrx_tfit_snr.v : signal and residual power per antenna
// ============================================================================

module mrx_tfit_snr (
    input  wire        clk,
    input  wire        rst_n,
    // streams written to the stream buffer
    input  wire        stream_valid,
    input  wire        stream_written,
    input  wire [ 1:0] stream_ant,
    input  wire [31:0] stream_value,
    // unscaled residual of one stream, in squared LSBs
    input  wire        resid_add,
    input  wire [ 1:0] resid_ant,
    input  wire [31:0] resid_lsb,
    // end of an antenna job
    input  wire        job_end,
    input  wire [ 1:0] job_end_ant,
    // report to mrx_ctl
    output reg         tfit_snr_valid,
    output reg  [ 1:0] tfit_snr_ant,
    output reg  [31:0] tfit_snr_signal,
    output reg  [31:0] tfit_snr_resid,
    output wire        busy
);

  // Signal power of the written stream values and the unscaled residual, both
  // in squared LSBs, summed per antenna. The job end follows the antenna's last
  // stream down the residual pipeline, so the sums are complete when it leaves.
  localparam integer SNR_STAGES = 13;

  wire              value_enable = stream_valid & stream_written;

  reg               value_valid_reg;
  reg signed [15:0] value_i_reg;
  reg signed [15:0] value_q_reg;
  reg        [ 1:0] value_ant_reg;
  reg        [31:0] power_i_reg;
  reg        [31:0] power_q_reg;
  reg               power_valid_reg;
  reg        [ 1:0] power_ant_reg;
  reg        [31:0] power_reg;
  reg               power_sum_valid_reg;
  reg        [ 1:0] power_sum_ant_reg;

  // The square operands hold while no stream is written
  always @(posedge clk) begin
    if (!rst_n) begin
      value_valid_reg     <= 1'b0;
      power_valid_reg     <= 1'b0;
      power_sum_valid_reg <= 1'b0;
    end else begin
      value_valid_reg     <= value_enable;
      power_valid_reg     <= value_valid_reg;
      power_sum_valid_reg <= power_valid_reg;
    end
    if (value_enable) begin
      value_i_reg   <= stream_value[15:0];
      value_q_reg   <= stream_value[31:16];
      value_ant_reg <= stream_ant;
    end
    power_i_reg       <= value_i_reg * value_i_reg;
    power_q_reg       <= value_q_reg * value_q_reg;
    power_ant_reg     <= value_ant_reg;
    power_reg         <= power_i_reg + power_q_reg;
    power_sum_ant_reg <= power_ant_reg;
  end

  reg [SNR_STAGES:1] end_reg;
  reg [1:0] end_ant_reg[1:SNR_STAGES];
  reg [31:0] signal_sum_reg[0:3];
  reg [31:0] resid_sum_reg[0:3];
  reg [3:0] resid_seen_reg;
  integer end_stage;

  wire [1:0] end_ant = end_ant_reg[SNR_STAGES];
  wire [32:0] signal_next = {1'b0, signal_sum_reg[power_sum_ant_reg]} + {1'b0, power_reg};
  wire [32:0] resid_next = {1'b0, resid_sum_reg[resid_ant]} + {1'b0, resid_lsb};

  always @(posedge clk) begin
    if (!rst_n) begin
      end_reg        <= {SNR_STAGES{1'b0}};
      resid_seen_reg <= 4'd0;
      tfit_snr_valid <= 1'b0;
    end else begin
      end_reg        <= {end_reg[SNR_STAGES-1:1], job_end};
      tfit_snr_valid <= end_reg[SNR_STAGES] & resid_seen_reg[end_ant];
      if (end_reg[SNR_STAGES]) resid_seen_reg[end_ant] <= 1'b0;
      if (resid_add) resid_seen_reg[resid_ant] <= 1'b1;
    end
    end_ant_reg[1] <= job_end_ant;
    for (end_stage = 2; end_stage <= SNR_STAGES; end_stage = end_stage + 1)
    end_ant_reg[end_stage] <= end_ant_reg[end_stage-1];
  end

  // A job end and a stream of the same antenna never meet, because a symbol
  // drains before the next one starts.
  always @(posedge clk) begin
    if (!rst_n) begin
      signal_sum_reg[0] <= 32'd0;
      signal_sum_reg[1] <= 32'd0;
      signal_sum_reg[2] <= 32'd0;
      signal_sum_reg[3] <= 32'd0;
      resid_sum_reg[0]  <= 32'd0;
      resid_sum_reg[1]  <= 32'd0;
      resid_sum_reg[2]  <= 32'd0;
      resid_sum_reg[3]  <= 32'd0;
    end else begin
      if (end_reg[SNR_STAGES]) begin
        signal_sum_reg[end_ant] <= 32'd0;
        resid_sum_reg[end_ant]  <= 32'd0;
      end
      if (power_sum_valid_reg)
        signal_sum_reg[power_sum_ant_reg] <= signal_next[32] ? 32'hffff_ffff : signal_next[31:0];
      if (resid_add)
        resid_sum_reg[resid_ant] <= resid_next[32] ? 32'hffff_ffff : resid_next[31:0];
    end
    if (end_reg[SNR_STAGES]) begin
      tfit_snr_ant    <= end_ant;
      tfit_snr_signal <= signal_sum_reg[end_ant];
      tfit_snr_resid  <= resid_sum_reg[end_ant];
    end
  end

  assign busy = (|end_reg) | value_valid_reg | power_valid_reg | power_sum_valid_reg | tfit_snr_valid;

endmodule
