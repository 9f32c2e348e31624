// ============================================================================
// mrx_fe.v : front end with input lanes, NCO and shared derotator
// ============================================================================

`include "mrx_defs.vh"

module mrx_fe #(
    parameter integer NUM_ANT = 4
) (
    input  wire                            clk,
    input  wire                            rst_n,
    input  wire [             NUM_ANT-1:0] lane_rst_n,
    input  wire                            rst_quiet_n,
    input  wire                            scan_enable,
    input  wire                            cfg_dc_enable,
    input  wire [  `MRX_FE_DC_SHIFT_W-1:0] cfg_dc_shift,
    input  wire [`MRX_FE_POWER_LOG2_W-1:0] cfg_power_log2,
    input  wire [     `MRX_NCO_FREQ_W-1:0] cfg_nco_freq,
    output wire [          32*NUM_ANT-1:0] sts_power,
    output wire [          32*NUM_ANT-1:0] sts_dc,
    output wire [          32*NUM_ANT-1:0] sts_accepted,
    output wire [        `MRX_INDEX_W-1:0] sts_index,
    output wire [     `MRX_NCO_FREQ_W-1:0] sts_freq,
    output wire [                    31:0] sts_phase,
    output wire [             NUM_ANT-1:0] sts_running,
    output wire [             NUM_ANT-1:0] sts_joining,
    output wire [             NUM_ANT-1:0] sts_powered,
    output wire [     `MRX_NUM_EVENTS-1:0] events,
    output wire [               NUM_ANT:0] gate_en,
    input  wire [          32*NUM_ANT-1:0] s_axis_ant_tdata,
    input  wire [             NUM_ANT-1:0] s_axis_ant_tvalid,
    output wire [             NUM_ANT-1:0] s_axis_ant_tready,
    input  wire [             NUM_ANT-1:0] pm_ant_active,
    input  wire                            sync_nco_valid,
    input  wire [                    31:0] sync_nco_delta,
    output wire                            fe_valid,
    output wire [          `MRX_ANT_W-1:0] fe_ant,
    output wire [        `MRX_INDEX_W-1:0] fe_index,
    output wire [       `MRX_SAMPLE_W-1:0] fe_data,
    output wire [             NUM_ANT-1:0] fe_running
);

  // --------------------------------------------------------------------------
  // Fields and widths
  // --------------------------------------------------------------------------
  localparam integer INDEX_W = `MRX_INDEX_W;
  localparam integer ANT_W = `MRX_ANT_W;
  localparam integer TAG_W = NUM_ANT + INDEX_W + ANT_W;
  localparam integer INFLIGHT_W = 5;

  wire                  dc_enable = cfg_dc_enable;
  wire [           3:0] dc_shift = cfg_dc_shift;
  wire [           3:0] power_log2 = cfg_power_log2;
  wire [          31:0] cfg_freq = cfg_nco_freq;

  // --------------------------------------------------------------------------
  // Always-on lane control
  // --------------------------------------------------------------------------
  reg  [   NUM_ANT-1:0] active_reg;
  reg  [   INDEX_W-1:0] accepted_reg                              [0:NUM_ANT-1];
  reg  [   NUM_ANT-1:0] stall_reg;
  reg                   dc_clip_reg;

  wire [   NUM_ANT-1:0] lane_can_accept;
  wire [   NUM_ANT-1:0] lane_busy;
  wire [   NUM_ANT-1:0] lane_head_valid;
  wire [   NUM_ANT-1:0] lane_head_second;
  wire [   NUM_ANT-1:0] lane_dc_clip;
  wire [32*NUM_ANT-1:0] lane_head_data;
  wire [32*NUM_ANT-1:0] lane_power;
  wire [32*NUM_ANT-1:0] lane_dc;
  wire [   NUM_ANT-1:0] lane_pop;
  wire [   NUM_ANT-1:0] lane_gated_clk;
  wire [   NUM_ANT-1:0] lane_enable;
  wire [   NUM_ANT-1:0] lane_ready;
  wire [   NUM_ANT-1:0] active_mask;
  wire [   NUM_ANT-1:0] accept = s_axis_ant_tvalid & lane_ready;
  wire [   NUM_ANT-1:0] lane_flush = pm_ant_active & ~active_mask;
  wire [   NUM_ANT-1:0] lane_push = accept & active_mask;

  // A powered-down antenna keeps tready high so its samples are discarded.
  // The port copy is masked by the quiet reset, which falls before the lanes
  // see their reset, and the lanes take beats only by their own ready.
  assign lane_ready = lane_rst_n & (~active_mask | lane_can_accept);
  assign s_axis_ant_tready = {NUM_ANT{rst_quiet_n}} & lane_ready;

  // Power state
  // The power manager's applied mask takes its reset value (every antenna)
  // on the same edge as this unit, so active_reg takes that value in reset
  // rather than the mask from before it. The lanes powered after reset then
  // run from sample 0 without a flush, and no port output depends on the
  // pm_ant_active input within the cycle.
  always @(posedge clk) begin
    if (!rst_n) active_reg <= {NUM_ANT{1'b1}};
    else active_reg <= pm_ant_active;
  end

  assign active_mask = active_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      stall_reg   <= {NUM_ANT{1'b0}};
      dc_clip_reg <= 1'b0;
    end else begin
      stall_reg   <= s_axis_ant_tvalid & ~lane_ready;
      dc_clip_reg <= |(lane_dc_clip & active_mask);
    end
  end

  genvar lane;
  generate
    for (lane = 0; lane < NUM_ANT; lane = lane + 1) begin : g_lane
      always @(posedge clk) begin
        if (!lane_rst_n[lane]) accepted_reg[lane] <= {INDEX_W{1'b0}};
        else if (accept[lane]) accepted_reg[lane] <= accepted_reg[lane] + 1'b1;
      end

      assign lane_enable[lane] = ~lane_rst_n[lane] | lane_flush[lane] |
          (active_mask[lane] & (s_axis_ant_tvalid[lane] | lane_busy[lane] | lane_head_valid[lane]));

      mrx_clock_gate u_gate (
          .clk        (clk),
          .enable     (lane_enable[lane]),
          .test_enable(scan_enable),
          .gated_clk  (lane_gated_clk[lane])
      );

      mrx_fe_lane u_lane (
          .clk        (lane_gated_clk[lane]),
          .rst_n      (lane_rst_n[lane]),
          .flush      (lane_flush[lane]),
          .dc_enable  (dc_enable),
          .dc_shift   (dc_shift),
          .power_log2 (power_log2),
          .in_valid   (lane_push[lane]),
          .in_data    (s_axis_ant_tdata[32*lane+:32]),
          .can_accept (lane_can_accept[lane]),
          .busy       (lane_busy[lane]),
          .head_valid (lane_head_valid[lane]),
          .head_data  (lane_head_data[32*lane+:32]),
          .head_second(lane_head_second[lane]),
          .pop        (lane_pop[lane]),
          .dc_clip    (lane_dc_clip[lane]),
          .power      (lane_power[32*lane+:32]),
          .dc_estimate(lane_dc[32*lane+:32])
      );
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Shared part enable and gate
  // --------------------------------------------------------------------------
  reg [NUM_ANT-1:0] running_reg;
  reg [NUM_ANT-1:0] joining_reg;
  reg [NUM_ANT-1:0] pending_reg;
  reg stage_valid_reg;
  reg [INFLIGHT_W-1:0] inflight_reg;
  wire fe_gated_clk;

  wire fe_enable = ~rst_n | stage_valid_reg | (inflight_reg != {INFLIGHT_W{1'b0}}) |
                   (|pending_reg) | (|joining_reg) | (|(pm_ant_active ^ active_reg)) |
                   (|((running_reg | joining_reg) & ~active_reg)) | (|(lane_head_valid & active_reg));

  mrx_clock_gate u_fe_gate (
      .clk        (clk),
      .enable     (fe_enable),
      .test_enable(scan_enable),
      .gated_clk  (fe_gated_clk)
  );

  assign gate_en = {lane_enable, fe_enable};

  // --------------------------------------------------------------------------
  // Sample-period barrier
  // --------------------------------------------------------------------------
  reg [INDEX_W-1:0] next_index_reg;
  reg [INDEX_W-1:0] period_index_reg;
  reg [15:0] period_angle_reg;
  reg [31:0] phase_reg;
  reg [31:0] freq_reg;
  reg [31:0] correction_reg;
  reg [INDEX_W-1:0] head_index_reg[0:NUM_ANT-1];
  reg [NUM_ANT-1:0] behind_reg;
  reg [NUM_ANT-1:0] equal_reg;
  reg [NUM_ANT-1:0] fresh_reg;

  wire [NUM_ANT-1:0] run_mask = running_reg & active_mask;
  wire [NUM_ANT-1:0] pop_candidates = pending_reg & active_reg;
  wire [NUM_ANT-1:0] pop_lane = pop_candidates & ~(pop_candidates - 1'b1);
  wire last_pop = ((pending_reg & (pending_reg - 1'b1)) == {NUM_ANT{1'b0}});
  wire [NUM_ANT-1:0] available = pending_reg & lane_head_second | ~pending_reg & lane_head_valid;
  wire [NUM_ANT-1:0] join_now = joining_reg & active_reg & fresh_reg & equal_reg & lane_head_valid;
  wire [NUM_ANT-1:0] discard = joining_reg & active_reg & fresh_reg & behind_reg & lane_head_valid;
  wire [   NUM_ANT-1:0] ahead = joining_reg & active_reg & fresh_reg & ~behind_reg & ~equal_reg &
                          lane_head_valid;
  wire [NUM_ANT-1:0] jump_lane = ahead & ~(ahead - 1'b1);
  wire [NUM_ANT-1:0] known_ahead = fresh_reg & ~behind_reg & ~equal_reg;

  // A returning lane that lags the others holds the barrier until its sample
  // for the next period is in, so the running lanes absorb the lag
  wire hold = ((joining_reg & active_reg & ~known_ahead & ~join_now) != {NUM_ANT{1'b0}});
  wire fire = last_pop & ~hold & ((run_mask | join_now) != {NUM_ANT{1'b0}}) &
              ((run_mask & ~available) == {NUM_ANT{1'b0}});
  wire idle = (run_mask == {NUM_ANT{1'b0}}) & (pending_reg == {NUM_ANT{1'b0}});
  wire jump = ~fire & idle & (jump_lane != {NUM_ANT{1'b0}});

  reg [INDEX_W-1:0] jump_index;
  integer select;

  always @(*) begin
    jump_index = next_index_reg;
    for (select = NUM_ANT - 1; select >= 0; select = select - 1) begin
      if (jump_lane[select]) jump_index = head_index_reg[select];
    end
  end

  assign lane_pop = pop_lane | discard;

  always @(posedge fe_gated_clk) begin
    // Every lane runs after reset, as far as active_mask allows
    if (!rst_n) begin
      running_reg    <= {NUM_ANT{1'b1}};
      joining_reg    <= {NUM_ANT{1'b0}};
      pending_reg    <= {NUM_ANT{1'b0}};
      next_index_reg <= {INDEX_W{1'b0}};
      phase_reg      <= 32'd0;
      fresh_reg      <= {NUM_ANT{1'b0}};
    end else begin
      running_reg <= (run_mask | (fire ? join_now : {NUM_ANT{1'b0}}));
      joining_reg <= (joining_reg & active_reg & ~(fire ? join_now : {NUM_ANT{1'b0}})) | lane_flush;
      pending_reg <= fire ? (run_mask | join_now) : (pending_reg & active_reg & ~pop_lane);
      fresh_reg <= ~lane_flush & ~discard & {NUM_ANT{~fire & ~jump}};
      if (fire) begin
        next_index_reg <= next_index_reg + 1'b1;
        phase_reg      <= phase_reg + freq_reg;
      end else if (jump) begin
        next_index_reg <= jump_index;
      end
    end
  end

  // Period phase rounded to the derotation angle, which is minus the phase
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] angle_biased = ~phase_reg + 32'h0000_8001;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge fe_gated_clk) begin
    if (fire) begin
      period_index_reg <= next_index_reg;
      period_angle_reg <= angle_biased[31:16];
    end
  end

  // Joining lanes compare their head index with the next period
  generate
    for (lane = 0; lane < NUM_ANT; lane = lane + 1) begin : g_join
      wire [INDEX_W-1:0] distance = head_index_reg[lane] - next_index_reg;

      always @(posedge fe_gated_clk) begin
        if (lane_flush[lane])
          head_index_reg[lane] <= accepted_reg[lane] + {{(INDEX_W - 1) {1'b0}}, accept[lane]};
        else if (discard[lane]) head_index_reg[lane] <= head_index_reg[lane] + 1'b1;
        behind_reg[lane] <= distance[INDEX_W-1];
        equal_reg[lane]  <= (distance == {INDEX_W{1'b0}});
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // NCO frequency
  // --------------------------------------------------------------------------
  // These two words run on the free clock so the first period after an idle
  // stretch already advances by the current frequency.
  always @(posedge clk) begin
    if (!rst_n) begin
      correction_reg <= 32'd0;
      freq_reg       <= 32'd0;
    end else begin
      if (sync_nco_valid) correction_reg <= sync_nco_delta;
      freq_reg <= cfg_freq + correction_reg;
    end
  end

  // --------------------------------------------------------------------------
  // Lane select and derotator
  // --------------------------------------------------------------------------
  reg     [       31:0] stage_data_reg;
  reg     [  ANT_W-1:0] stage_ant_reg;
  reg     [INDEX_W-1:0] stage_index_reg;
  reg     [       15:0] stage_angle_reg;
  reg     [NUM_ANT-1:0] stage_mask_reg;
  reg     [       31:0] pop_data;
  reg     [  ANT_W-1:0] pop_ant;
  integer               pick;

  always @(*) begin
    pop_data = 32'd0;
    pop_ant  = {ANT_W{1'b0}};
    for (pick = 0; pick < NUM_ANT; pick = pick + 1) begin
      if (pop_lane[pick]) begin
        pop_data = lane_head_data[32*pick+:32];
        pop_ant  = pick[ANT_W-1:0];
      end
    end
  end

  always @(posedge fe_gated_clk) begin
    if (!rst_n) stage_valid_reg <= 1'b0;
    else stage_valid_reg <= (pop_lane != {NUM_ANT{1'b0}});
  end

  always @(posedge fe_gated_clk) begin
    if (pop_lane != {NUM_ANT{1'b0}}) begin
      stage_data_reg  <= pop_data;
      stage_ant_reg   <= pop_ant;
      stage_index_reg <= period_index_reg;
      stage_angle_reg <= period_angle_reg;
      stage_mask_reg  <= run_mask;
    end
  end

  wire             rotator_valid;
  wire [     15:0] rotator_x;
  wire [     15:0] rotator_y;
  wire [TAG_W-1:0] rotator_tag;

  /* verilator lint_off PINCONNECTEMPTY */
  mrx_cordic #(
      .WIDTH  (16),
      .ANGLE_W(16),
      .STAGES (16),
      .TAG_W  (TAG_W)
  ) u_rotator (
      .clk         (fe_gated_clk),
      .rst_n       (rst_n),
      .in_valid    (stage_valid_reg),
      .in_vectoring(1'b0),
      .in_x        (stage_data_reg[15:0]),
      .in_y        (stage_data_reg[31:16]),
      .in_angle    (stage_angle_reg),
      .in_tag      ({stage_mask_reg, stage_index_reg, stage_ant_reg}),
      .out_valid   (rotator_valid),
      .out_x       (rotator_x),
      .out_y       (rotator_y),
      .out_angle   (),
      .out_tag     (rotator_tag)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always @(posedge fe_gated_clk) begin
    if (!rst_n) inflight_reg <= {INFLIGHT_W{1'b0}};
    else
      inflight_reg <= inflight_reg + {{(INFLIGHT_W - 1) {1'b0}}, stage_valid_reg} -
                         {{(INFLIGHT_W - 1) {1'b0}}, rotator_valid};
  end

  assign fe_valid   = rotator_valid;
  assign fe_data    = {rotator_y, rotator_x};
  assign fe_ant     = rotator_tag[ANT_W-1:0];
  assign fe_index   = rotator_tag[ANT_W+:INDEX_W];
  assign fe_running = rotator_tag[ANT_W+INDEX_W+:NUM_ANT];

  // --------------------------------------------------------------------------
  // Status and events
  // --------------------------------------------------------------------------
  genvar ant;
  generate
    for (ant = 0; ant < NUM_ANT; ant = ant + 1) begin : g_status
      assign sts_accepted[32*ant+:32] = accepted_reg[ant];
    end
  endgenerate

  assign sts_power   = lane_power;
  assign sts_dc      = lane_dc;
  assign sts_index   = next_index_reg;
  assign sts_freq    = freq_reg;
  assign sts_phase   = phase_reg;
  assign sts_running = run_mask;
  assign sts_joining = joining_reg;
  assign sts_powered = active_mask;

  // Stall bits are padded to four antennas, the upper pad bits are unused
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NUM_ANT+3:0] stall_pad = {4'd0, stall_reg};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [        3:0] stall_field = stall_pad[3:0];

  assign events = {
    {(`MRX_NUM_EVENTS - `MRX_EVT_DC_CLIP - 1) {1'b0}},
    dc_clip_reg,
    {(`MRX_EVT_DC_CLIP - 4) {1'b0}},
    stall_field
  };

endmodule
