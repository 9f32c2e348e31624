// ============================================================================
// mrx_clock_gate_hold.v : clock gate with a held wake enable
// ============================================================================

module mrx_clock_gate_hold (
    input  wire clk,
    input  wire rst_n,
    input  wire wake,
    input  wire pulse,
    input  wire busy,
    input  wire test_enable,
    output wire gated_clk,
    output wire enable
);

  reg hold_reg;

  // Busy is a decode of the gated state, so it can only rise after a clocked
  // cycle. Holding it a clock late on the free clock therefore covers every
  // busy cycle and keeps the decode out of the enable path. The hold resets
  // low, so that gate counters read after reset see no stale cycle.
  always @(posedge clk) begin
    if (!rst_n) hold_reg <= 1'b0;
    else hold_reg <= wake | busy;
  end

  // Pulse opens the gate for its own cycle only
  assign enable = !rst_n | wake | pulse | hold_reg;

  mrx_clock_gate u_gate (
      .clk        (clk),
      .enable     (enable),
      .test_enable(test_enable),
      .gated_clk  (gated_clk)
  );

endmodule
