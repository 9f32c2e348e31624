// ============================================================================
// mrx_ctl_dma_pack.v : report entry packer and two-beat staging queue
// ============================================================================

module mrx_ctl_dma_pack #(
    parameter integer ENTRY_W = 64
) (
    input wire clk,
    input wire rst_n,
    input wire flush,

    // Entries of the record being built
    input  wire               start,
    input  wire               entry_valid,
    input  wire [ENTRY_W-1:0] entry_data,
    input  wire               entry_slot,
    input  wire               end_valid,
    output reg                cut,
    output reg                cut_slot,

    // Staging head towards the record FIFO
    output wire         stage_valid,
    output wire [129:0] stage_data,
    output wire         stage_slot,
    input  wire         stage_grant,
    output wire [  1:0] stage_slots
);

  localparam integer PER_BEAT = 128 / ENTRY_W;
  localparam integer ACC_N = (PER_BEAT > 1) ? PER_BEAT - 1 : 1;
  localparam integer WORDS_PER_ENTRY = ENTRY_W / 32;
  localparam [1:0] ENTRY_WORDS = WORDS_PER_ENTRY[1:0];
  localparam integer LAST_FILL_INT = PER_BEAT - 1;
  localparam [1:0] LAST_FILL = LAST_FILL_INT[1:0];

  // --------------------------------------------------------------------------
  // Beat assembly
  // --------------------------------------------------------------------------
  reg     [ACC_N*ENTRY_W-1:0] acc_reg;
  reg     [              1:0] fill_reg;

  wire    [              1:0] fill_base = start ? 2'd0 : fill_reg;
  wire                        beat_full = entry_valid & (fill_base == LAST_FILL);
  reg     [ACC_N*ENTRY_W-1:0] acc_next;
  reg     [              1:0] fill_next;
  integer                     position;

  always @(*) begin
    acc_next = acc_reg;
    for (position = 0; position < ACC_N; position = position + 1) begin
      if (entry_valid && !beat_full && fill_base == position[1:0]) begin
        acc_next[position*ENTRY_W+:ENTRY_W] = entry_data;
      end
    end
    if (beat_full) fill_next = 2'd0;
    else if (entry_valid) fill_next = fill_base + 2'd1;
    else fill_next = fill_base;
  end

  // A partial beat leaves at the record end, the low words valid
  wire         partial = end_valid & ~beat_full & (fill_next != 2'd0);
  wire [  1:0] partial_words = fill_next * ENTRY_WORDS;
  wire [127:0] full_beat;
  wire [127:0] partial_beat;

  generate
    if (PER_BEAT > 1) begin : g_multi
      assign full_beat = {entry_data, acc_reg};
      assign partial_beat = {{(128 - ACC_N * ENTRY_W) {1'b0}}, acc_next};
    end else begin : g_single
      assign full_beat = entry_data;
      assign partial_beat = 128'd0;
    end
  endgenerate

  wire         beat_valid = beat_full | partial;
  wire [129:0] beat_data = beat_full ? {2'd0, full_beat} : {partial_words, partial_beat};

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      fill_reg <= 2'd0;
    end else if (entry_valid || start || end_valid) begin
      fill_reg <= end_valid ? 2'd0 : fill_next;
    end
  end

  always @(posedge clk) begin
    if (entry_valid) acc_reg <= acc_next;
  end

  // --------------------------------------------------------------------------
  // Staging queue
  // --------------------------------------------------------------------------
  reg  [129:0] head_data_reg;
  reg          head_slot_reg;
  reg  [129:0] tail_data_reg;
  reg          tail_slot_reg;
  reg  [  1:0] count_reg;

  wire         pop = stage_grant & (count_reg != 2'd0);
  wire         room = (count_reg != 2'd2) | pop;
  wire         push = beat_valid & room;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      count_reg <= 2'd0;
      cut       <= 1'b0;
    end else begin
      count_reg <= count_reg + {1'b0, push} - {1'b0, pop};
      cut       <= beat_valid & ~room;
    end
  end

  always @(posedge clk) begin
    cut_slot <= entry_slot;
  end

  always @(posedge clk) begin
    if (push && (count_reg == 2'd0 || (count_reg == 2'd1 && pop))) begin
      head_data_reg <= beat_data;
      head_slot_reg <= entry_slot;
    end else if (pop) begin
      head_data_reg <= tail_data_reg;
      head_slot_reg <= tail_slot_reg;
    end
    if (push && ((count_reg == 2'd1 && !pop) || count_reg == 2'd2)) begin
      tail_data_reg <= beat_data;
      tail_slot_reg <= entry_slot;
    end
  end

  assign stage_valid = (count_reg != 2'd0);
  assign stage_data = head_data_reg;
  assign stage_slot = head_slot_reg;
  assign stage_slots[0] = ((count_reg != 2'd0) & ~head_slot_reg) |
      ((count_reg == 2'd2) & ~tail_slot_reg);
  assign stage_slots[1] = ((count_reg != 2'd0) & head_slot_reg) |
      ((count_reg == 2'd2) & tail_slot_reg);

endmodule
