// ============================================================================
// mrx_clock_gate_open.v : always-open clock gate for single-clock proofs
// ============================================================================

// The proof harness asserts that every enable is high on each clock that
// moves a sample, which is what makes this stand-in safe for those proofs.
module mrx_clock_gate (
    input  wire clk,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire enable,
    input  wire test_enable,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire gated_clk
);

  assign gated_clk = clk;

endmodule
