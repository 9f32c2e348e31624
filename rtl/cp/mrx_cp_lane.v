// ============================================================================
// mrx_cp_lane.v : per-antenna window FIFO in single-port RAM
// ============================================================================

module mrx_cp_lane #(
    parameter integer FFT_LOG2_MAX = 12,
    parameter integer QUEUE_LOG2   = 6,
    parameter integer PTR_W        = FFT_LOG2_MAX
) (
    input wire clk,
    input wire rst_n,

    // marked beats of this antenna
    input wire                  beat_valid,
    input wire [          31:0] beat_data,
    input wire [          15:0] beat_mag,
    input wire                  beat_wr_old,
    input wire                  beat_close,
    input wire                  beat_wr_new,
    input wire [QUEUE_LOG2-1:0] beat_entry_new,

    // window bookkeeping
    input  wire                  discard,
    output wire                  open_valid,
    output wire [QUEUE_LOG2-1:0] open_entry,
    output wire                  close_valid,
    output wire [QUEUE_LOG2-1:0] close_entry,
    output wire [          15:0] close_peak,
    output wire                  overflow_valid,
    output wire [QUEUE_LOG2-1:0] overflow_entry,

    // read side
    input  wire             rd_pop,
    input  wire             rd_skip,
    input  wire [PTR_W-1:0] rd_skip_words,
    output wire             rd_ready,
    output wire [     31:0] rd_data,
    output wire             busy
);

  // --------------------------------------------------------------------------
  // Geometry
  // --------------------------------------------------------------------------
  localparam integer ADDR_W = PTR_W - 1;
  localparam integer DEPTH = 1 << ADDR_W;
  localparam integer WORD_W = 128;
  localparam integer BUF_WORDS = 4;
  localparam integer Q = QUEUE_LOG2;

  // --------------------------------------------------------------------------
  // Write side
  // --------------------------------------------------------------------------
  reg [PTR_W-1:0] wr_ptr_reg, wr_ptr_next;
  reg [PTR_W-1:0] start_ptr_reg, start_ptr_next;
  reg [PTR_W-1:0] commit_ptr_reg, commit_ptr_next;
  reg [95:0] pack_reg, pack_next;
  reg [1:0] pack_count_reg, pack_count_next;
  reg open_reg, open_next;
  reg [Q-1:0] entry_reg, entry_next;
  reg [15:0] peak_reg, peak_next;
  reg close_valid_reg, close_valid_next;
  reg [Q-1:0] close_entry_reg, close_entry_next;
  reg [15:0] close_peak_reg, close_peak_next;
  reg overflow_valid_reg, overflow_valid_next;
  reg [Q-1:0] overflow_entry_reg, overflow_entry_next;

  reg [PTR_W-1:0] free_ptr_reg;
  reg [2:0] count_reg;

  // Landed words still count against the RAM, because a skip that drops
  // fewer words than the buffer holds reads the rest again from the RAM
  wire [PTR_W-1:0] used = wr_ptr_reg - free_ptr_reg + {{(PTR_W - 3) {1'b0}}, count_reg};
  wire full = (used == DEPTH[PTR_W-1:0]);
  wire take_old = beat_valid & beat_wr_old & open_reg & ~discard;
  wire word_done = take_old & (pack_count_reg == 2'd3);
  wire overflow = word_done & full;
  wire write_word = word_done & ~full;
  wire [WORD_W-1:0] write_data = {beat_data, pack_reg};
  wire [15:0] peak_update = (beat_mag > peak_reg) ? beat_mag : peak_reg;

  always @* begin
    wr_ptr_next = wr_ptr_reg;
    start_ptr_next = start_ptr_reg;
    commit_ptr_next = commit_ptr_reg;
    pack_next = pack_reg;
    pack_count_next = pack_count_reg;
    open_next = open_reg;
    entry_next = entry_reg;
    peak_next = peak_reg;
    close_valid_next = 1'b0;
    close_entry_next = close_entry_reg;
    close_peak_next = close_peak_reg;
    overflow_valid_next = 1'b0;
    overflow_entry_next = overflow_entry_reg;

    // Old window
    if (open_reg && discard) begin
      wr_ptr_next = start_ptr_reg;
      pack_count_next = 2'd0;
      open_next = 1'b0;
    end else if (take_old) begin
      peak_next = peak_update;
      if (overflow) begin
        wr_ptr_next = start_ptr_reg;
        pack_count_next = 2'd0;
        open_next = 1'b0;
        overflow_valid_next = 1'b1;
        overflow_entry_next = entry_reg;
      end else begin
        case (pack_count_reg)
          2'd0: pack_next[31:0] = beat_data;
          2'd1: pack_next[63:32] = beat_data;
          2'd2: pack_next[95:64] = beat_data;
          default: pack_next = pack_reg;
        endcase
        pack_count_next = pack_count_reg + 1'b1;
        if (word_done) wr_ptr_next = wr_ptr_reg + 1'b1;
        if (beat_close) begin
          open_next = 1'b0;
          commit_ptr_next = wr_ptr_next;
          close_valid_next = 1'b1;
          close_entry_next = entry_reg;
          close_peak_next = peak_update;
        end
      end
    end

    // New window, after the old one has taken the same sample. An old window
    // still open here missed its last sample, so its words are given back.
    if (beat_valid && beat_wr_new) begin
      if (open_next) wr_ptr_next = start_ptr_reg;
      open_next = 1'b1;
      entry_next = beat_entry_new;
      start_ptr_next = wr_ptr_next;
      pack_next[31:0] = beat_data;
      pack_count_next = 2'd1;
      peak_next = beat_mag;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg <= {PTR_W{1'b0}};
      start_ptr_reg <= {PTR_W{1'b0}};
      commit_ptr_reg <= {PTR_W{1'b0}};
      pack_count_reg <= 2'd0;
      open_reg <= 1'b0;
      entry_reg <= {Q{1'b0}};
      peak_reg <= 16'd0;
      close_valid_reg <= 1'b0;
      close_entry_reg <= {Q{1'b0}};
      close_peak_reg <= 16'd0;
      overflow_valid_reg <= 1'b0;
      overflow_entry_reg <= {Q{1'b0}};
    end else begin
      wr_ptr_reg <= wr_ptr_next;
      start_ptr_reg <= start_ptr_next;
      commit_ptr_reg <= commit_ptr_next;
      pack_count_reg <= pack_count_next;
      open_reg <= open_next;
      entry_reg <= entry_next;
      peak_reg <= peak_next;
      close_valid_reg <= close_valid_next;
      close_entry_reg <= close_entry_next;
      close_peak_reg <= close_peak_next;
      overflow_valid_reg <= overflow_valid_next;
      overflow_entry_reg <= overflow_entry_next;
    end
  end

  // Pack holds data only
  always @(posedge clk) begin
    pack_reg <= pack_next;
  end

  // --------------------------------------------------------------------------
  // Read side
  // --------------------------------------------------------------------------
  reg [PTR_W-1:0] fetch_ptr_reg;
  reg pend1_reg;
  reg pend2_reg;
  reg pend3_reg;
  reg [1:0] head_reg;
  reg [1:0] tail_reg;
  reg [1:0] sub_reg;
  reg [WORD_W-1:0] buffer_reg[0:BUF_WORDS-1];

  wire [WORD_W-1:0] ram_rdata;
  wire [2:0] in_flight = {2'b00, pend1_reg} + {2'b00, pend2_reg} + {2'b00, pend3_reg};
  wire [3:0] reserved = {1'b0, count_reg} + {1'b0, in_flight};
  wire fetch = ~write_word & ~rd_skip & (fetch_ptr_reg != commit_ptr_reg) & (reserved < 4'd4);
  wire land = pend3_reg;
  wire pop_word = rd_pop & (sub_reg == 2'd3);
  wire [PTR_W-1:0] head_ptr = free_ptr_reg - {{(PTR_W - 3) {1'b0}}, count_reg};
  wire [PTR_W-1:0] skip_ptr = head_ptr + rd_skip_words;

  always @(posedge clk) begin
    if (!rst_n) begin
      fetch_ptr_reg <= {PTR_W{1'b0}};
      free_ptr_reg <= {PTR_W{1'b0}};
      pend1_reg <= 1'b0;
      pend2_reg <= 1'b0;
      pend3_reg <= 1'b0;
      head_reg <= 2'd0;
      tail_reg <= 2'd0;
      count_reg <= 3'd0;
      sub_reg <= 2'd0;
    end else if (rd_skip) begin
      // Drop the buffered and in-flight words of a discarded window. The
      // reads already issued still complete in the RAM and are not landed.
      fetch_ptr_reg <= skip_ptr;
      free_ptr_reg <= skip_ptr;
      pend1_reg <= 1'b0;
      pend2_reg <= 1'b0;
      pend3_reg <= 1'b0;
      head_reg <= 2'd0;
      tail_reg <= 2'd0;
      count_reg <= 3'd0;
      sub_reg <= 2'd0;
    end else begin
      pend1_reg <= fetch;
      pend2_reg <= pend1_reg;
      pend3_reg <= pend2_reg;
      if (fetch) fetch_ptr_reg <= fetch_ptr_reg + 1'b1;
      if (land) begin
        free_ptr_reg <= free_ptr_reg + 1'b1;
        tail_reg <= tail_reg + 1'b1;
      end
      if (rd_pop) sub_reg <= sub_reg + 1'b1;
      if (pop_word) head_reg <= head_reg + 1'b1;
      count_reg <= count_reg + {2'b00, land} - {2'b00, pop_word};
    end
  end

  always @(posedge clk) begin
    if (land) buffer_reg[tail_reg] <= ram_rdata;
  end

  mrx_ram_sp #(
      .DATA_W(WORD_W),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk   (clk),
      .enable(write_word | fetch),
      .write (write_word),
      .addr  (write_word ? wr_ptr_reg[ADDR_W-1:0] : fetch_ptr_reg[ADDR_W-1:0]),
      .wdata (write_data),
      .rdata (ram_rdata)
  );

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  wire [WORD_W-1:0] head_word = buffer_reg[head_reg];

  assign rd_data = head_word[{sub_reg, 5'd0}+:32];
  assign rd_ready = (count_reg == 3'd4) |
      ((fetch_ptr_reg == commit_ptr_reg) & (in_flight == 3'd0) & (count_reg != 3'd0));
  assign open_valid = open_reg;
  assign open_entry = entry_reg;
  assign close_valid = close_valid_reg;
  assign close_entry = close_entry_reg;
  assign close_peak = close_peak_reg;
  assign overflow_valid = overflow_valid_reg;
  assign overflow_entry = overflow_entry_reg;
  assign busy = open_reg | (wr_ptr_reg != free_ptr_reg) | (count_reg != 3'd0) |
      (in_flight != 3'd0) | close_valid_reg | overflow_valid_reg;

endmodule
