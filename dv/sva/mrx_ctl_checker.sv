// ============================================================================
// mrx_ctl_checker.sv : APB and frame-link assertions for mrx_ctl
// ============================================================================

module mrx_ctl_checker (
    input logic        pclk,
    input logic        presetn,
    input logic [23:0] s_apb_paddr,
    input logic        s_apb_psel,
    input logic        s_apb_penable,
    input logic        s_apb_pwrite,
    input logic [31:0] s_apb_pwdata,
    input logic        s_apb_pready,
    input logic        s_apb_pslverr,
    input logic        clk,
    input logic        rst_n,
    input logic        cp_frame_req,
    input logic        ctl_frame_ack,
    input logic        ctl_frame_ok,
    input logic        tbl_req_valid
);

  // Checks start at the first reset, because the simulator starts from random state
  logic apb_started = 1'b0;
  always @(posedge pclk) if (!presetn) apb_started <= 1'b1;
  logic core_started = 1'b0;
  always @(posedge clk) if (!rst_n) core_started <= 1'b1;

  // --------------------------------------------------------------------------
  // APB protocol
  // --------------------------------------------------------------------------
  a_pready_in_access :
  assert property (@(posedge pclk) disable iff (!presetn || !apb_started)
      s_apb_pready |-> s_apb_psel && s_apb_penable);

  a_pslverr_with_pready :
  assert property (@(posedge pclk) disable iff (!presetn || !apb_started) s_apb_pslverr |-> s_apb_pready);

  a_access_after_setup :
  assert property (@(posedge pclk) disable iff (!presetn || !apb_started)
      s_apb_psel && !s_apb_penable |=> s_apb_psel && s_apb_penable);

  a_stable_in_access :
  assert property (@(posedge pclk) disable iff (!presetn || !apb_started)
      s_apb_psel && s_apb_penable && !s_apb_pready |=>
      s_apb_psel && s_apb_penable && $stable(
      s_apb_paddr
  ) && $stable(
      s_apb_pwrite
  ) && $stable(
      s_apb_pwdata
  ));

  // --------------------------------------------------------------------------
  // Frame link and table bus
  // --------------------------------------------------------------------------
  a_ack_within_four :
  assert property (@(posedge clk) disable iff (!rst_n || !core_started) cp_frame_req |-> ##[1:4] ctl_frame_ack);

  a_ok_with_ack :
  assert property (@(posedge clk) disable iff (!rst_n || !core_started) ctl_frame_ok |-> ctl_frame_ack);

  a_ack_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n || !core_started) ctl_frame_ack |=> !ctl_frame_ack);

  a_table_request_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !core_started) tbl_req_valid |=> !tbl_req_valid);

endmodule

bind mrx_ctl mrx_ctl_checker u_mrx_ctl_checker (.*);
