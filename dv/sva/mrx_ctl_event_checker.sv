// ============================================================================
// mrx_ctl_event_checker.sv : interrupt and counter assertions
// ============================================================================

module mrx_ctl_event_checker (
    input logic        clk,
    input logic        rst_n,
    input logic [19:0] status_reg,
    input logic [19:0] mask_reg,
    input logic [31:0] events,
    input logic        irq
);

  // Checks start at the first reset, because the simulator starts from random state
  logic core_started = 1'b0;
  always @(posedge clk) if (!rst_n) core_started <= 1'b1;

  a_irq_follows_status :
  assert property (@(posedge clk) disable iff (!rst_n || !core_started) ##1 irq == $past(
      |(status_reg & mask_reg)
  ));

  a_event_sets_status :
  assert property (@(posedge clk) disable iff (!rst_n || !core_started) ##1 (($past(
      events[19:0]
  ) & ~status_reg) == 0));

endmodule

bind mrx_ctl_event mrx_ctl_event_checker u_mrx_ctl_event_checker (.*);
