// ============================================================================
// mrx_ctl_bridge_checker.sv : four-phase handshake assertions
// ============================================================================

module mrx_ctl_bridge_checker (
    input logic pclk,
    input logic presetn,
    input logic clk,
    input logic rst_n,
    input logic rst_quiet_n,
    input logic req_reg,
    input logic ack_reg,
    input logic can_raise,
    input logic ack_pclk,
    input logic core_reset_pclk,
    input logic core_echo_reg,
    input logic pready_reg,
    input logic req_core,
    input logic apb_reset_core,
    input logic core_echo_core,
    input logic core_reset_reg,
    input logic reset_pending_reg,
    input logic armed_reg,
    input logic busy_reg,
    input logic discard_reg,
    input logic accept,
    input logic core_rsp_valid
);

  // Checks start at the first reset, because the simulator starts from random state
  logic apb_started = 1'b0;
  always @(posedge pclk) if (!presetn) apb_started <= 1'b1;
  logic core_started = 1'b0;
  always @(posedge clk) if (!rst_n) core_started <= 1'b1;

  // --------------------------------------------------------------------------
  // APB side
  // --------------------------------------------------------------------------
  a_raise_only_when_idle :
  assert property (@(posedge pclk) disable iff (!presetn || !apb_started) $rose(
      req_reg
  ) |-> $past(
      can_raise
  ));

  a_drop_only_on_answer :
  assert property (@(posedge pclk) disable iff (!presetn || !apb_started) $fell(
      req_reg
  ) |-> $past(
      ack_pclk || core_reset_pclk || !presetn
  ));

  a_echo_without_request :
  assert property (@(posedge pclk) disable iff (!presetn || !apb_started) core_echo_reg |-> !req_reg);

  a_echo_after_indication :
  assert property (@(posedge pclk) disable iff (!presetn || !apb_started) $rose(
      core_echo_reg
  ) |-> $past(
      core_reset_pclk && !req_reg
  ));

  // A request that meets the indication without an acknowledge is withdrawn,
  // and the transfer goes on waiting
  a_withdraw_keeps_transfer :
  assert property (@(posedge pclk) disable iff (!presetn || !apb_started) $fell(
      req_reg
  ) && !$past(
      ack_pclk
  ) |-> !pready_reg);

  a_pready_one_cycle :
  assert property (@(posedge pclk) disable iff (!presetn || !apb_started) pready_reg |=> !pready_reg);

  // --------------------------------------------------------------------------
  // Core side
  // --------------------------------------------------------------------------
  a_accept_when_armed :
  assert property (@(posedge clk) disable iff (!rst_n || !core_started)
      accept |-> armed_reg && !busy_reg && req_core && !apb_reset_core);

  a_response_when_busy :
  assert property (@(posedge clk) disable iff (!rst_n || !core_started) core_rsp_valid |-> busy_reg);

  a_ack_rise_on_response :
  assert property (@(posedge clk) disable iff (!rst_n || !core_started) $rose(
      ack_reg
  ) |-> $past(
      core_rsp_valid && !discard_reg && !apb_reset_core && req_core
  ));

  a_ack_fall_on_request_low :
  assert property (@(posedge clk) disable iff (!rst_n || !core_started) $fell(
      ack_reg
  ) |-> $past(
      !req_core || apb_reset_core || !rst_n || !rst_quiet_n
  ));

  a_indication_cleared_on_echo :
  assert property (@(posedge clk) disable iff (!core_started) $fell(
      core_reset_reg
  ) |-> $past(
      core_echo_core && !req_core && rst_n && rst_quiet_n
  ));

  a_indication_in_reset :
  assert property (@(posedge clk) disable iff (!core_started) !rst_n |=> reset_pending_reg);

  a_indication_owed :
  assert property (@(posedge clk) disable iff (!core_started) core_reset_reg |-> reset_pending_reg);

  a_indication_rise_on_echo_low :
  assert property (@(posedge clk) disable iff (!core_started) $rose(
      core_reset_reg
  ) |-> $past(
      !core_echo_core && (reset_pending_reg || !rst_n || !rst_quiet_n)
  ));

  a_no_accept_while_owed :
  assert property (@(posedge clk) disable iff (!core_started)
      accept |-> !reset_pending_reg && !core_reset_reg);

  a_ack_low_while_owed :
  assert property (@(posedge clk) disable iff (!core_started) reset_pending_reg |-> !ack_reg);

  a_ack_holds_while_request :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_quiet_n || !core_started)
      ack_reg && req_core && !apb_reset_core |=> ack_reg);

  // --------------------------------------------------------------------------
  // Outcome of a transfer that meets a core reset
  // --------------------------------------------------------------------------
  // performed: the request now high in the core was accepted after the last
  // reset of the register block. A request that the APB side withdraws for a
  // core reset must not be one of these, unless the register block's reset
  // is still to come (quiet reset low), because it is issued again.
  logic performed = 1'b0;
  always @(posedge clk) begin
    if (!rst_n || !req_core) performed <= 1'b0;
    else if (accept) performed <= 1'b1;
  end

  a_withdrawn_not_performed :
  assert property (@(posedge pclk) disable iff (!presetn || !apb_started || !core_started)
      req_reg && !ack_pclk && core_reset_pclk |-> !(performed && rst_quiet_n));

endmodule

bind mrx_ctl_bridge mrx_ctl_bridge_checker u_mrx_ctl_bridge_checker (.*);
