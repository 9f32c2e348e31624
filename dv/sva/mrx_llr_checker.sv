// ============================================================================
// mrx_llr_checker.sv : port and buffer assertions for mrx_llr
// ============================================================================

module mrx_llr_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        eq_llr_valid,
    input logic        llr_eq_ready,
    input logic        eq_llr_marker,
    input logic        eq_llr_eos,
    input logic        eq_llr_eoc,
    input logic [63:0] m_axis_llr_tdata,
    input logic [ 7:0] m_axis_llr_tkeep,
    input logic        m_axis_llr_tlast,
    input logic [31:0] m_axis_llr_tuser,
    input logic        m_axis_llr_tvalid,
    input logic        m_axis_llr_tready,
    input logic        demap_valid,
    input logic        entry_s_ready,
    input logic        take_re,
    input logic [ 4:0] write_index_reg,
    input logic [ 1:0] half_full_reg,
    input logic        issue,
    input logic [ 2:0] side_valid_reg,
    input logic [ 0:0] gate_en
);

  // Checks start after the first reset, because inputs are random before it
  logic reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  // Ports closed in reset
  assert property (@(posedge clk) !rst_n |-> !m_axis_llr_tvalid && !llr_eq_ready);

  // AXI4-Stream payload stable while stalled
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      m_axis_llr_tvalid && !m_axis_llr_tready |=> m_axis_llr_tvalid
          && $stable(
      {m_axis_llr_tdata, m_axis_llr_tkeep, m_axis_llr_tlast, m_axis_llr_tuser}
  ));

  // TKEEP contiguous from byte 0, partial only on the last beat
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      m_axis_llr_tvalid |-> (m_axis_llr_tkeep != 8'h00)
          && ((m_axis_llr_tkeep & (m_axis_llr_tkeep + 8'h01)) == 8'h00));

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      m_axis_llr_tvalid && !m_axis_llr_tlast |-> m_axis_llr_tkeep == 8'hff);

  // Erased packets carry zero LLRs
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      m_axis_llr_tvalid && m_axis_llr_tuser[31] |-> m_axis_llr_tdata == 64'd0);

  // The last RE of a symbol closes its cluster
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      eq_llr_valid && !eq_llr_marker && eq_llr_eos |-> eq_llr_eoc);

  // A cluster holds at most 32 REs
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      take_re && write_index_reg == 5'd31 |-> eq_llr_eoc);

  // Credits never overflow the entry FIFO
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) demap_valid |-> entry_s_ready);

  // An issued read reaches the demapper three clocks later, also when the
  // gated clock would otherwise stop behind it
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      issue |-> ##3 side_valid_reg[2]);

  // The gate is open in reset, and after the first reset whenever work is
  // offered or buffered. The held part of the enable is random before it.
  assert property (@(posedge clk)
      (!rst_n || (reset_seen && (eq_llr_valid || half_full_reg != 2'b00))) |-> gate_en[0]);

endmodule

bind mrx_llr mrx_llr_checker u_mrx_llr_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .eq_llr_valid     (eq_llr_valid),
    .llr_eq_ready     (llr_eq_ready),
    .eq_llr_marker    (eq_llr_marker),
    .eq_llr_eos       (eq_llr_eos),
    .eq_llr_eoc       (eq_llr_eoc),
    .m_axis_llr_tdata (m_axis_llr_tdata),
    .m_axis_llr_tkeep (m_axis_llr_tkeep),
    .m_axis_llr_tlast (m_axis_llr_tlast),
    .m_axis_llr_tuser (m_axis_llr_tuser),
    .m_axis_llr_tvalid(m_axis_llr_tvalid),
    .m_axis_llr_tready(m_axis_llr_tready),
    .demap_valid      (demap_valid),
    .entry_s_ready    (entry_s_ready),
    .take_re          (take_re),
    .write_index_reg  (write_index_reg),
    .half_full_reg    (half_full_reg),
    .issue            (issue),
    .side_valid_reg   (side_valid_reg),
    .gate_en          (gate_en)
);

// ============================================================================
// Clock gate
// ============================================================================
// Runs on the free clock, so a closed gate cannot hide the cycle it checks
module mrx_llr_gate_checker #(
    parameter integer NUM_LAYER = 2
) (
    input logic       clk,
    input logic       rst_n,
    input logic       gate_enable,
    input logic       busy,
    input logic       take,
    input logic       issue,
    input logic       read_half_reg,
    input logic       write_half_reg,
    input logic       read_layer_reg,
    input logic [4:0] read_index_reg,
    input logic [4:0] write_index_reg,
    input logic       demap_valid,
    input logic       out_take,
    input logic       retire_valid,
    input logic       saturated_event
);

  localparam logic TWO_LAYERS = (NUM_LAYER > 1);

  logic reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  // Reader behind the writer inside one cluster, computed here on its own
  wire behind = TWO_LAYERS && (read_half_reg == write_half_reg) && !read_layer_reg &&
      (read_index_reg < write_index_reg);

  gate_covers_busy :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) busy |-> gate_enable);

  gate_covers_reader_behind :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) behind |-> gate_enable);

  // Every event that changes the unit's state is clocked, and so is the
  // clock that clears each single-cycle output
  gate_covers_state_change :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      take || issue || demap_valid || out_take || retire_valid || saturated_event |-> gate_enable);

endmodule

bind mrx_llr mrx_llr_gate_checker #(
    .NUM_LAYER(NUM_LAYER)
) u_mrx_llr_gate_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .gate_enable    (gate_enable),
    .busy           (busy),
    .take           (take),
    .issue          (issue),
    .read_half_reg  (read_half_reg),
    .write_half_reg (write_half_reg),
    .read_layer_reg (read_layer_reg[0]),
    .read_index_reg (read_index_reg),
    .write_index_reg(write_index_reg),
    .demap_valid    (demap_valid),
    .out_take       (out_take),
    .retire_valid   (retire_valid),
    .saturated_event(saturated_event_reg)
);
