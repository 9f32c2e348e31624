// ============================================================================
// mrx_ctl_frame_checker.sv : in-flight count and frame-start assertions
// ============================================================================

module mrx_ctl_frame_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       retire_valid,
    input logic       retire_bank,
    input logic       desc_capture_valid,
    input logic       desc_capture_bank,
    input logic [9:0] inflight0,
    input logic [9:0] inflight1,
    input logic       cp_frame_req,
    input logic       eval_pending,
    input logic       committed,
    input logic       ctl_frame_ok,
    input logic       chk_bank,
    input logic [5:0] chk_cluster_size,
    input logic       cand_bank,
    input logic [5:0] cand_cluster_size
);

  // Checks start at the first reset, because the simulator starts from random state
  logic core_started = 1'b0;
  always @(posedge clk) if (!rst_n) core_started <= 1'b1;

  logic [9:0] count;
  assign count = retire_bank ? inflight1 : inflight0;

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n || !core_started)
      retire_valid |-> count != 10'd0 ||
      (desc_capture_valid && desc_capture_bank == retire_bank));

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !core_started)
      desc_capture_valid |-> (desc_capture_bank ? inflight1 : inflight0) != 10'h3FF);

  // The chk_* flops are loaded once per request, which holds only if the
  // candidate set stays put until the decision
  a_chk_is_candidate :
  assert property (@(posedge clk) disable iff (!rst_n || !core_started)
      eval_pending |-> chk_bank == cand_bank && chk_cluster_size == cand_cluster_size);

  a_no_request_while_checking :
  assert property (@(posedge clk) disable iff (!rst_n || !core_started) cp_frame_req |-> !eval_pending);

endmodule

bind mrx_ctl_frame mrx_ctl_frame_checker u_mrx_ctl_frame_checker (.*);
