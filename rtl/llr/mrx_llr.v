// ============================================================================
// mrx_llr.v : max-log demapper and LLR output port
// ============================================================================

`include "mrx_defs.vh"

module mrx_llr #(
    parameter integer NUM_LAYER = 2
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    scan_enable,
    output wire [`MRX_COUNT_W-1:0] sts_beats,
    output wire [`MRX_COUNT_W-1:0] sts_packets,
    output wire [            31:0] events,
    output wire [             0:0] gate_en,
    // Symbols from mrx_eq
    input  wire                    eq_llr_valid,
    output wire                    llr_eq_ready,
    input  wire                    eq_llr_sos,
    input  wire                    eq_llr_eos,
    input  wire                    eq_llr_marker,
    input  wire [ `MRX_DESC_W-1:0] eq_llr_desc,
    input  wire [             8:0] eq_llr_cluster,
    input  wire                    eq_llr_soc,
    input  wire                    eq_llr_eoc,
    input  wire                    eq_llr_erase,
    input  wire [32*NUM_LAYER-1:0] eq_llr_symbol,
    input  wire [16*NUM_LAYER-1:0] eq_llr_sinr,
    // LLR output
    output wire [            63:0] m_axis_llr_tdata,
    output wire [             7:0] m_axis_llr_tkeep,
    output wire                    m_axis_llr_tlast,
    output wire [            31:0] m_axis_llr_tuser,
    output wire                    m_axis_llr_tvalid,
    input  wire                    m_axis_llr_tready,
    // Retirement to mrx_ctl
    output wire                    retire_valid,
    output wire                    retire_bank
);

  localparam integer L = NUM_LAYER;
  localparam integer RE_W = 48 * L;
  localparam integer SLOT_W = 5;
  localparam integer TAG_W = 34;
  localparam integer ENTRY_W = TAG_W + 64 + 4;
  localparam integer ENTRY_DEPTH = 32;
  localparam integer ENTRY_LEVEL_W = 6;
  localparam integer OUT_W = 1 + 32 + 1 + 8 + 64;
  localparam integer OUT_DEPTH = 16;
  localparam integer OUT_LEVEL_W = 5;
  localparam integer READ_LAT = 3;
  localparam integer LAST_LAYER_INT = L - 1;
  localparam [0:0] LAST_LAYER = LAST_LAYER_INT[0:0];

  // --------------------------------------------------------------------------
  // Clock gate
  // --------------------------------------------------------------------------
  wire gated_clk;
  wire gate_enable;
  wire busy;

  // Busy includes the reader's index compare, which the hold keeps out of
  // the enable path
  mrx_clock_gate_hold u_gate (
      .clk        (clk),
      .rst_n      (rst_n),
      .wake       (eq_llr_valid),
      .pulse      (1'b0),
      .busy       (busy),
      .test_enable(scan_enable),
      .gated_clk  (gated_clk),
      .enable     (gate_enable)
  );

  assign gate_en = gate_enable;

  // --------------------------------------------------------------------------
  // Cluster buffer writer
  // --------------------------------------------------------------------------
  reg [1:0] half_full_reg;
  reg write_half_reg;
  reg [SLOT_W-1:0] write_index_reg;
  reg marker_pending_reg;
  reg marker_bank_reg;

  // Symbol fields, taken from the descriptor on its first beat
  reg [7:0] frame_reg;
  reg [7:0] symbol_reg;
  reg [3:0] user_reg;
  reg [1:0] mod0_reg;
  reg [1:0] mod1_reg;
  reg [3:0] shift_reg;
  reg bank_reg;

  wire [7:0] frame = eq_llr_sos ? eq_llr_desc[`MRX_DESC_FRAME] : frame_reg;
  wire [7:0] symbol = eq_llr_sos ? eq_llr_desc[`MRX_DESC_SYMBOL] : symbol_reg;
  wire [3:0] user = eq_llr_sos ? eq_llr_desc[`MRX_DESC_USER] : user_reg;
  wire [1:0] mod0 = eq_llr_sos ? eq_llr_desc[`MRX_DESC_MOD0] : mod0_reg;
  wire [1:0] mod1 = eq_llr_sos ? eq_llr_desc[`MRX_DESC_MOD1] : mod1_reg;
  wire [3:0] shift = eq_llr_sos ? eq_llr_desc[`MRX_DESC_LLR_SHIFT] : shift_reg;
  wire bank = eq_llr_sos ? eq_llr_desc[`MRX_DESC_BANK] : bank_reg;

  // The ready is formed from flops alone, so a marker also waits for a free
  // write half, to keep the input link off the output's timing budget
  wire ready = rst_n && !marker_pending_reg && !half_full_reg[write_half_reg];
  wire take = eq_llr_valid && ready;
  wire take_re = take && !eq_llr_marker;
  wire cluster_done = take_re && eq_llr_eoc;

  assign llr_eq_ready = ready;

  // Per-half cluster fields
  reg [SLOT_W:0] meta_count_reg  [0:1];
  reg [     8:0] meta_cluster_reg[0:1];
  reg            meta_erase_reg  [0:1];
  reg            meta_eos_reg    [0:1];
  reg [     7:0] meta_frame_reg  [0:1];
  reg [     7:0] meta_symbol_reg [0:1];
  reg [     3:0] meta_user_reg   [0:1];
  reg [     1:0] meta_mod0_reg   [0:1];
  reg [     1:0] meta_mod1_reg   [0:1];
  reg [     3:0] meta_shift_reg  [0:1];
  reg            meta_bank_reg   [0:1];

  always @(posedge gated_clk) begin
    if (!rst_n) begin
      write_half_reg  <= 1'b0;
      write_index_reg <= {SLOT_W{1'b0}};
      frame_reg       <= 8'd0;
      symbol_reg      <= 8'd0;
      user_reg        <= 4'd0;
      mod0_reg        <= 2'd0;
      mod1_reg        <= 2'd0;
      shift_reg       <= 4'd0;
      bank_reg        <= 1'b0;
    end else begin
      if (take && eq_llr_sos) begin
        frame_reg  <= frame;
        symbol_reg <= symbol;
        user_reg   <= user;
        mod0_reg   <= mod0;
        mod1_reg   <= mod1;
        shift_reg  <= shift;
        bank_reg   <= bank;
      end
      if (cluster_done) begin
        write_half_reg  <= !write_half_reg;
        write_index_reg <= {SLOT_W{1'b0}};
      end else if (take_re) begin
        write_index_reg <= write_index_reg + 1'b1;
      end
    end
  end

  // The cluster fields are taken with its first RE so that layer 0 can be
  // read while the cluster is still arriving. Count and EOS follow its last RE.
  wire cluster_start = take_re && (write_index_reg == {SLOT_W{1'b0}});

  always @(posedge gated_clk) begin
    if (cluster_start) begin
      meta_cluster_reg[write_half_reg] <= eq_llr_cluster;
      meta_erase_reg[write_half_reg]   <= eq_llr_erase;
      meta_frame_reg[write_half_reg]   <= frame;
      meta_symbol_reg[write_half_reg]  <= symbol;
      meta_user_reg[write_half_reg]    <= user;
      meta_mod0_reg[write_half_reg]    <= mod0;
      meta_mod1_reg[write_half_reg]    <= mod1;
      meta_shift_reg[write_half_reg]   <= shift;
      meta_bank_reg[write_half_reg]    <= bank;
    end
    if (cluster_done) begin
      meta_count_reg[write_half_reg] <= {1'b0, write_index_reg} + 1'b1;
      meta_eos_reg[write_half_reg]   <= eq_llr_eos;
    end
  end

  // --------------------------------------------------------------------------
  // Cluster buffer
  // --------------------------------------------------------------------------
  reg               read_half_reg;
  reg  [SLOT_W-1:0] read_index_reg;
  reg  [       0:0] read_layer_reg;
  wire              issue;
  wire [  RE_W-1:0] read_data;

  mrx_ram_1r1w #(
      .DATA_W(RE_W),
      .DEPTH (64),
      .ADDR_W(SLOT_W + 1)
  ) u_cluster_ram (
      .clk      (gated_clk),
      .wr_enable(take_re),
      .wr_addr  ({write_half_reg, write_index_reg}),
      .wr_data  ({eq_llr_sinr, eq_llr_symbol}),
      .rd_enable(issue),
      .rd_addr  ({read_half_reg, read_index_reg}),
      .rd_data  (read_data)
  );

  // --------------------------------------------------------------------------
  // Reader, one layer of one RE per clock
  // --------------------------------------------------------------------------
  // A read issues only while the entry FIFO has room for it and every read
  // in flight, so the read pipeline never stalls and the sink's ready stops
  // only new reads.
  reg [5:0] inflight_reg;
  wire [ENTRY_LEVEL_W-1:0] entry_level;
  wire [6:0] credit_used = {1'b0, inflight_reg} + {1'b0, entry_level};
  wire credit_ok = credit_used < ENTRY_DEPTH[6:0];
  wire read_full = half_full_reg[read_half_reg];
  wire last_in_layer = read_full && (({1'b0, read_index_reg} + 1'b1) == meta_count_reg[read_half_reg]);
  wire last_layer = (read_layer_reg == LAST_LAYER);
  wire release_half = issue && last_in_layer && last_layer;

  // With two layers, layer 0 follows the writer through a cluster that is
  // still arriving. The last layer waits for the whole cluster, because its
  // EOS flag is known only with the last RE.
  wire streaming = (LAST_LAYER != 1'b0) && (read_half_reg == write_half_reg)
      && (read_layer_reg == 1'b0) && (read_index_reg < write_index_reg);

  assign issue = (read_full || streaming) && credit_ok;

  always @(posedge gated_clk) begin
    if (!rst_n) begin
      half_full_reg  <= 2'b00;
      read_half_reg  <= 1'b0;
      read_index_reg <= {SLOT_W{1'b0}};
      read_layer_reg <= 1'b0;
    end else begin
      if (cluster_done) half_full_reg[write_half_reg] <= 1'b1;
      if (release_half) half_full_reg[read_half_reg] <= 1'b0;
      if (issue) begin
        if (last_in_layer) begin
          read_index_reg <= {SLOT_W{1'b0}};
          if (last_layer) begin
            read_layer_reg <= 1'b0;
            read_half_reg  <= !read_half_reg;
          end else begin
            read_layer_reg <= read_layer_reg + 1'b1;
          end
        end else begin
          read_index_reg <= read_index_reg + 1'b1;
        end
      end
    end
  end

  // Sideband to the returning read
  wire [31:0] issue_user = {
    meta_erase_reg[read_half_reg],
    meta_eos_reg[read_half_reg] && last_layer,
    meta_user_reg[read_half_reg],
    read_layer_reg,
    meta_cluster_reg[read_half_reg],
    meta_symbol_reg[read_half_reg],
    meta_frame_reg[read_half_reg]
  };

  reg [READ_LAT-1:0] side_valid_reg;
  reg [TAG_W-1:0] side_tag_reg[0:READ_LAT-1];
  reg [1:0] side_mod_reg[0:READ_LAT-1];
  reg [3:0] side_shift_reg[0:READ_LAT-1];
  reg side_erase_reg[0:READ_LAT-1];
  reg [0:0] side_layer_reg[0:READ_LAT-1];

  always @(posedge gated_clk) begin
    if (!rst_n) side_valid_reg <= {READ_LAT{1'b0}};
    else side_valid_reg <= {side_valid_reg[READ_LAT-2:0], issue};
  end

  always @(posedge gated_clk) begin : p_sideband
    integer step;

    side_tag_reg[0] <= {last_in_layer, issue_user, meta_bank_reg[read_half_reg]};
    side_mod_reg[0]   <= read_layer_reg[0] ? meta_mod1_reg[read_half_reg] : meta_mod0_reg[read_half_reg];
    side_shift_reg[0] <= meta_shift_reg[read_half_reg];
    side_erase_reg[0] <= meta_erase_reg[read_half_reg];
    side_layer_reg[0] <= read_layer_reg;
    for (step = 1; step < READ_LAT; step = step + 1) begin
      side_tag_reg[step]   <= side_tag_reg[step-1];
      side_mod_reg[step]   <= side_mod_reg[step-1];
      side_shift_reg[step] <= side_shift_reg[step-1];
      side_erase_reg[step] <= side_erase_reg[step-1];
      side_layer_reg[step] <= side_layer_reg[step-1];
    end
  end

  wire             read_layer = side_layer_reg[READ_LAT-1][0] && (L > 1);
  wire [     31:0] read_symbol = read_layer ? read_data[32*(L-1)+:32] : read_data[31:0];
  wire [     15:0] read_sinr = read_layer ? read_data[32*L+16*(L-1)+:16] : read_data[32*L+:16];

  // --------------------------------------------------------------------------
  // Demapper
  // --------------------------------------------------------------------------
  wire             demap_valid;
  wire [TAG_W-1:0] demap_tag;
  wire [     63:0] demap_llr;
  wire [      3:0] demap_count;
  wire             demap_saturated;

  mrx_llr_demap #(
      .TAG_W(TAG_W)
  ) u_demap (
      .clk          (gated_clk),
      .rst_n        (rst_n),
      .in_valid     (side_valid_reg[READ_LAT-1]),
      .in_tag       (side_tag_reg[READ_LAT-1]),
      .in_symbol    (read_symbol),
      .in_sinr      (read_sinr),
      .in_mod       (side_mod_reg[READ_LAT-1]),
      .in_shift     (side_shift_reg[READ_LAT-1]),
      .in_erase     (side_erase_reg[READ_LAT-1]),
      .out_valid    (demap_valid),
      .out_tag      (demap_tag),
      .out_llr      (demap_llr),
      .out_count    (demap_count),
      .out_saturated(demap_saturated)
  );

  // --------------------------------------------------------------------------
  // Entry FIFO, packer and output FIFO
  // --------------------------------------------------------------------------
  wire                   entry_fifo_valid;
  wire [    ENTRY_W-1:0] entry_fifo_data;
  wire                   entry_ready;
  wire [    ENTRY_W-1:0] demap_entry = {demap_tag, demap_count, demap_llr};

  // A demapped layer that finds the entry FIFO empty goes to the packer at
  // once, and enters the FIFO only if the packer does not take it
  wire                   entry_valid = entry_fifo_valid || demap_valid;
  wire [    ENTRY_W-1:0] entry_data = entry_fifo_valid ? entry_fifo_data : demap_entry;
  wire                   entry_push = demap_valid && (entry_fifo_valid || !entry_ready);
  wire                   pack_valid;
  wire                   pack_ready;
  wire [           63:0] pack_data;
  wire [            7:0] pack_keep;
  wire                   pack_last;
  wire [           31:0] pack_user;
  wire                   pack_bank;
  wire                   pack_busy;
  wire                   out_valid;
  wire [      OUT_W-1:0] out_data;

  // Credits keep the entry FIFO from filling, so its ready is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire                   entry_s_ready;
  wire [OUT_LEVEL_W-1:0] out_level;
  /* verilator lint_on UNUSEDSIGNAL */

  mrx_fifo #(
      .DATA_W (ENTRY_W),
      .DEPTH  (ENTRY_DEPTH),
      .LEVEL_W(ENTRY_LEVEL_W)
  ) u_entry_fifo (
      .clk    (gated_clk),
      .rst_n  (rst_n),
      .s_valid(entry_push),
      .s_ready(entry_s_ready),
      .s_data (demap_entry),
      .m_valid(entry_fifo_valid),
      .m_ready(entry_ready),
      .m_data (entry_fifo_data),
      .level  (entry_level)
  );

  mrx_llr_pack u_pack (
      .clk      (gated_clk),
      .rst_n    (rst_n),
      .in_valid (entry_valid),
      .in_ready (entry_ready),
      .in_llr   (entry_data[63:0]),
      .in_count (entry_data[67:64]),
      .in_last  (entry_data[ENTRY_W-1]),
      .in_user  (entry_data[ENTRY_W-2-:32]),
      .in_bank  (entry_data[68]),
      .out_valid(pack_valid),
      .out_ready(pack_ready),
      .out_data (pack_data),
      .out_keep (pack_keep),
      .out_last (pack_last),
      .out_user (pack_user),
      .out_bank (pack_bank),
      .busy     (pack_busy)
  );

  mrx_fifo #(
      .DATA_W (OUT_W),
      .DEPTH  (OUT_DEPTH),
      .LEVEL_W(OUT_LEVEL_W)
  ) u_out_fifo (
      .clk    (gated_clk),
      .rst_n  (rst_n),
      .s_valid(pack_valid),
      .s_ready(pack_ready),
      .s_data ({pack_bank, pack_user, pack_last, pack_keep, pack_data}),
      .m_valid(out_valid),
      .m_ready(m_axis_llr_tready),
      .m_data (out_data),
      .level  (out_level)
  );

  assign m_axis_llr_tvalid = rst_n && out_valid;
  assign m_axis_llr_tdata  = out_data[63:0];
  assign m_axis_llr_tkeep  = out_data[71:64];
  assign m_axis_llr_tlast  = out_data[72];
  assign m_axis_llr_tuser  = out_data[104:73];

  wire        out_take = m_axis_llr_tvalid && m_axis_llr_tready;
  wire        symbol_done = out_take && m_axis_llr_tlast && m_axis_llr_tuser[30];

  // --------------------------------------------------------------------------
  // Retirement, events and status
  // --------------------------------------------------------------------------
  reg         retire_valid_reg;
  reg         retire_bank_reg;
  reg         saturated_event_reg;
  reg  [ 5:0] inflight_next;
  reg  [31:0] beat_count_reg;
  reg  [31:0] packet_count_reg;

  always @(*) begin
    inflight_next = inflight_reg;
    if (issue) inflight_next = inflight_next + 1'b1;
    if (demap_valid) inflight_next = inflight_next - 1'b1;
  end

  // A symbol leaving the port retires first, and a waiting marker follows
  always @(posedge gated_clk) begin
    if (!rst_n) begin
      retire_valid_reg    <= 1'b0;
      retire_bank_reg     <= 1'b0;
      marker_pending_reg  <= 1'b0;
      marker_bank_reg     <= 1'b0;
      saturated_event_reg <= 1'b0;
      inflight_reg        <= 6'd0;
      beat_count_reg      <= 32'd0;
      packet_count_reg    <= 32'd0;
    end else begin
      inflight_reg        <= inflight_next;
      saturated_event_reg <= demap_valid && demap_saturated;
      retire_valid_reg    <= symbol_done || marker_pending_reg;
      retire_bank_reg     <= symbol_done ? out_data[OUT_W-1] : marker_bank_reg;
      if (take && eq_llr_marker) begin
        marker_pending_reg <= 1'b1;
        marker_bank_reg    <= bank;
      end else if (!symbol_done) begin
        marker_pending_reg <= 1'b0;
      end
      if (out_take) beat_count_reg <= beat_count_reg + 1'b1;
      if (out_take && m_axis_llr_tlast) packet_count_reg <= packet_count_reg + 1'b1;
    end
  end

  assign retire_valid = retire_valid_reg;
  assign retire_bank = retire_bank_reg;

  assign busy = (|half_full_reg) || (inflight_reg != 6'd0) || entry_valid || pack_busy || out_valid
      || streaming || marker_pending_reg || retire_valid_reg || saturated_event_reg
      || (|side_valid_reg);

  assign events = {{(31 - `MRX_EVT_LLR_SAT) {1'b0}}, saturated_event_reg, {`MRX_EVT_LLR_SAT{1'b0}}};

  assign sts_beats = beat_count_reg;
  assign sts_packets = packet_count_reg;

  // Unused inputs
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_inputs = |{eq_llr_soc, eq_llr_desc};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
