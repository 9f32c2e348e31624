// ============================================================================
// mrx_fe_axis_harness.sv : AXI4-Stream input proof harness for mrx_fe
// ============================================================================

`include "mrx_defs.vh"

module mrx_fe_axis_harness (
    input wire                         clk,
    input wire                         rst_request,
    input wire [  `MRX_FE_DC_SHIFT_W-1:0] cfg_dc_shift,
    input wire [`MRX_FE_POWER_LOG2_W-1:0] cfg_power_log2,
    input wire [     `MRX_NCO_FREQ_W-1:0] cfg_nco_freq,
    input wire                         scan_enable,
    input wire [                  1:0] payload,
    input wire [                  1:0] s_axis_ant_tvalid,
    input wire [                  1:0] pm_ant_active,
    input wire                         sync_nco_valid,
    input wire [                 31:0] sync_nco_delta
);

  localparam integer NUM_ANT = 2;

  // --------------------------------------------------------------------------
  // Reset for the first two clocks, then at will
  // --------------------------------------------------------------------------
  reg [1:0] init_reg = 2'd0;

  always @(posedge clk) if (init_reg != 2'd3) init_reg <= init_reg + 2'd1;

  wire rst_n = (init_reg == 2'd3) & ~rst_request;

  // --------------------------------------------------------------------------
  // Design under proof
  // --------------------------------------------------------------------------
  // The lanes never branch on sample data, so a one-bit payload per antenna
  // shows loss, duplication and reordering as well as the full word would.
  // DC removal is held off, which makes a lane pass its samples unchanged.
  wire [63:0] s_axis_ant_tdata = {31'd0, payload[1], 31'd0, payload[0]};

  /* verilator lint_off PINCONNECTEMPTY */
  mrx_fe #(
      .NUM_ANT(NUM_ANT)
  ) u_fe (
      .clk              (clk),
      .rst_n            (rst_n),
      .lane_rst_n       ({NUM_ANT{rst_n}}),
      .rst_quiet_n      (rst_n),
      .scan_enable      (scan_enable),
      .cfg_dc_enable    (1'b0),
      .cfg_dc_shift     (cfg_dc_shift),
      .cfg_power_log2   (cfg_power_log2),
      .cfg_nco_freq     (cfg_nco_freq),
      .sts_power        (),
      .sts_dc           (),
      .sts_accepted     (),
      .sts_index        (),
      .sts_freq         (),
      .sts_phase        (),
      .sts_running      (),
      .sts_joining      (),
      .sts_powered      (),
      .events           (),
      .gate_en          (),
      .s_axis_ant_tdata (s_axis_ant_tdata),
      .s_axis_ant_tvalid(s_axis_ant_tvalid),
      .s_axis_ant_tready(),
      .pm_ant_active    (pm_ant_active),
      .sync_nco_valid   (sync_nco_valid),
      .sync_nco_delta   (sync_nco_delta),
      .fe_valid         (),
      .fe_ant           (),
      .fe_index         (),
      .fe_data          (),
      .fe_running       ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

endmodule

// ============================================================================
// Properties, bound into mrx_fe
// ============================================================================

module mrx_fe_axis_props #(
    parameter integer NUM_ANT = 2
) (
    input wire                         clk,
    input wire                         rst_n,
    input wire [       32*NUM_ANT-1:0] s_axis_ant_tdata,
    input wire [          NUM_ANT-1:0] s_axis_ant_tvalid,
    input wire [          NUM_ANT-1:0] s_axis_ant_tready,
    input wire [          NUM_ANT-1:0] active_mask,
    input wire [          NUM_ANT-1:0] lane_push,
    input wire [          NUM_ANT-1:0] lane_pop,
    input wire [          NUM_ANT-1:0] lane_flush,
    input wire [          NUM_ANT-1:0] lane_head_valid,
    input wire [       32*NUM_ANT-1:0] lane_head_data,
    input wire [          NUM_ANT-1:0] lane_enable,
    input wire                         fe_enable,
    input wire [          NUM_ANT-1:0] pending_reg
);

  localparam integer HELD_W = 5;
  localparam [HELD_W-1:0] LANE_DEPTH = 5'd16;

  // The tracked antenna starts arbitrary and never changes. Its tracked
  // sample is the only one it accepts with a payload of 1.
  reg track_ant;

  always @(posedge clk) track_ant <= track_ant;

  reg reset_seen_reg = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen_reg <= 1'b1;

  // --------------------------------------------------------------------------
  // Source rules
  // --------------------------------------------------------------------------
  reg [NUM_ANT-1:0] stalled_reg = {NUM_ANT{1'b0}};
  reg [32*NUM_ANT-1:0] stalled_data_reg;

  always @(posedge clk) begin
    stalled_reg      <= {NUM_ANT{rst_n}} & s_axis_ant_tvalid & ~s_axis_ant_tready;
    stalled_data_reg <= s_axis_ant_tdata;
  end

  genvar a;
  generate
    for (a = 0; a < NUM_ANT; a = a + 1) begin : g_source
      always @(posedge clk) begin
        if (rst_n && stalled_reg[a]) begin
          assume (s_axis_ant_tvalid[a]);
          assume (s_axis_ant_tdata[32*a+:32] == stalled_data_reg[32*a+:32]);
        end
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Reference occupancy of every lane
  // --------------------------------------------------------------------------
  reg [HELD_W-1:0] held_reg[0:NUM_ANT-1];

  generate
    for (a = 0; a < NUM_ANT; a = a + 1) begin : g_held
      always @(posedge clk) begin
        if (!rst_n || lane_flush[a]) held_reg[a] <= {HELD_W{1'b0}};
        else
          held_reg[a] <= held_reg[a] + {{(HELD_W - 1) {1'b0}}, lane_push[a]} -
              {{(HELD_W - 1) {1'b0}}, lane_pop[a]};
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // One tracked sample
  // --------------------------------------------------------------------------
  reg               tracked_reg;
  reg               done_reg;
  reg [HELD_W-1:0]  ahead_reg;

  wire              push = lane_push[track_ant];
  wire              pop = lane_pop[track_ant];
  wire [HELD_W-1:0] held = held_reg[track_ant];
  wire              tracked_pop = tracked_reg & pop & (ahead_reg == {HELD_W{1'b0}});
  wire              discarded = !rst_n | lane_flush[track_ant];
  wire              marked = s_axis_ant_tdata[32*track_ant];

  always @(posedge clk) begin
    if (!reset_seen_reg || discarded) begin
      tracked_reg <= 1'b0;
      ahead_reg <= {HELD_W{1'b0}};
    end else begin
      if (tracked_pop) begin
        tracked_reg <= 1'b0;
        done_reg <= 1'b1;
      end else if (tracked_reg && pop) begin
        ahead_reg <= ahead_reg - 1'b1;
      end
      if (push && marked && !tracked_reg && !done_reg) begin
        tracked_reg <= 1'b1;
        ahead_reg <= held - {{(HELD_W - 1) {1'b0}}, pop};
      end
    end
    if (!reset_seen_reg) done_reg <= 1'b0;
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  generate
    for (a = 0; a < NUM_ANT; a = a + 1) begin : g_ready
      always @(posedge clk) begin
        if (reset_seen_reg) begin
          // tready is low exactly while the lane is full or the core in reset
          if (!rst_n) assert (!s_axis_ant_tready[a]);
          else assert (s_axis_ant_tready[a] == (!active_mask[a] || held_reg[a] < LANE_DEPTH));

          // A lane never shows a sample it has not accepted
          if (rst_n && active_mask[a] && lane_head_valid[a]) assert (held_reg[a] != 5'd0);
          if (rst_n) assert (held_reg[a] <= LANE_DEPTH);
        end
      end
    end
  endgenerate

  // Only one sample of the tracked antenna carries a payload of 1
  always @(posedge clk) begin
    if (tracked_reg || done_reg) assume (!(push && marked));
  end

  // Every clock that moves a sample into, through or out of a powered lane,
  // and every flush, is enabled at both gates, so the open gates of the proof
  // hide no update. A powered-down lane is frozen on purpose, and its content
  // is flushed before it runs again.
  generate
    for (a = 0; a < NUM_ANT; a = a + 1) begin : g_gate
      always @(posedge clk) begin
        if (reset_seen_reg && (!rst_n || lane_flush[a] ||
                               active_mask[a] && (lane_push[a] || lane_pop[a] ||
                               mrx_fe.g_lane[a].u_lane.input_valid_reg ||
                               mrx_fe.g_lane[a].u_lane.dc_valid_reg)))
          assert (lane_enable[a]);
        if (reset_seen_reg && lane_pop[a]) assert (fe_enable);
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Lane invariants
  // --------------------------------------------------------------------------
  // These are proved with the properties.
  // They place every held sample of a lane at a position counted from the
  // FIFO head, which lets the unbounded engine close the tracking argument.
  localparam integer POSITIONS = 18;

  generate
    for (a = 0; a < NUM_ANT; a = a + 1) begin : g_invariant
      wire [HELD_W-1:0] level = mrx_fe.g_lane[a].u_lane.level;
      wire input_valid = mrx_fe.g_lane[a].u_lane.input_valid_reg;
      wire dc_valid = mrx_fe.g_lane[a].u_lane.dc_valid_reg;
      wire [4:0] read_ptr = mrx_fe.g_lane[a].u_lane.u_fifo.read_ptr_reg;
      wire [5:0] occupancy = {1'b0, level} + {5'd0, input_valid} + {5'd0, dc_valid};
      reg [POSITIONS-1:0] payload_at;
      integer position;

      // Payload bit of every held sample, oldest first: FIFO, DC stage, input register
      always @* begin
        payload_at = {POSITIONS{1'b0}};
        for (position = 0; position < 16; position = position + 1)
          payload_at[position] = mrx_fe.g_lane[a].u_lane.u_fifo.storage[read_ptr[3:0] + position][0];
        payload_at[level] = dc_valid ? mrx_fe.g_lane[a].u_lane.dc_out_i_reg[0] :
            mrx_fe.g_lane[a].u_lane.input_i_reg[0];
        payload_at[level+1] = mrx_fe.g_lane[a].u_lane.input_i_reg[0];
      end

      always @(posedge clk) begin
        if (reset_seen_reg && rst_n) begin
          assert ({1'b0, held_reg[a]} == occupancy);
          assert (level <= LANE_DEPTH);
          if (pending_reg[a] && active_mask[a]) assert (level != 5'd0);
          for (position = 0; position < POSITIONS; position = position + 1) begin
            if (track_ant == a && position < occupancy)
              assert (payload_at[position] == (tracked_reg && position == ahead_reg));
          end
        end
      end
    end
  endgenerate

  // The tracked sample stays in its lane and leaves once, in order, with its data
  always @(posedge clk) begin
    if (reset_seen_reg && rst_n) begin
      if (tracked_reg) assert (ahead_reg < held);
      if (pop) assert (lane_head_data[32*track_ant] == tracked_pop);
      if (done_reg) assert (!tracked_reg);

      // A full lane and the tracked sample leaving it are both reachable
      cover (active_mask[track_ant] && !s_axis_ant_tready[track_ant]);
      cover (tracked_pop && held == LANE_DEPTH);
    end
  end

endmodule

bind mrx_fe mrx_fe_axis_props #(.NUM_ANT(NUM_ANT)) u_axis_props (.*);
