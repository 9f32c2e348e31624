// ============================================================================
// mrx_fft_slots.v : output slots, output queue and frame admission
// ============================================================================

module mrx_fft_slots #(
    parameter integer ADDR_W  = 12,
    parameter integer DATA_W  = 32,
    parameter integer TAG_W   = 178,
    parameter integer FIRST_W = 16,
    parameter integer MARGIN  = 4
) (
    input  wire               clk,
    input  wire               rst_n,
    // offer of a sof beat
    input  wire               offer_valid,
    input  wire               offer_marker,
    input  wire               offer_ok,
    input  wire [FIRST_W-1:0] offer_first_write,
    input  wire [  TAG_W-1:0] offer_tag,
    output reg                ready,
    output wire               accept,
    output wire [        1:0] accept_entry,
    // writes from the pipeline
    input  wire               write_valid,
    input  wire               write_last,
    input  wire [        1:0] write_entry,
    input  wire [ ADDR_W-1:0] write_addr,
    input  wire [ DATA_W-1:0] write_data,
    // link to mrx_map
    output wire               head_valid,
    output wire               head_marker,
    output wire [        1:0] head_entry,
    output wire [        1:0] head_slot,
    output wire [  TAG_W-1:0] head_tag,
    input  wire               map_take,
    input  wire               map_done,
    input  wire [   ADDR_W:0] map_left,
    input  wire               map_rd_en,
    input  wire [        1:0] map_rd_slot,
    input  wire [ ADDR_W-1:0] map_rd_addr,
    output wire [ DATA_W-1:0] map_rd_data,
    // state
    output reg  [        2:0] claimed,
    output reg  [        2:0] map_owned,
    output reg  [        1:0] claim_slot,
    output reg  [        1:0] release_slot,
    output reg  [        2:0] level,
    output wire               frame_done,
    output wire               slot_wait,
    // RAM pins, for the proof and the bound checker
    output wire [        2:0] ram_enable,
    output wire [        2:0] ram_write
);

  localparam integer SLOTS = 3;
  localparam integer ENTRIES = 4;
  localparam [1:0] LAST_SLOT = 2'd2;

  function [1:0] next_slot;
    input [1:0] slot;
    begin
      next_slot = (slot == LAST_SLOT) ? 2'd0 : slot + 2'd1;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Output queue
  // --------------------------------------------------------------------------
  reg [ENTRIES-1:0] entry_valid;
  reg [ENTRIES-1:0] entry_marker;
  reg [ENTRIES-1:0] entry_complete;
  reg [        1:0] entry_slot     [0:ENTRIES-1];
  reg [  TAG_W-1:0] entry_tag      [0:ENTRIES-1];
  reg [        1:0] head_reg;
  reg [        1:0] tail_reg;
  reg               marker_queued;
  reg               head_valid_reg;

  wire take = map_take && head_valid;
  wire take_frame = take && !head_marker;

  // head_valid enters the gate enable of mrx_map, so it is kept in a flop
  // loaded from the next queue state rather than decoded from the head entry
  assign head_valid  = head_valid_reg;
  assign head_marker = entry_marker[head_reg];
  assign head_entry  = head_reg;
  assign head_slot   = entry_slot[head_reg];
  assign head_tag    = entry_tag[head_reg];

  // --------------------------------------------------------------------------
  // Admission
  // --------------------------------------------------------------------------
  // A slot that mrx_map holds is claimed early only while mrx_map reads it,
  // which is the oldest slot it holds. map_left then bounds its release.
  localparam [FIRST_W+1:0] MARGIN_WIDE = MARGIN[FIRST_W+1:0];

  wire [FIRST_W+1:0] left_wide = {{(FIRST_W + 1 - ADDR_W) {1'b0}}, map_left};
  wire [FIRST_W+1:0] release_margin = left_wide + MARGIN_WIDE;
  wire               release_in_time = (map_left != {(ADDR_W + 1) {1'b0}}) &&
                                       (release_margin <= {2'b00, offer_first_write});
  wire               slot_free = !claimed[claim_slot] && !map_owned[claim_slot];
  wire               slot_soon = !claimed[claim_slot] && map_owned[claim_slot] &&
                                 (release_slot == claim_slot) && release_in_time;
  wire               admissible = offer_ok && (offer_marker ? !marker_queued : (slot_free || slot_soon));

  assign accept       = offer_valid && ready;
  assign accept_entry = tail_reg;
  assign slot_wait    = offer_valid && offer_ok && !offer_marker && !(slot_free || slot_soon);

  // Ready is decided from the previous cycle of the same offer, which the
  // link holds until it is accepted. Every condition only improves until an
  // acceptance, so the decision still holds when it is used.
  always @(posedge clk) begin
    if (!rst_n) ready <= 1'b0;
    else ready <= offer_valid && !accept && admissible;
  end

  // --------------------------------------------------------------------------
  // Queue and slot state
  // --------------------------------------------------------------------------
  wire accept_frame = accept && !offer_marker;
  wire write_complete = write_valid && write_last;

  assign frame_done = write_complete;

  // Next queue state
  reg  [ENTRIES-1:0] entry_valid_next;
  reg  [ENTRIES-1:0] entry_complete_next;
  wire [        1:0] head_next = take ? head_reg + 2'd1 : head_reg;

  always @(*) begin
    entry_valid_next = entry_valid;
    if (take) entry_valid_next[head_reg] = 1'b0;
    if (accept) entry_valid_next[tail_reg] = 1'b1;

    entry_complete_next = entry_complete;
    if (write_complete) entry_complete_next[write_entry] = 1'b1;
    if (accept) entry_complete_next[tail_reg] = offer_marker;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      entry_valid    <= {ENTRIES{1'b0}};
      head_valid_reg <= 1'b0;
      head_reg       <= 2'd0;
      tail_reg       <= 2'd0;
      level          <= 3'd0;
      marker_queued  <= 1'b0;
      claim_slot     <= 2'd0;
      release_slot   <= 2'd0;
    end else begin
      entry_valid    <= entry_valid_next;
      head_valid_reg <= entry_valid_next[head_next] && entry_complete_next[head_next];
      head_reg       <= head_next;
      if (accept) tail_reg <= tail_reg + 2'd1;
      if (accept && !take) level <= level + 3'd1;
      else if (take && !accept) level <= level - 3'd1;

      if (accept && offer_marker) marker_queued <= 1'b1;
      else if (take && head_marker) marker_queued <= 1'b0;

      if (accept_frame) claim_slot <= next_slot(claim_slot);
      if (map_done) release_slot <= next_slot(release_slot);
    end
  end

  integer index;

  always @(posedge clk) begin
    if (!rst_n) begin
      claimed   <= 3'b000;
      map_owned <= 3'b000;
    end else begin
      for (index = 0; index < SLOTS; index = index + 1) begin
        if (accept_frame && claim_slot == index[1:0]) claimed[index] <= 1'b1;
        else if (take_frame && head_slot == index[1:0]) claimed[index] <= 1'b0;

        if (take_frame && head_slot == index[1:0]) map_owned[index] <= 1'b1;
        else if (map_done && release_slot == index[1:0]) map_owned[index] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) entry_complete <= {ENTRIES{1'b0}};
    else entry_complete <= entry_complete_next;
  end

  always @(posedge clk) begin
    if (accept) begin
      entry_marker[tail_reg] <= offer_marker;
      entry_slot[tail_reg]   <= claim_slot;
      entry_tag[tail_reg]    <= offer_tag;
    end
  end

  // --------------------------------------------------------------------------
  // Slot RAMs
  // --------------------------------------------------------------------------
  // Writes are never held or dropped. The admission rule keeps them out of a
  // slot that mrx_map owns, and the bound checker and the proof assert it.
  wire [       1:0] write_slot = entry_slot[write_entry];
  wire [DATA_W-1:0] slot_rdata     [0:SLOTS-1];
  reg  [       1:0] read_slot_pipe [      0:2];

  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      localparam [1:0] SELF = slot;
      wire slot_write = write_valid && (write_slot == SELF);
      wire slot_read = map_rd_en && (map_rd_slot == SELF) && map_owned[slot];

      assign ram_enable[slot] = slot_write || slot_read;
      assign ram_write[slot]  = slot_write;

      mrx_ram_sp #(
          .DATA_W(DATA_W),
          .DEPTH (1 << ADDR_W),
          .ADDR_W(ADDR_W)
      ) u_ram (
          .clk   (clk),
          .enable(ram_enable[slot]),
          .write (ram_write[slot]),
          .addr  (slot_write ? write_addr : map_rd_addr),
          .wdata (write_data),
          .rdata (slot_rdata[slot])
      );
    end
  endgenerate

  always @(posedge clk) begin
    read_slot_pipe[0] <= map_rd_slot;
    read_slot_pipe[1] <= read_slot_pipe[0];
    read_slot_pipe[2] <= read_slot_pipe[1];
  end

  assign map_rd_data = (read_slot_pipe[2] == 2'd2) ? slot_rdata[2] :
                       (read_slot_pipe[2] == 2'd1) ? slot_rdata[1] : slot_rdata[0];

endmodule
