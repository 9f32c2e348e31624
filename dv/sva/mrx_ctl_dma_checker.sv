// ============================================================================
// mrx_ctl_dma_checker.sv : report DMA record and FIFO assertions
// ============================================================================

module mrx_ctl_dma_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        halt,
    input logic [ 5:0] wr_ptr_0,
    input logic [ 5:0] wr_ptr_1,
    input logic [ 5:0] wr_ptr_2,
    input logic [17:0] rd_ptr,
    input logic [ 2:0] grant,
    input logic [ 2:0] stage_valid,
    input logic        issue_go,
    input logic [ 1:0] issue_type,
    input logic        header_last_ok,
    input logic        payload_open_ok,
    input logic        bq_full,
    input logic [ 3:0] skid_pending,
    input logic        b_valid,
    input logic [ 5:0] slot_closed,
    input logic [ 5:0] slot_counted,
    input logic        gate_en,
    input logic        m_axi_awvalid,
    input logic        m_axi_wvalid,
    input logic [15:0] m_axi_wstrb,
    input logic        m_axi_wlast
);

  logic reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  localparam logic [1:0] TYPE_HEADER = 2'd1;
  localparam logic [1:0] TYPE_PAYLOAD = 2'd0;

  // Record FIFO of every kind never holds more than its 32 entries
  a_fifo_0 :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (wr_ptr_0 - rd_ptr[5:0]) <= 6'd32);
  a_fifo_1 :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (wr_ptr_1 - rd_ptr[11:6]) <= 6'd32);
  a_fifo_2 :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (wr_ptr_2 - rd_ptr[17:12]) <= 6'd32);

  // Writes only into a free entry
  a_fifo_write :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (grant[0] -> (wr_ptr_0 - rd_ptr[5:0]) != 6'd32)
      && (grant[1] -> (wr_ptr_1 - rd_ptr[11:6]) != 6'd32)
      && (grant[2] -> (wr_ptr_2 - rd_ptr[17:12]) != 6'd32));

  a_grant_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $onehot0(
      grant
  ) && ((grant & ~stage_valid) == 3'd0));

  // The header is the last write of its record: every payload beat of the
  // record has been issued and answered before it
  a_header_last :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      issue_go && issue_type == TYPE_HEADER |-> header_last_ok);

  // No payload burst of a record after its header
  a_payload_open :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      issue_go && issue_type == TYPE_PAYLOAD |-> payload_open_ok);

  // Nothing is issued after a write error until the flush
  a_halt_quiet :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) halt |-> !issue_go);

  // At most four bursts outstanding, and the W skid buffer never overflows
  a_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      bq_full |-> !(issue_go && issue_type != 2'd2));
  a_skid :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) skid_pending <= 4'd8);

  // Strobes cover whole entries from byte 0, and only the last beat of a burst is partial
  a_strobe :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      m_axi_wvalid |-> (m_axi_wstrb == 16'hFFFF) || (m_axi_wlast && (m_axi_wstrb == 16'h000F
          || m_axi_wstrb == 16'h00FF || m_axi_wstrb == 16'h0FFF)));

  // A record closed by a cut or a refusal has been counted as a drop
  a_drop_counted :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (slot_closed & ~slot_counted) == 6'd0);

  // The gate is open whenever a channel is active
  a_gate :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (m_axi_awvalid || m_axi_wvalid || b_valid) |-> gate_en);

endmodule

bind mrx_ctl_dma mrx_ctl_dma_checker u_mrx_ctl_dma_checker (
    .clk(clk),
    .rst_n(rst_n),
    .halt(halt),
    .wr_ptr_0(fifo_wr_ptr_reg[0]),
    .wr_ptr_1(fifo_wr_ptr_reg[1]),
    .wr_ptr_2(fifo_wr_ptr_reg[2]),
    .rd_ptr(fifo_rd_ptr),
    .grant(grant),
    .stage_valid(stage_valid),
    .issue_go(issue_valid & issue_ready),
    .issue_type(issue_type),
    .header_last_ok (u_ring.outstanding_reg[u_ring.choice] == 3'd0
        && u_ring.issued_reg[u_ring.choice] == u_ring.pushed_reg[u_ring.issue_entry]
        && u_ring.ended[u_ring.issue_entry] && u_ring.state_reg[u_ring.issue_entry] == 2'd1),
    .payload_open_ok(u_ring.state_reg[u_ring.issue_entry] == 2'd1
        && u_ring.issued_reg[u_ring.choice] + {5'd0, u_ring.issue_len}
            <= u_ring.pushed_reg[u_ring.issue_entry]),
    .bq_full(~u_axi.bq_ready),
    .skid_pending(u_axi.pending),
    .b_valid(b_valid),
    .slot_closed(u_ring.slot_closed),
    .slot_counted(u_ring.counted_reg),
    .gate_en(gate_en),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_wvalid(m_axi_wvalid),
    .m_axi_wstrb(m_axi_wstrb),
    .m_axi_wlast(m_axi_wlast)
);

// ============================================================================
// Clock gate
// ============================================================================
// Runs on the free clock, so a closed gate cannot hide the cycle it checks
module mrx_ctl_dma_gate_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       gate_enable,
    input logic       busy,
    input logic [2:0] start,
    input logic       ffit_take,
    input logic       eq_take,
    input logic [2:0] live_reg,
    input logic       size_write,
    input logic       enable,
    input logic       ffit_offer,
    input logic       eq_offer
);

  logic reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  gate_covers_busy :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) busy |-> gate_enable);

  // A record opens in the cycle its first beat is taken
  gate_covers_start :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) (|start) |-> gate_enable);

  // Every beat of a live record is taken in a clocked cycle
  gate_covers_live_beat :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (|live_reg) && (ffit_take || eq_take) |-> gate_enable);

  gate_covers_size_write :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) size_write |-> gate_enable);

  // The registered wakes open the gate from the first cycle of a first-beat
  // offer, whether or not it is taken then
  gate_covers_ffit_offer :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      enable && ffit_offer |-> gate_enable);

  gate_covers_sinr_offer :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      enable && eq_offer |-> gate_enable);

endmodule

bind mrx_ctl_dma mrx_ctl_dma_gate_checker u_mrx_ctl_dma_gate_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .gate_enable(gate_enable),
    .busy       (busy),
    .start      (start),
    .ffit_take  (ffit_take),
    .eq_take    (eq_take),
    .live_reg   (live_reg),
    .size_write (size_write),
    .enable     (enable),
    .ffit_offer (ffit_eq_valid & ffit_eq_sos & ~ffit_eq_marker),
    .eq_offer   (eq_llr_valid & eq_llr_sos & ~eq_llr_marker & eq_report[1])
);
