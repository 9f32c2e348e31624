// ============================================================================
// mrx_sync_checker.sv : bound assertions for mrx_sync
// ============================================================================

module mrx_sync_checker (
    input wire        clk,
    input wire        rst_n,
    input wire        tbl_req_valid,
    input wire [ 5:0] tbl_req_id,
    input wire        tbl_rsp_valid,
    input wire        sync_start_valid,
    input wire        sync_nco_valid,
    input wire        sync_step_valid,
    input wire [ 1:0] sync_step,
    input wire [31:0] events,
    input wire [ 3:0] state_reg,
    input wire        track_active,
    input wire [ 3:0] sts_state,
    input wire [15:0] sts_attempts,
    input wire [31:0] sts_cp_peak,
    input wire [15:0] sts_cp_magnitude,
    input wire [15:0] sts_cp_angle,
    input wire [31:0] sts_xc_peak,
    input wire [31:0] sts_xc_metric,
    input wire [17:0] sts_xc_energy,
    input wire [15:0] sts_coarse_angle,
    input wire [15:0] sts_integer_offset,
    input wire [31:0] sts_correction,
    input wire [31:0] sts_start,
    input wire [31:0] sts_track_time,
    input wire [25:0] sts_track_count,
    input wire [31:0] sts_track_freq,
    input wire [31:0] sts_track_symbol,
    input wire [31:0] sts_track_xc
);

  reg reset_seen = 1'b0;

  // Nothing is checked before the first reset
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  // Every status word reads zero in the first cycle after reset
  status_reset :
  assert property (@(posedge clk) disable iff (!reset_seen) $rose(rst_n) |->
      {sts_state, sts_attempts, sts_cp_peak, sts_cp_magnitude, sts_cp_angle, sts_xc_peak,
       sts_xc_metric, sts_xc_energy, sts_coarse_angle, sts_integer_offset, sts_correction,
       sts_start, sts_track_time, sts_track_count, sts_track_freq, sts_track_symbol,
       sts_track_xc} == '0);

  // Table answers once, two cycles after a request for its id
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      tbl_req_valid && tbl_req_id == 6'h04 |-> ##2 tbl_rsp_valid);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) tbl_rsp_valid |-> $past(
      tbl_req_valid && tbl_req_id == 6'h04, 2
  ));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      tbl_rsp_valid |=> !tbl_rsp_valid);

  // Outputs are single pulses, and a start always carries its event
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      sync_start_valid |=> !sync_start_valid);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      sync_start_valid == events[14]);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      sync_start_valid |-> sync_nco_valid);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) state_reg <= 4'd8);
  assert property (@(posedge clk) disable iff (!reset_seen) !rst_n |=> !sync_start_valid);

  // Steps and sync loss come only from tracking
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      sync_step_valid |-> sync_step == 2'b01 || sync_step == 2'b11);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      sync_step_valid |=> !sync_step_valid);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      sync_step_valid || events[9] |-> $past(track_active));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      track_active |-> $past(state_reg == 4'd7 || state_reg == 4'd8));

endmodule

module mrx_sync_cp_checker (
    input wire        clk,
    input wire        rst_n,
    input wire        s3_valid_reg,
    input wire [31:0] s3_new_reg,
    input wire [31:0] s3_old_reg,
    input wire        polar_valid,
    input wire [50:0] polar_tag
);

  reg reset_seen = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  // Operand isolation of the product and limit multipliers
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !s3_valid_reg && $past(rst_n) |-> $stable({s3_new_reg, s3_old_reg}));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !polar_valid && $past(rst_n) |-> $stable(polar_tag[47:32]));

endmodule

module mrx_sync_cp_line_checker #(
    parameter integer WORD_ADDR_W = 11
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   take,
    input wire [            1:0] take_lane,
    input wire [WORD_ADDR_W-1:0] take_word,
    input wire [WORD_ADDR_W-1:0] gather_word_reg,
    input wire                   dirty_reg,
    input wire                   fetch,
    input wire                   stage_valid,
    input wire [            2:0] land_valid_reg
);

  reg reset_seen = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  // A gather word is written before a take moves past it
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      take && take_lane != 2'd0 && dirty_reg |-> take_word == gather_word_reg);

  // Window-start fetches run only between windows
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      fetch |-> !dirty_reg);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      land_valid_reg[2] |-> !stage_valid);

endmodule

module mrx_sync_xc_checker (
    input wire           clk,
    input wire           rst_n,
    input wire           x1_valid_reg,
    input wire [2047:0]  window,
    input wire           x4_valid_reg,
    input wire [223:0]   x4_segments_reg
);

  reg reset_seen = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  // Operand isolation of the tap and square multipliers
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !x1_valid_reg && $past(rst_n) |-> $stable(window));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !x4_valid_reg && $past(rst_n) |-> $stable(x4_segments_reg));

endmodule

module mrx_sync_freq_checker (
    input wire        clk,
    input wire        rst_n,
    input wire        pair_valid_reg,
    input wire [13:0] pair_early_re_reg,
    input wire [13:0] pair_early_im_reg,
    input wire [13:0] pair_late_re_reg,
    input wire [13:0] pair_late_im_reg,
    input wire [ 2:0] freq_state_reg,
    input wire [15:0] energy_operand_reg
);

  reg reset_seen = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  // Operand isolation of the cross and limit multipliers
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !pair_valid_reg && $past(rst_n) |-> $stable(
      {pair_early_re_reg, pair_early_im_reg, pair_late_re_reg, pair_late_im_reg}
  ));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      freq_state_reg != 3'd1 && $past(rst_n) |-> $stable(energy_operand_reg));

endmodule

bind mrx_sync mrx_sync_checker u_sync_checker (.*);
bind mrx_sync_cp mrx_sync_cp_checker u_cp_checker (.*);
bind mrx_sync_cp_line mrx_sync_cp_line_checker #(.WORD_ADDR_W(WORD_ADDR_W)) u_line_checker (.*);
bind mrx_sync_xc mrx_sync_xc_checker u_xc_checker (.*);
bind mrx_sync_freq mrx_sync_freq_checker u_freq_checker (.*);
