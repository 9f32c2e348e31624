// ============================================================================
// mrx_gate_harness.v : clock-gate race harness for simulation
// ============================================================================

module mrx_gate_harness (
    input  wire       clk,
    input  wire       rst_n,
    input  wire       enable,
    output reg  [7:0] free_count,
    output reg  [7:0] gated_copy,
    output reg  [7:0] gated_edges
);

  wire gated_clk;

  mrx_clock_gate u_gate (
      .clk        (clk),
      .enable     (enable | ~rst_n),
      .test_enable(1'b0),
      .gated_clk  (gated_clk)
  );

  // Free-running source
  always @(posedge clk) begin
    if (!rst_n) free_count <= 8'd0;
    else free_count <= free_count + 8'd1;
  end

  // Gated sink samples the source across domains
  always @(posedge gated_clk) begin
    if (!rst_n) begin
      gated_copy  <= 8'd0;
      gated_edges <= 8'd0;
    end else begin
      gated_copy  <= free_count;
      gated_edges <= gated_edges + 8'd1;
    end
  end

endmodule
