// ============================================================================
// mrx_cp_marker.v : window marking and missed-sample check of fe beats
// ============================================================================

module mrx_cp_marker #(
    parameter integer NUM_ANT      = 4,
    parameter integer FFT_LOG2_MAX = 12,
    parameter integer QUEUE_LOG2   = 6
) (
    input wire clk,
    input wire rst_n,

    // registered fe beat and its sample boundary
    input wire        in_valid,
    input wire [ 1:0] in_ant,
    input wire [31:0] in_data,
    input wire        new_sample,

    // window that starts on this sample
    input wire                    window_start,
    input wire [  QUEUE_LOG2-1:0] window_entry,
    input wire [     NUM_ANT-1:0] window_mask,
    input wire [FFT_LOG2_MAX:0]   window_n_m1,

    // open window, for the power hold
    output wire               open_valid,
    output wire [NUM_ANT-1:0] open_mask,

    // marked beats to the lanes
    output wire                  beat_valid,
    output wire [           1:0] beat_ant,
    output wire [          31:0] beat_data,
    output wire [          15:0] beat_mag,
    output wire                  beat_wr_old,
    output wire                  beat_close,
    output wire                  beat_wr_new,
    output wire [QUEUE_LOG2-1:0] beat_entry_new,

    // windows with a lane that missed a sample
    output wire [             1:0] miss_valid,
    output wire [2*QUEUE_LOG2-1:0] miss_entry,

    output wire busy
);

  localparam integer POS_W = FFT_LOG2_MAX + 1;
  localparam integer Q = QUEUE_LOG2;
  localparam [2:0] ANT_COUNT = NUM_ANT[2:0];

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  reg open_valid_reg, open_valid_next;
  reg [POS_W-1:0] open_left_reg, open_left_next;
  reg [Q-1:0] open_entry_reg, open_entry_next;
  reg [NUM_ANT-1:0] open_mask_reg, open_mask_next;

  reg smp_old_reg, smp_old_next;
  reg smp_last_reg, smp_last_next;
  reg smp_new_reg, smp_new_next;
  reg [Q-1:0] smp_entry_new_reg, smp_entry_new_next;
  reg [Q-1:0] smp_entry_old_reg, smp_entry_old_next;
  reg [NUM_ANT-1:0] smp_mask_old_reg, smp_mask_old_next;
  reg [NUM_ANT-1:0] smp_mask_new_reg, smp_mask_new_next;
  reg [NUM_ANT-1:0] got_reg, got_next;
  reg miss_open_reg, miss_open_next;
  reg [Q-1:0] miss_open_entry_reg, miss_open_entry_next;
  reg miss_closed_reg, miss_closed_next;
  reg [Q-1:0] miss_closed_entry_reg, miss_closed_entry_next;

  reg s2_valid_reg;
  reg [1:0] s2_ant_reg;
  reg [31:0] s2_data_reg;
  reg [15:0] s2_mag_reg;
  reg s2_wr_old_reg;
  reg s2_close_reg;
  reg s2_wr_new_reg;
  reg [Q-1:0] s2_entry_new_reg;

  // --------------------------------------------------------------------------
  // Sample magnitude
  // --------------------------------------------------------------------------
  wire [15:0] abs_i = in_data[15] ? (~in_data[15:0] + 1'b1) : in_data[15:0];
  wire [15:0] abs_q = in_data[31] ? (~in_data[31:16] + 1'b1) : in_data[31:16];
  wire [15:0] magnitude = (abs_i > abs_q) ? abs_i : abs_q;
  wire in_range = ({1'b0, in_ant} < ANT_COUNT);

  // --------------------------------------------------------------------------
  // Classification of the current sample
  // --------------------------------------------------------------------------
  reg cls_old;
  reg cls_last;
  reg cls_new;
  reg [Q-1:0] cls_entry_new;
  reg [NUM_ANT-1:0] cls_mask_old;
  reg [NUM_ANT-1:0] cls_mask_new;
  reg [NUM_ANT-1:0] gap_open;
  reg [NUM_ANT-1:0] gap_closed;
  reg [NUM_ANT-1:0] beat_onehot;
  integer a;

  always @* begin
    open_valid_next = open_valid_reg;
    open_left_next = open_left_reg;
    open_entry_next = open_entry_reg;
    open_mask_next = open_mask_reg;
    smp_old_next = smp_old_reg;
    smp_last_next = smp_last_reg;
    smp_new_next = smp_new_reg;
    smp_entry_new_next = smp_entry_new_reg;
    smp_entry_old_next = smp_entry_old_reg;
    smp_mask_old_next = smp_mask_old_reg;
    smp_mask_new_next = smp_mask_new_reg;
    miss_open_next = 1'b0;
    miss_open_entry_next = miss_open_entry_reg;
    miss_closed_next = 1'b0;
    miss_closed_entry_next = miss_closed_entry_reg;

    cls_old = smp_old_reg;
    cls_last = smp_last_reg;
    cls_new = smp_new_reg;
    cls_entry_new = smp_entry_new_reg;
    cls_mask_old = smp_mask_old_reg;
    cls_mask_new = smp_mask_new_reg;
    gap_open = {NUM_ANT{1'b0}};
    gap_closed = {NUM_ANT{1'b0}};

    // Lanes that delivered the current sample
    for (a = 0; a < NUM_ANT; a = a + 1) beat_onehot[a] = in_valid && (in_ant == a[1:0]);
    got_next = new_sample ? beat_onehot : (got_reg | beat_onehot);

    // A masked lane that missed the previous sample drops its windows and
    // gets no further beat of them, so a gap never reaches a lane FIFO.
    if (new_sample) begin
      gap_open = open_valid_reg ? (open_mask_reg & ~got_reg) : {NUM_ANT{1'b0}};
      gap_closed = (smp_old_reg && smp_last_reg) ? (smp_mask_old_reg & ~got_reg) : {NUM_ANT{1'b0}};
      miss_open_next = (gap_open != {NUM_ANT{1'b0}});
      miss_open_entry_next = open_entry_reg;
      miss_closed_next = (gap_closed != {NUM_ANT{1'b0}});
      miss_closed_entry_next = smp_entry_old_reg;
    end

    // Window marking of a new sample
    if (new_sample) begin
      cls_old = open_valid_reg;
      cls_last = open_valid_reg && (open_left_reg == {{(POS_W - 1) {1'b0}}, 1'b1});
      cls_mask_old = open_mask_reg & ~gap_open;
      cls_new = 1'b0;
      cls_entry_new = open_entry_reg;
      cls_mask_new = {NUM_ANT{1'b0}};
      smp_entry_old_next = open_entry_reg;
      if (open_valid_reg) begin
        open_left_next = open_left_reg - 1'b1;
        open_mask_next = cls_mask_old;
        if (cls_last) open_valid_next = 1'b0;
      end
      if (window_start) begin
        cls_new = 1'b1;
        cls_entry_new = window_entry;
        cls_mask_new = window_mask;
        open_valid_next = 1'b1;
        open_left_next = window_n_m1;
        open_entry_next = window_entry;
        open_mask_next = window_mask;
      end
      smp_old_next = cls_old;
      smp_last_next = cls_last;
      smp_new_next = cls_new;
      smp_entry_new_next = cls_entry_new;
      smp_mask_old_next = cls_mask_old;
      smp_mask_new_next = cls_mask_new;
    end
  end

  // --------------------------------------------------------------------------
  // State registers
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      open_valid_reg <= 1'b0;
      open_left_reg <= {POS_W{1'b0}};
      open_entry_reg <= {Q{1'b0}};
      open_mask_reg <= {NUM_ANT{1'b0}};
      smp_old_reg <= 1'b0;
      smp_last_reg <= 1'b0;
      smp_new_reg <= 1'b0;
      smp_entry_new_reg <= {Q{1'b0}};
      smp_entry_old_reg <= {Q{1'b0}};
      smp_mask_old_reg <= {NUM_ANT{1'b0}};
      smp_mask_new_reg <= {NUM_ANT{1'b0}};
      got_reg <= {NUM_ANT{1'b0}};
      miss_open_reg <= 1'b0;
      miss_open_entry_reg <= {Q{1'b0}};
      miss_closed_reg <= 1'b0;
      miss_closed_entry_reg <= {Q{1'b0}};
    end else begin
      open_valid_reg <= open_valid_next;
      open_left_reg <= open_left_next;
      open_entry_reg <= open_entry_next;
      open_mask_reg <= open_mask_next;
      smp_old_reg <= smp_old_next;
      smp_last_reg <= smp_last_next;
      smp_new_reg <= smp_new_next;
      smp_entry_new_reg <= smp_entry_new_next;
      smp_entry_old_reg <= smp_entry_old_next;
      smp_mask_old_reg <= smp_mask_old_next;
      smp_mask_new_reg <= smp_mask_new_next;
      got_reg <= got_next;
      miss_open_reg <= miss_open_next;
      miss_open_entry_reg <= miss_open_entry_next;
      miss_closed_reg <= miss_closed_next;
      miss_closed_entry_reg <= miss_closed_entry_next;
    end
  end

  // --------------------------------------------------------------------------
  // Marked beat stage
  // --------------------------------------------------------------------------
  reg [3:0] old_mask4;
  reg [3:0] new_mask4;

  always @* begin
    old_mask4 = 4'd0;
    new_mask4 = 4'd0;
    old_mask4[NUM_ANT-1:0] = cls_mask_old;
    new_mask4[NUM_ANT-1:0] = cls_mask_new;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_reg <= 1'b0;
      s2_ant_reg <= 2'd0;
      s2_data_reg <= 32'd0;
      s2_mag_reg <= 16'd0;
      s2_wr_old_reg <= 1'b0;
      s2_close_reg <= 1'b0;
      s2_wr_new_reg <= 1'b0;
      s2_entry_new_reg <= {Q{1'b0}};
    end else begin
      s2_valid_reg <= in_valid & in_range;
      s2_ant_reg <= in_ant;
      s2_data_reg <= in_data;
      s2_mag_reg <= magnitude;
      s2_wr_old_reg <= in_valid & in_range & cls_old & old_mask4[in_ant];
      s2_close_reg <= cls_last;
      s2_wr_new_reg <= in_valid & in_range & cls_new & new_mask4[in_ant];
      s2_entry_new_reg <= cls_entry_new;
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  assign open_valid = open_valid_reg;
  assign open_mask = open_mask_reg;
  assign beat_valid = s2_valid_reg;
  assign beat_ant = s2_ant_reg;
  assign beat_data = s2_data_reg;
  assign beat_mag = s2_mag_reg;
  assign beat_wr_old = s2_wr_old_reg;
  assign beat_close = s2_close_reg;
  assign beat_wr_new = s2_wr_new_reg;
  assign beat_entry_new = s2_entry_new_reg;
  assign miss_valid = {miss_closed_reg, miss_open_reg};
  assign miss_entry = {miss_closed_entry_reg, miss_open_entry_reg};
  assign busy = s2_valid_reg | open_valid_reg | miss_open_reg | miss_closed_reg;

endmodule
