// ============================================================================
// mrx_ffit_checker.sv : mrx_ffit link and ordering assertions
// ============================================================================

module mrx_ffit_checker #(
    parameter integer PAYLOAD_W = 300
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 tbl_req_valid,
    input logic [          5:0] tbl_req_id,
    input logic                 tbl_rsp_valid,
    input logic                 ffit_eq_valid,
    input logic                 eq_ffit_ready,
    input logic                 ffit_eq_sos,
    input logic                 ffit_eq_eos,
    input logic [PAYLOAD_W-1:0] payload,
    input logic                 coef_write,
    input logic                 buffer_space,
    input logic                 rd_en,
    input logic                 cluster_ready
);

  wire owned = tbl_req_valid && ((tbl_req_id == 6'h24) || (tbl_req_id == 6'h25) || (tbl_req_id == 6'h26));

  // Table bus answers three cycles after an owned request and never otherwise
  property p_table_answer;
    @(posedge clk) disable iff (!rst_n) owned |-> ##3 tbl_rsp_valid;
  endproperty
  a_table_answer :
  assert property (p_table_answer);

  property p_table_unasked;
    @(posedge clk) disable iff (!rst_n) tbl_rsp_valid |-> $past(
        owned, 3
    );
  endproperty
  a_table_unasked :
  assert property (p_table_unasked);

  // Equalizer link holds its payload while stalled
  property p_eq_stable;
    @(posedge clk) disable iff (!rst_n)
      ffit_eq_valid && !eq_ffit_ready |=> ffit_eq_valid && $stable(
        payload
    );
  endproperty
  a_eq_stable :
  assert property (p_eq_stable);

  // Symbols are framed: no start of symbol inside an open symbol
  logic open_reg;
  always_ff @(posedge clk) begin
    if (!rst_n) open_reg <= 1'b0;
    else if (ffit_eq_valid && eq_ffit_ready) open_reg <= !ffit_eq_eos;
  end

  property p_framing;
    @(posedge clk) disable iff (!rst_n) ffit_eq_valid |-> (ffit_eq_sos == !open_reg);
  endproperty
  a_framing :
  assert property (p_framing);

  // The coefficient buffer is never overwritten
  property p_buffer;
    @(posedge clk) disable iff (!rst_n) coef_write |-> buffer_space;
  endproperty
  a_buffer :
  assert property (p_buffer);

endmodule

bind mrx_ffit mrx_ffit_checker #(
    .PAYLOAD_W(1 + 1 + 1 + `MRX_DESC_W + 9 + 1 + 1 + 12 + 32 * NUM_ANT * NUM_LAYER + 32 + 1)
) u_ffit_checker (
    .clk(gated_clk),
    .rst_n(rst_n),
    .tbl_req_valid(tbl_req_valid),
    .tbl_req_id(tbl_req_id),
    .tbl_rsp_valid(tbl_rsp_valid),
    .ffit_eq_valid(ffit_eq_valid),
    .eq_ffit_ready(eq_ffit_ready),
    .ffit_eq_sos(ffit_eq_sos),
    .ffit_eq_eos(ffit_eq_eos),
    .payload({
      ffit_eq_sos,
      ffit_eq_eos,
      ffit_eq_marker,
      ffit_eq_desc,
      ffit_eq_cluster,
      ffit_eq_soc,
      ffit_eq_eoc,
      ffit_eq_sc,
      ffit_eq_h,
      ffit_eq_noise,
      ffit_eq_erase
    }),
    .coef_write(coef_write),
    .buffer_space(u_coef.buffer_space),
    .rd_en(ffit_tfit_rd_en),
    .cluster_ready(u_coef.cluster_ready)
);
