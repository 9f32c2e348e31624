// ============================================================================
// mrx_fe_checker.sv : bound assertions for mrx_fe
// ============================================================================

module mrx_fe_checker #(
    parameter integer NUM_ANT = 4
) (
    input wire               clk,
    input wire               rst_n,
    input wire               rst_quiet_n,
    input wire [32*NUM_ANT-1:0] s_axis_ant_tdata,
    input wire [NUM_ANT-1:0] s_axis_ant_tvalid,
    input wire [NUM_ANT-1:0] s_axis_ant_tready,
    input wire [NUM_ANT-1:0] pm_ant_active,
    input wire [NUM_ANT-1:0] active_mask,
    input wire [NUM_ANT-1:0] lane_pop,
    input wire [NUM_ANT-1:0] lane_head_valid,
    input wire [32*NUM_ANT-1:0] lane_head_data,
    input wire [NUM_ANT-1:0] lane_push,
    input wire [NUM_ANT-1:0] lane_flush,
    input wire [NUM_ANT-1:0] lane_busy,
    input wire [NUM_ANT-1:0] pop_lane,
    input wire [NUM_ANT-1:0] running_reg,
    input wire [NUM_ANT-1:0] joining_reg,
    input wire [  NUM_ANT:0] gate_en,
    input wire [       31:0] events,
    input wire               dc_enable,
    input wire               fe_valid,
    input wire [        1:0] fe_ant,
    input wire [       31:0] fe_index,
    input wire [NUM_ANT-1:0] fe_running,
    input wire [32*NUM_ANT-1:0] sts_power,
    input wire [32*NUM_ANT-1:0] sts_dc,
    input wire [32*NUM_ANT-1:0] sts_accepted,
    input wire [       31:0] sts_index,
    input wire [       31:0] sts_phase,
    input wire [NUM_ANT-1:0] sts_running,
    input wire [NUM_ANT-1:0] sts_joining,
    input wire [NUM_ANT-1:0] sts_powered
);

  reg        seen_reg;
  reg [31:0] last_index_reg;
  reg [ 1:0] last_ant_reg;
  reg        reset_seen = 1'b0;

  // Nothing is checked before the first reset
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  always @(posedge clk) begin
    if (!rst_n) seen_reg <= 1'b0;
    else if (fe_valid) begin
      seen_reg       <= 1'b1;
      last_index_reg <= fe_index;
      last_ant_reg   <= fe_ant;
    end
  end

  wire [31:0] index_step = fe_index - last_index_reg;

  // Reset behaviour
  assert property (@(posedge clk) !rst_n || !rst_quiet_n |-> s_axis_ant_tready == '0);
  assert property (@(posedge clk) disable iff (!reset_seen) !rst_n |=> !fe_valid);

  // Status in the first cycle after reset: the counters and results read
  // zero, and every lane runs, as the applied mask's reset value has it
  status_reset :
  assert property (@(posedge clk) disable iff (!reset_seen) $rose(rst_n) |->
      sts_power == '0 && sts_dc == '0 && sts_accepted == '0 && sts_index == '0 &&
      sts_phase == '0 && sts_joining == '0);

  lanes_after_reset :
  assert property (@(posedge clk) disable iff (!reset_seen) $rose(rst_n) |->
      sts_running == '1 && sts_powered == '1);

  // Lane FIFOs and barrier
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) (lane_pop & ~lane_head_valid) == '0);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $onehot0(pop_lane));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) (running_reg & joining_reg) == '0);

  // Output order
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      fe_valid && seen_reg |-> (index_step == 0 && fe_ant > last_ant_reg) ||
                               (index_step != 0 && !index_step[31]));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) fe_valid |-> fe_running[fe_ant]);

  // --------------------------------------------------------------------------
  // Antenna stream handshake
  // --------------------------------------------------------------------------
  localparam integer HELD_W = 5;
  localparam [HELD_W-1:0] LANE_DEPTH = 5'd16;

  genvar lane;

  // Samples a lane holds, from its own handshakes
  reg [HELD_W-1:0] held_reg[0:NUM_ANT-1];

  generate
    for (lane = 0; lane < NUM_ANT; lane = lane + 1) begin : g_held
      always @(posedge clk) begin
        if (!rst_n || lane_flush[lane]) held_reg[lane] <= {HELD_W{1'b0}};
        else
          held_reg[lane] <= held_reg[lane] + {{(HELD_W - 1) {1'b0}}, lane_push[lane]} -
              {{(HELD_W - 1) {1'b0}}, lane_pop[lane]};
      end

      // Source rules
      source_holds_valid :
      assume property (@(posedge clk) disable iff (!rst_n || !rst_quiet_n || !reset_seen)
          s_axis_ant_tvalid[lane] && !s_axis_ant_tready[lane] |=> s_axis_ant_tvalid[lane]);

      source_holds_data :
      assume property (@(posedge clk) disable iff (!rst_n || !rst_quiet_n || !reset_seen)
          s_axis_ant_tvalid[lane] && !s_axis_ant_tready[lane] |=>
          $stable(s_axis_ant_tdata[32*lane+:32]));

      // tready is low exactly while the lane is full or the core in reset
      ready_unless_full :
      assert property (@(posedge clk) disable iff (!rst_n || !rst_quiet_n || !reset_seen)
          s_axis_ant_tready[lane] == (!active_mask[lane] || held_reg[lane] < LANE_DEPTH));

      lane_never_invents :
      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
          active_mask[lane] && lane_head_valid[lane] |-> held_reg[lane] != {HELD_W{1'b0}});
    end
  endgenerate

  // One accepted sample, picked by an LFSR, leaves its lane once, in order and
  // with its data. The data is compared only when DC removal was off as the
  // sample was accepted, because the lane takes the word with the sample.
  reg [15:0] lfsr_reg;
  reg [1:0] track_ant_reg;
  reg tracked_reg;
  reg [31:0] tracked_data_reg;
  reg [HELD_W-1:0] ahead_reg;
  reg dc_on_reg;

  wire [1:0] pick_ant = lfsr_reg[5:4] % NUM_ANT;
  wire tracked_pop = tracked_reg & lane_pop[track_ant_reg] & (ahead_reg == {HELD_W{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      lfsr_reg    <= 16'hB5C3;
      tracked_reg <= 1'b0;
      ahead_reg   <= {HELD_W{1'b0}};
      dc_on_reg   <= 1'b0;
    end else begin
      lfsr_reg <= {lfsr_reg[14:0], lfsr_reg[15] ^ lfsr_reg[13] ^ lfsr_reg[12] ^ lfsr_reg[10]};
      if (tracked_reg && lane_flush[track_ant_reg]) tracked_reg <= 1'b0;
      else if (tracked_pop) tracked_reg <= 1'b0;
      else if (tracked_reg && lane_pop[track_ant_reg]) ahead_reg <= ahead_reg - 1'b1;
      else if (!tracked_reg && lane_push[pick_ant] && lfsr_reg[2:0] == 3'd0) begin
        tracked_reg      <= 1'b1;
        track_ant_reg    <= pick_ant;
        tracked_data_reg <= s_axis_ant_tdata[32*pick_ant+:32];
        ahead_reg        <= held_reg[pick_ant] - {{(HELD_W - 1) {1'b0}}, lane_pop[pick_ant]};
        dc_on_reg        <= dc_enable;
      end
    end
  end

  tracked_sample_inside :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      tracked_reg |-> ahead_reg < held_reg[track_ant_reg]);

  tracked_sample_data :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      tracked_pop && !dc_on_reg |->
      lane_head_data[32*track_ant_reg+:32] == tracked_data_reg);

  tracked_sample_leaves :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) tracked_pop);

  // Power-down and events
  generate
    for (lane = 0; lane < NUM_ANT; lane = lane + 1) begin : g_lane
      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
          !pm_ant_active[lane] && !active_mask[lane] |-> !gate_en[lane+1]);

      // Every clock that moves a sample of a powered lane, and every flush,
      // is enabled at the lane gate, and a pop at the shared gate too
      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
          lane_flush[lane] || active_mask[lane] &&
          (lane_push[lane] || lane_pop[lane] || lane_busy[lane]) |-> gate_en[lane+1]);
      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
          lane_pop[lane] |-> gate_en[0]);
      assert property (@(posedge clk) disable iff (!rst_n || !rst_quiet_n || !reset_seen)
          !active_mask[lane] |-> s_axis_ant_tready[lane]);
      assert property (@(posedge clk) disable iff (!rst_n || !rst_quiet_n || !reset_seen) $past(
          rst_n && rst_quiet_n
      ) |-> events[lane] == $past(
          s_axis_ant_tvalid[lane] && !s_axis_ant_tready[lane]
      ));
    end
  endgenerate

endmodule

module mrx_fe_lane_checker (
    input wire        clk,
    input wire        rst_n,
    input wire        lane_rst_n,
    input wire        dc_valid_reg,
    input wire [15:0] dc_out_i_reg,
    input wire [15:0] dc_out_q_reg,
    input wire [ 4:0] level,
    input wire        pop,
    input wire        head_valid
);

  reg reset_seen = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) dc_valid_reg |-> level < 5'd16);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) pop |-> head_valid);

  // Operand isolation of the power meter squares
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !dc_valid_reg && $past(lane_rst_n) |-> $stable({dc_out_i_reg, dc_out_q_reg}));

endmodule

bind mrx_fe mrx_fe_checker #(.NUM_ANT(NUM_ANT)) u_fe_checker (.*);
bind mrx_fe_lane mrx_fe_lane_checker u_lane_checker (.*);
