// ============================================================================
// mrx_eq_checker.sv : handshake and pipeline assertions for mrx_eq
// ============================================================================

module mrx_eq_checker #(
    parameter integer NUM_ANT      = 4,
    parameter integer NUM_LAYER    = 2,
    parameter integer FFT_LOG2_MAX = 12
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    ffit_eq_valid,
    input logic                    eq_ffit_ready,
    input logic                    ffit_eq_marker,
    input logic                    ls_eq_cpe_valid,
    input logic                    eq_ls_cpe_ready,
    input logic                    eq_rebuf_rd_en,
    input logic [FFT_LOG2_MAX+2:0] eq_rebuf_rd_addr,
    input logic                    eq_llr_valid,
    input logic                    llr_eq_ready,
    input logic                    eq_llr_sos,
    input logic                    eq_llr_eos,
    input logic                    eq_llr_marker,
    input logic [           175:0] eq_llr_desc,
    input logic [             8:0] eq_llr_cluster,
    input logic                    eq_llr_erase,
    input logic [32*NUM_LAYER-1:0] eq_llr_symbol,
    input logic [16*NUM_LAYER-1:0] eq_llr_sinr,
    input logic                    solve_valid,
    input logic                    fifo_s_ready,
    input logic                    desc_m_valid,
    input logic [             0:0] gate_en
);

  // Checks start after the first reset, because inputs are random before it
  logic reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  // Ports closed in reset
  assert property (@(posedge clk) !rst_n |-> !eq_ffit_ready && !eq_ls_cpe_ready && !eq_llr_valid);

  // One RE read per two clocks
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) eq_rebuf_rd_en |=> !eq_rebuf_rd_en);

  // Reads walk the buffer in order
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      eq_rebuf_rd_en |=> eq_rebuf_rd_addr == $past(
      eq_rebuf_rd_addr
  ) + 1'b1);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !eq_rebuf_rd_en |=> $stable(
      eq_rebuf_rd_addr
  ));

  // Output payload stable while stalled
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      eq_llr_valid && !llr_eq_ready |=> eq_llr_valid && $stable(
      {eq_llr_sos, eq_llr_eos,
          eq_llr_marker, eq_llr_cluster, eq_llr_erase, eq_llr_symbol, eq_llr_sinr}
  ));

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      eq_llr_valid && !llr_eq_ready && eq_llr_sos |=> $stable(
      eq_llr_desc
  ));

  // Credits never overflow the output FIFO
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) solve_valid |-> fifo_s_ready);

  // Every symbol at the output has its descriptor queued
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) eq_llr_valid && eq_llr_sos |-> desc_m_valid);

  // The gate is open whenever work is offered
  assert property (@(posedge clk) (ffit_eq_valid || ls_eq_cpe_valid || !rst_n) |-> gate_en[0]);

endmodule

bind mrx_eq mrx_eq_checker #(
    .NUM_ANT     (NUM_ANT),
    .NUM_LAYER   (NUM_LAYER),
    .FFT_LOG2_MAX(FFT_LOG2_MAX)
) u_mrx_eq_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .ffit_eq_valid   (ffit_eq_valid),
    .eq_ffit_ready   (eq_ffit_ready),
    .ffit_eq_marker  (ffit_eq_marker),
    .ls_eq_cpe_valid (ls_eq_cpe_valid),
    .eq_ls_cpe_ready (eq_ls_cpe_ready),
    .eq_rebuf_rd_en  (eq_rebuf_rd_en),
    .eq_rebuf_rd_addr(eq_rebuf_rd_addr),
    .eq_llr_valid    (eq_llr_valid),
    .llr_eq_ready    (llr_eq_ready),
    .eq_llr_sos      (eq_llr_sos),
    .eq_llr_eos      (eq_llr_eos),
    .eq_llr_marker   (eq_llr_marker),
    .eq_llr_desc     (eq_llr_desc),
    .eq_llr_cluster  (eq_llr_cluster),
    .eq_llr_erase    (eq_llr_erase),
    .eq_llr_symbol   (eq_llr_symbol),
    .eq_llr_sinr     (eq_llr_sinr),
    .solve_valid     (solve_valid),
    .fifo_s_ready    (fifo_s_ready),
    .desc_m_valid    (desc_m_valid),
    .gate_en         (gate_en)
);
