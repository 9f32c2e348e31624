// ============================================================================
// mrx_fft_pingpong.v : output queue and ping-pong half ownership
// ============================================================================

module mrx_fft_pingpong #(
    parameter integer ADDR_W = 12,
    parameter integer DATA_W = 32,
    parameter integer SLOT_W = 2
) (
    input  wire              clk,
    input  wire              rst_n,
    // allocation at the start of a window
    input  wire              alloc_valid,
    input  wire              alloc_marker,
    input  wire              early_allowed,
    input  wire              early_half,
    output wire              alloc_half,
    output wire [SLOT_W-1:0] alloc_slot,
    output wire              can_alloc_frame,
    output wire              can_alloc_marker,
    // writes from the pipeline
    input  wire              write_valid,
    input  wire              write_last,
    input  wire [SLOT_W-1:0] write_slot,
    input  wire [ADDR_W-1:0] write_addr,
    input  wire [DATA_W-1:0] write_data,
    // consumer side
    output wire              head_valid,
    output wire              head_marker,
    output wire              head_half,
    output wire [SLOT_W-1:0] head_slot,
    input  wire              map_done,
    input  wire              map_rd_en,
    input  wire              map_rd_half,
    input  wire [ADDR_W-1:0] map_rd_addr,
    // RAM halves
    output wire [       1:0] ram_enable,
    output wire [       1:0] ram_write,
    output wire [       1:0] ram_read,
    output wire [ADDR_W-1:0] ram_addr0,
    output wire [ADDR_W-1:0] ram_addr1,
    output wire [DATA_W-1:0] ram_wdata,
    // state
    output wire [       1:0] map_owned,
    output reg  [       1:0] claimed,
    output reg  [       1:0] reclaimed,
    output reg  [  SLOT_W:0] level,
    output wire              frame_done,
    output wire              write_blocked
);

  localparam integer DEPTH = 1 << SLOT_W;

  reg [DEPTH-1:0] entry_valid;
  reg [DEPTH-1:0] entry_marker;
  reg [DEPTH-1:0] entry_half;
  reg [DEPTH-1:0] entry_complete;
  reg [SLOT_W-1:0] head_reg;
  reg [SLOT_W-1:0] tail_reg;

  // --------------------------------------------------------------------------
  // Allocation and release
  // --------------------------------------------------------------------------
  // With early_allowed a frame may claim early_half while another frame still
  // holds it, because that half is known to return before the frame's first
  // write. The claim then passes from the returned entry to the new one
  // without a free state.
  wire full = (level == DEPTH[SLOT_W:0]);
  wire free_half = !(claimed[0] && claimed[1]);
  wire early = early_allowed && !reclaimed[early_half];
  wire pick_half = free_half ? claimed[0] : early_half;
  wire pop = map_done && head_valid;
  wire push = alloc_valid && (alloc_marker ? can_alloc_marker : can_alloc_frame);
  // An early claim in the cycle its half returns simply keeps the claim
  wire early_push = push && !alloc_marker && !free_half;
  wire pop_half = entry_half[head_reg];
  wire transfer = early_push && pop && !head_marker && (pick_half == pop_half);
  wire write_live = write_valid && entry_valid[write_slot] &&
                    !entry_marker[write_slot] && !entry_complete[write_slot];
  wire write_half = entry_half[write_slot];
  wire [SLOT_W-1:0] write_age = write_slot - head_reg;
  reg older_holder;
  reg [SLOT_W-1:0] entry_age;
  integer index;

  // A half belongs to its oldest holder, which covers a frame presented to
  // mrx_map, so a younger frame that claimed it early cannot write yet.
  always @(*) begin
    older_holder = 1'b0;
    for (index = 0; index < DEPTH; index = index + 1) begin
      entry_age = index[SLOT_W-1:0] - head_reg;
      if (entry_valid[index] && !entry_marker[index] && (entry_half[index] == write_half) &&
          (entry_age < write_age))
        older_holder = 1'b1;
    end
  end

  wire write_ok = write_live && !older_holder;

  assign can_alloc_marker = !full;
  assign can_alloc_frame  = !full && (free_half || early);
  assign alloc_slot       = tail_reg;
  assign alloc_half       = pick_half;
  assign frame_done       = write_live && write_last;
  assign write_blocked    = write_live && older_holder;

  always @(posedge clk) begin
    if (!rst_n) begin
      entry_valid    <= {DEPTH{1'b0}};
      entry_marker   <= {DEPTH{1'b0}};
      entry_half     <= {DEPTH{1'b0}};
      entry_complete <= {DEPTH{1'b0}};
      head_reg       <= {SLOT_W{1'b0}};
      tail_reg       <= {SLOT_W{1'b0}};
      level          <= {(SLOT_W + 1) {1'b0}};
      claimed        <= 2'b00;
      reclaimed      <= 2'b00;
    end else begin
      if (frame_done) entry_complete[write_slot] <= 1'b1;

      if (pop) begin
        entry_valid[head_reg] <= 1'b0;
        head_reg              <= head_reg + 1'b1;
        if (!entry_marker[head_reg]) begin
          if (reclaimed[entry_half[head_reg]]) reclaimed[entry_half[head_reg]] <= 1'b0;
          else if (!transfer) claimed[entry_half[head_reg]] <= 1'b0;
        end
      end

      if (push) begin
        entry_valid[tail_reg]    <= 1'b1;
        entry_marker[tail_reg]   <= alloc_marker;
        entry_half[tail_reg]     <= pick_half;
        entry_complete[tail_reg] <= alloc_marker;
        tail_reg                 <= tail_reg + 1'b1;
        if (!alloc_marker && free_half) claimed[pick_half] <= 1'b1;
        if (early_push && !transfer) reclaimed[pick_half] <= 1'b1;
      end

      if (push && !pop) level <= level + 1'b1;
      else if (pop && !push) level <= level - 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Presentation
  // --------------------------------------------------------------------------
  assign head_valid = entry_valid[head_reg] && entry_complete[head_reg];
  assign head_marker = entry_marker[head_reg];
  assign head_half = entry_half[head_reg];
  assign head_slot = head_reg;
  assign map_owned = {2{head_valid && !head_marker}} & {head_half, !head_half};

  // --------------------------------------------------------------------------
  // RAM ports
  // --------------------------------------------------------------------------
  // A write reaches only the half of an unfinished frame that holds it
  // first, and a read only the half presented to mrx_map.
  assign ram_write = {2{write_ok}} & {write_half, !write_half};
  assign ram_read = {2{map_rd_en}} & {map_rd_half, !map_rd_half} & map_owned;
  assign ram_enable = ram_write | ram_read;
  assign ram_addr0 = ram_write[0] ? write_addr : map_rd_addr;
  assign ram_addr1 = ram_write[1] ? write_addr : map_rd_addr;
  assign ram_wdata = write_data;

endmodule
