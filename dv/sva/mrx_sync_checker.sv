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
    input wire [31:0] events,
    input wire [ 3:0] state_reg
);

  reg reset_seen = 1'b0;

  // Nothing is checked before the first reset
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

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
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !sync_step_valid);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) state_reg <= 4'd8);
  assert property (@(posedge clk) disable iff (!reset_seen) !rst_n |=> !sync_start_valid);

endmodule

bind mrx_sync mrx_sync_checker u_sync_checker (.*);
