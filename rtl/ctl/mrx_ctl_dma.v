// ============================================================================
// mrx_ctl_dma.v : report DMA, record builders and record FIFO
// ============================================================================

`include "mrx_defs.vh"

module mrx_ctl_dma #(
    parameter integer NUM_ANT   = 4,
    parameter integer NUM_LAYER = 2
) (
    input wire clk,
    input wire rst_n,
    input wire rst_quiet_n,
    input wire scan_enable,

    // Register bus
    input  wire                    wr_en,
    input  wire [`MRX_PADDR_W-1:0] wr_addr,
    input  wire [            31:0] wr_data,
    input  wire [`MRX_PADDR_W-1:0] rd_addr,
    output wire [            31:0] rd_data,
    output wire                    rd_hit,

    // Tap on the link from mrx_ffit to mrx_eq
    input wire                            ffit_eq_valid,
    input wire                            eq_ffit_ready,
    input wire                            ffit_eq_sos,
    input wire                            ffit_eq_eos,
    input wire                            ffit_eq_marker,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the fields of a record header are taken from the descriptors
    input wire [         `MRX_DESC_W-1:0] ffit_eq_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [                     8:0] ffit_eq_cluster,
    input wire                            ffit_eq_soc,
    input wire                            ffit_eq_erase,
    input wire [                    31:0] ffit_eq_noise,
    input wire [32*NUM_ANT*NUM_LAYER-1:0] ffit_eq_h,
    input wire                            ffit_dma_first,

    // Tap on the link from mrx_eq to mrx_llr
    input wire                    eq_llr_valid,
    input wire                    llr_eq_ready,
    input wire                    eq_llr_sos,
    input wire                    eq_llr_eos,
    input wire                    eq_llr_marker,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [ `MRX_DESC_W-1:0] eq_llr_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [             8:0] eq_llr_cluster,
    input wire                    eq_llr_soc,
    input wire                    eq_llr_eoc,
    input wire                    eq_llr_erase,
    input wire [16*NUM_LAYER-1:0] eq_llr_sinr,
    input wire                    eq_dma_sinr_pending,

    // Report master
    output wire [  3:0] m_axi_awid,
    output wire [ 31:0] m_axi_awaddr,
    output wire [  7:0] m_axi_awlen,
    output wire [  2:0] m_axi_awsize,
    output wire [  1:0] m_axi_awburst,
    output wire         m_axi_awlock,
    output wire [  3:0] m_axi_awcache,
    output wire [  2:0] m_axi_awprot,
    output wire         m_axi_awvalid,
    input  wire         m_axi_awready,
    output wire [127:0] m_axi_wdata,
    output wire [ 15:0] m_axi_wstrb,
    output wire         m_axi_wlast,
    output wire         m_axi_wvalid,
    input  wire         m_axi_wready,
    input  wire [  3:0] m_axi_bid,
    input  wire [  1:0] m_axi_bresp,
    input  wire         m_axi_bvalid,
    output wire         m_axi_bready,
    output wire [  3:0] m_axi_arid,
    output wire [ 31:0] m_axi_araddr,
    output wire [  7:0] m_axi_arlen,
    output wire [  2:0] m_axi_arsize,
    output wire [  1:0] m_axi_arburst,
    output wire         m_axi_arlock,
    output wire [  3:0] m_axi_arcache,
    output wire [  2:0] m_axi_arprot,
    output wire         m_axi_arvalid,
    input  wire         m_axi_arready,
    input  wire [  3:0] m_axi_rid,
    input  wire [127:0] m_axi_rdata,
    input  wire [  1:0] m_axi_rresp,
    input  wire         m_axi_rlast,
    input  wire         m_axi_rvalid,
    output wire         m_axi_rready,

    // Events and gate
    output wire evt_report_drop,
    output wire evt_axi_error,
    output wire gate_en
);

  localparam integer A = NUM_ANT;
  localparam integer L = NUM_LAYER;
  localparam integer NOISE = 0;
  localparam integer SINR = 1;
  localparam integer SNAP = 2;
  localparam integer FIFO_DEPTH = 32;

  integer        k;

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  wire           enable;
  wire           enable_next;
  wire    [19:0] base_page;
  wire    [11:0] size_page;
  wire    [19:0] rd_ptr;
  wire    [ 1:0] snap_ant;
  wire           snap_layer;
  wire           error;
  wire           size_write;
  wire           busy;
  wire           halt;
  wire           flush;
  wire    [19:0] wr_ptr;
  wire    [ 3:0] drop_count;
  wire    [ 2:0] record_drops;
  wire    [ 2:0] abandon_drops;
  wire           commit;
  wire           b_valid;
  wire           b_error;
  wire    [ 1:0] b_resp;

  mrx_ctl_dma_regs u_regs (
      .clk        (clk),
      .rst_n      (rst_n),
      .wr_en      (wr_en),
      .wr_addr    (wr_addr),
      .wr_data    (wr_data),
      .rd_addr    (rd_addr),
      .rd_data    (rd_data),
      .rd_hit     (rd_hit),
      .enable     (enable),
      .enable_next(enable_next),
      .base_page  (base_page),
      .size_page  (size_page),
      .rd_ptr     (rd_ptr),
      .snap_ant   (snap_ant),
      .snap_layer (snap_layer),
      .error      (error),
      .size_write (size_write),
      .busy       (busy),
      .halt       (halt),
      .wr_ptr     (wr_ptr),
      .drop_count (drop_count),
      .commit     (commit),
      .error_valid(b_valid & b_error),
      .error_bresp(b_resp)
  );

  // --------------------------------------------------------------------------
  // Clock gate
  // --------------------------------------------------------------------------
  wire ffit_take = ffit_eq_valid & eq_ffit_ready;
  wire eq_take = eq_llr_valid & llr_eq_ready;
  // Each link serves only its own record kinds
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2:0] ffit_report = ffit_eq_desc[`MRX_DESC_REPORT];
  wire [2:0] eq_report = eq_llr_desc[`MRX_DESC_REPORT];
  /* verilator lint_on UNUSEDSIGNAL */
  wire ffit_first = ffit_take & ffit_eq_sos & ~ffit_eq_marker & enable;
  wire eq_first = eq_take & eq_llr_sos & ~eq_llr_marker & enable;

  wire [2:0] start;
  assign start[NOISE] = ffit_first & ffit_report[0];
  assign start[SINR]  = eq_first & eq_report[1];
  assign start[SNAP]  = ffit_first & ffit_report[2];

  // Response ready runs on the free clock, so it is high while the gate is shut
  reg resp_ready_reg;

  always @(posedge clk) begin
    resp_ready_reg <= rst_n;
  end

  // A record opens on a take, and the takes hang on the combinational ready
  // of mrx_eq and mrx_llr. The gate wakes instead on free-running flops
  // loaded a cycle ahead of each first-beat offer, from ffit_dma_first and
  // eq_dma_sinr_pending and the enable of the next cycle, so no AND of the
  // enable bit lies in front of the gate.
  wire gated_clk;
  wire gate_enable;
  reg  ffit_wake_reg;
  reg  eq_wake_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ffit_wake_reg <= 1'b0;
      eq_wake_reg   <= 1'b0;
    end else begin
      ffit_wake_reg <= enable_next & ffit_dma_first;
      eq_wake_reg   <= enable_next & eq_dma_sinr_pending;
    end
  end

  mrx_clock_gate_hold u_gate (
      .clk        (clk),
      .rst_n      (rst_n),
      .wake       (ffit_wake_reg | eq_wake_reg | size_write),
      .pulse      (1'b0),
      .busy       (busy),
      .test_enable(scan_enable),
      .gated_clk  (gated_clk),
      .enable     (gate_enable)
  );

  assign gate_en = gate_enable;

  // --------------------------------------------------------------------------
  // Record control per kind
  // --------------------------------------------------------------------------
  wire [ 2:0] create_ok;
  wire [ 2:0] build_slot;
  wire [ 5:0] slot_closed;
  wire [ 5:0] staged;
  wire [ 2:0] cut;
  wire [ 2:0] cut_slot;

  reg  [ 2:0] live_reg;
  reg  [ 2:0] keep_reg;
  reg  [ 2:0] slot_reg;
  reg  [12:0] count_reg                    [0:2];
  reg  [ 2:0] select_reg;

  wire [ 2:0] begin_ok = start & create_ok;
  wire [ 2:0] slot_now;
  wire [ 2:0] alive;
  wire [ 2:0] beat;
  wire [ 2:0] last;

  genvar g;
  generate
    for (g = 0; g < 3; g = g + 1) begin : g_control
      assign slot_now[g] = begin_ok[g] ? build_slot[g] : slot_reg[g];
      assign alive[g] = (begin_ok[g] | (live_reg[g] & keep_reg[g])) &
          ~slot_closed[2*g+slot_now[g]] & ~halt;
    end
  endgenerate

  assign beat[NOISE] = ffit_take & ~ffit_eq_marker & ffit_eq_soc;
  assign beat[SINR]  = eq_take & ~eq_llr_marker & eq_llr_eoc;
  assign beat[SNAP]  = ffit_take & ~ffit_eq_marker;
  assign last[NOISE] = ffit_take & ffit_eq_eos & (begin_ok[NOISE] | live_reg[NOISE]);
  assign last[SINR]  = eq_take & eq_llr_eos & (begin_ok[SINR] | live_reg[SINR]);
  assign last[SNAP]  = ffit_take & ffit_eq_eos & (begin_ok[SNAP] | live_reg[SNAP]);

  wire [12:0] count_next[0:2];

  generate
    for (g = 0; g < 3; g = g + 1) begin : g_count
      assign count_next[g] = (begin_ok[g] ? 13'd0 : count_reg[g]) + {12'd0, beat[g] & alive[g]};
    end
  endgenerate

  always @(posedge gated_clk) begin
    if (!rst_n) begin
      live_reg <= 3'd0;
      keep_reg <= 3'd0;
    end else begin
      for (k = 0; k < 3; k = k + 1) begin
        if (begin_ok[k]) begin
          live_reg[k] <= 1'b1;
          keep_reg[k] <= 1'b1;
        end
        if (last[k] || halt) live_reg[k] <= 1'b0;
        if (last[k] || halt || (cut[k] && cut_slot[k] == slot_reg[k])) keep_reg[k] <= 1'b0;
      end
    end
  end

  always @(posedge gated_clk) begin
    for (k = 0; k < 3; k = k + 1) begin
      if (begin_ok[k]) slot_reg[k] <= build_slot[k];
      if (begin_ok[k] || beat[k]) count_reg[k] <= count_next[k];
    end
    if (begin_ok[SNAP]) select_reg <= {snap_ant, snap_layer};
  end

  // Record lengths and header fields from the first beat's descriptor
  wire [9:0] ffit_clusters = ffit_eq_desc[`MRX_DESC_NUM_CLUSTERS];
  wire [9:0] eq_clusters = eq_llr_desc[`MRX_DESC_NUM_CLUSTERS];
  wire [3:0] ffit_log2 = ffit_eq_desc[`MRX_DESC_FFT_LOG2];
  wire [10:0] noise_length = {2'd0, ffit_clusters[9:1]} + {10'd0, ffit_clusters[0]} + 11'd1;
  wire [10:0] sinr_length = {1'b0, eq_clusters} + 11'd1;
  wire [10:0] snap_length = (11'd1 << (ffit_log2 - 4'd2)) + 11'd1;

  wire [22:0] ffit_fields = {
    3'd0,
    ffit_eq_desc[`MRX_DESC_USER],
    ffit_eq_desc[`MRX_DESC_SYMBOL],
    ffit_eq_desc[`MRX_DESC_FRAME]
  };
  wire [22:0] eq_fields = {
    3'd0, eq_llr_desc[`MRX_DESC_USER], eq_llr_desc[`MRX_DESC_SYMBOL], eq_llr_desc[`MRX_DESC_FRAME]
  };
  wire [22:0] snap_fields = {snap_layer, snap_ant, ffit_fields[19:0]};

  // --------------------------------------------------------------------------
  // Entries
  // --------------------------------------------------------------------------
  wire [2:0] select_now = begin_ok[SNAP] ? {snap_ant, snap_layer} : select_reg;
  wire [1:0] select_ant = select_now[2:1];
  wire select_layer = select_now[0];
  reg [31:0] snap_value;
  integer a, l;

  // Antenna and layer outside the build read zero
  always @(*) begin
    snap_value = 32'd0;
    for (a = 0; a < A; a = a + 1) begin
      for (l = 0; l < L; l = l + 1) begin
        if (select_ant == a[1:0] && select_layer == l[0]) snap_value = ffit_eq_h[32*(a*L+l)+:32];
      end
    end
  end

  wire [ 63:0] noise_entry = {15'd0, ffit_eq_erase, 7'd0, ffit_eq_cluster, ffit_eq_noise};

  wire         sinr_valid;
  wire [127:0] sinr_data;
  wire         sinr_slot;
  reg  [  4:0] sinr_last_reg;
  reg  [  4:0] sinr_last_slot_reg;

  mrx_ctl_dma_sinr #(
      .NUM_LAYER(L)
  ) u_sinr (
      .clk         (gated_clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .beat_valid  (eq_take & ~eq_llr_marker & alive[SINR]),
      .beat_soc    (eq_llr_soc),
      .beat_eoc    (eq_llr_eoc),
      .beat_slot   (slot_now[SINR]),
      .beat_cluster(eq_llr_cluster),
      .beat_erase  (eq_llr_erase),
      .beat_sinr   (eq_llr_sinr),
      .entry_valid (sinr_valid),
      .entry_data  (sinr_data),
      .entry_slot  (sinr_slot)
  );

  // The SINR record ends when its last entry leaves the mean pipeline
  always @(posedge gated_clk) begin
    if (!rst_n || flush) sinr_last_reg <= 5'd0;
    else sinr_last_reg <= {sinr_last_reg[3:0], last[SINR]};
    sinr_last_slot_reg <= {sinr_last_slot_reg[3:0], slot_now[SINR]};
  end

  // --------------------------------------------------------------------------
  // Packers and record FIFO
  // --------------------------------------------------------------------------
  wire [      2:0] stage_valid;
  wire [3*130-1:0] stage_data;
  wire [      2:0] stage_slot;
  wire [      2:0] grant;
  wire [     17:0] fifo_rd_ptr;
  reg  [      5:0] fifo_wr_ptr_reg[0:2];
  wire [      2:0] fifo_room;

  mrx_ctl_dma_pack #(
      .ENTRY_W(64)
  ) u_pack_noise (
      .clk        (gated_clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .start      (begin_ok[NOISE]),
      .entry_valid(beat[NOISE] & alive[NOISE]),
      .entry_data (noise_entry),
      .entry_slot (slot_now[NOISE]),
      .end_valid  (last[NOISE] & alive[NOISE]),
      .cut        (cut[NOISE]),
      .cut_slot   (cut_slot[NOISE]),
      .stage_valid(stage_valid[NOISE]),
      .stage_data (stage_data[130*NOISE+:130]),
      .stage_slot (stage_slot[NOISE]),
      .stage_grant(grant[NOISE]),
      .stage_slots(staged[2*NOISE+:2])
  );

  mrx_ctl_dma_pack #(
      .ENTRY_W(128)
  ) u_pack_sinr (
      .clk        (gated_clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .start      (1'b0),
      .entry_valid(sinr_valid & ~halt & ~slot_closed[2+sinr_slot]),
      .entry_data (sinr_data),
      .entry_slot (sinr_slot),
      .end_valid  (1'b0),
      .cut        (cut[SINR]),
      .cut_slot   (cut_slot[SINR]),
      .stage_valid(stage_valid[SINR]),
      .stage_data (stage_data[130*SINR+:130]),
      .stage_slot (stage_slot[SINR]),
      .stage_grant(grant[SINR]),
      .stage_slots(staged[2*SINR+:2])
  );

  mrx_ctl_dma_pack #(
      .ENTRY_W(32)
  ) u_pack_snap (
      .clk        (gated_clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .start      (begin_ok[SNAP]),
      .entry_valid(beat[SNAP] & alive[SNAP]),
      .entry_data (snap_value),
      .entry_slot (slot_now[SNAP]),
      .end_valid  (last[SNAP] & alive[SNAP]),
      .cut        (cut[SNAP]),
      .cut_slot   (cut_slot[SNAP]),
      .stage_valid(stage_valid[SNAP]),
      .stage_data (stage_data[130*SNAP+:130]),
      .stage_slot (stage_slot[SNAP]),
      .stage_grant(grant[SNAP]),
      .stage_slots(staged[2*SNAP+:2])
  );

  // One write port, SINR first, then noise, then snapshot
  generate
    for (g = 0; g < 3; g = g + 1) begin : g_room
      assign fifo_room[g] = ((fifo_wr_ptr_reg[g] - fifo_rd_ptr[6*g+:6]) != FIFO_DEPTH[5:0]);
    end
  endgenerate

  wire [2:0] request = stage_valid & fifo_room;
  assign grant[SINR]  = request[SINR];
  assign grant[NOISE] = request[NOISE] & ~request[SINR];
  assign grant[SNAP]  = request[SNAP] & ~request[SINR] & ~request[NOISE];

  wire [1:0] write_kind = grant[SINR] ? 2'd1 : (grant[NOISE] ? 2'd0 : 2'd2);
  wire write_en = |grant;

  always @(posedge gated_clk) begin
    if (!rst_n || flush) begin
      for (k = 0; k < 3; k = k + 1) fifo_wr_ptr_reg[k] <= 6'd0;
    end else if (write_en) begin
      fifo_wr_ptr_reg[write_kind] <= fifo_wr_ptr_reg[write_kind] + 6'd1;
    end
  end

  wire         ram_rd_en;
  wire [  6:0] ram_rd_addr;
  wire [129:0] ram_rd_data;

  mrx_ram_1r1w #(
      .DATA_W(130),
      .DEPTH (128)
  ) u_fifo_ram (
      .clk      (gated_clk),
      .wr_enable(write_en),
      .wr_addr  ({write_kind, fifo_wr_ptr_reg[write_kind][4:0]}),
      .wr_data  (stage_data[130*write_kind+:130]),
      .rd_enable(ram_rd_en),
      .rd_addr  (ram_rd_addr),
      .rd_data  (ram_rd_data)
  );

  // --------------------------------------------------------------------------
  // Records, ring and bursts
  // --------------------------------------------------------------------------
  wire         issue_valid;
  wire [  1:0] issue_kind;
  wire         issue_slot;
  wire [  1:0] issue_type;
  wire [ 19:0] issue_offset;
  wire [  5:0] issue_len;
  wire         issue_ready;
  wire [  1:0] b_kind;
  wire         b_slot;
  wire         b_header;
  wire         axi_idle;
  wire [  1:0] hdr_kind;
  wire         hdr_slot;
  wire [127:0] hdr_data;
  wire         ring_busy;

  wire [  2:0] push_slot = {stage_slot[SNAP], stage_slot[SINR], stage_slot[NOISE]};
  wire [  2:0] count_valid = last;
  wire [  2:0] end_valid = {last[SNAP], sinr_last_reg[4], last[NOISE]};
  wire [  2:0] end_slot = {slot_now[SNAP], sinr_last_slot_reg[4], slot_now[NOISE]};

  mrx_ctl_dma_ring u_ring (
      .clk          (gated_clk),
      .rst_n        (rst_n),
      .size_page    (size_page),
      .rd_ptr       (rd_ptr),
      .size_write   (size_write),
      .error        (error),
      .create       (start),
      .create_ok    (create_ok),
      .build_slot   (build_slot),
      .create_length({snap_length, sinr_length, noise_length}),
      .create_fields({snap_fields, eq_fields, ffit_fields}),
      .count_valid  (count_valid),
      .count_slot   (slot_now),
      .count_value  ({count_next[SNAP], count_next[SINR], count_next[NOISE]}),
      .cut_valid    (cut),
      .cut_slot     (cut_slot),
      .end_valid    (end_valid),
      .end_slot     (end_slot),
      .push_valid   (grant),
      .push_slot    (push_slot),
      .staged       (staged),
      .slot_closed  (slot_closed),
      .record_drops (record_drops),
      .abandon_drops(abandon_drops),
      .issue_valid  (issue_valid),
      .issue_kind   (issue_kind),
      .issue_slot   (issue_slot),
      .issue_type   (issue_type),
      .issue_offset (issue_offset),
      .issue_len    (issue_len),
      .issue_ready  (issue_ready),
      .b_valid      (b_valid),
      .b_kind       (b_kind),
      .b_slot       (b_slot),
      .b_header     (b_header),
      .b_error      (b_error),
      .axi_idle     (axi_idle),
      .hdr_kind     (hdr_kind),
      .hdr_slot     (hdr_slot),
      .hdr_data     (hdr_data),
      .wr_ptr       (wr_ptr),
      .halt         (halt),
      .flush        (flush),
      .busy         (ring_busy),
      .commit       (commit)
  );

  mrx_ctl_dma_axi u_axi (
      .clk          (gated_clk),
      .rst_n        (rst_n),
      .rst_quiet_n  (rst_quiet_n),
      .flush        (flush),
      .base_page    (base_page),
      .resp_ready   (resp_ready_reg),
      .issue_valid  (issue_valid),
      .issue_kind   (issue_kind),
      .issue_slot   (issue_slot),
      .issue_type   (issue_type),
      .issue_offset (issue_offset),
      .issue_len    (issue_len),
      .issue_ready  (issue_ready),
      .ram_rd_en    (ram_rd_en),
      .ram_rd_addr  (ram_rd_addr),
      .ram_rd_data  (ram_rd_data),
      .fifo_rd_ptr  (fifo_rd_ptr),
      .hdr_kind     (hdr_kind),
      .hdr_slot     (hdr_slot),
      .hdr_data     (hdr_data),
      .b_valid      (b_valid),
      .b_kind       (b_kind),
      .b_slot       (b_slot),
      .b_header     (b_header),
      .b_error      (b_error),
      .b_resp       (b_resp),
      .idle         (axi_idle),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock (m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock (m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready)
  );

  // --------------------------------------------------------------------------
  // Drops, events and busy
  // --------------------------------------------------------------------------
  wire [2:0] refused = start & ~create_ok;

  assign drop_count = {3'd0, refused[0]} + {3'd0, refused[1]} + {3'd0, refused[2]} +
      {1'b0, record_drops} + {1'b0, abandon_drops};

  assign evt_report_drop = (|refused) | (|record_drops) | (|abandon_drops);
  assign evt_axi_error = b_valid & b_error;

  // Pulses held in gated flops keep the gate open for the edge that clears them
  assign busy = ring_busy | ~axi_idle | (|live_reg) | (|stage_valid) | (|sinr_last_reg) |
      (|record_drops) | (|cut) |
      (fifo_wr_ptr_reg[0] != fifo_rd_ptr[5:0]) | (fifo_wr_ptr_reg[1] != fifo_rd_ptr[11:6]) |
      (fifo_wr_ptr_reg[2] != fifo_rd_ptr[17:12]);

endmodule
