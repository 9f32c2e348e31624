// ============================================================================
// mrx_sync_cp_line.v : one antenna's CP delay line in single-port RAM
// ============================================================================

module mrx_sync_cp_line #(
    parameter integer FFT_LOG2_MAX = 12,
    parameter integer SAMPLE_W     = 16,
    parameter integer WORD_ADDR_W  = FFT_LOG2_MAX - 1,
    parameter integer WORD_W       = 4 * SAMPLE_W
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   take,
    input  wire                   idle,
    input  wire [            1:0] take_lane,
    input  wire [WORD_ADDR_W-1:0] take_word,
    input  wire [WORD_ADDR_W-1:0] read_addr,
    input  wire [   SAMPLE_W-1:0] take_sample,
    input  wire                   fetch_arm,
    input  wire                   fetch_track,
    input  wire                   fetch_past,
    input  wire [WORD_ADDR_W-1:0] fetch_addr,
    input  wire                   fetch_lane_zero,
    input  wire                   stage_valid,
    input  wire [            1:0] stage_lane,
    input  wire                   guard_four,
    output wire [     WORD_W-1:0] word_n,
    output wire [     WORD_W-1:0] word_g,
    output wire [     WORD_W-1:0] word_ng,
    output wire                   busy
);

  // --------------------------------------------------------------------------
  // Write gather
  // --------------------------------------------------------------------------
  // Every taken sample lands in the gather word. Lane 0 of the next word
  // writes it, and a clock without any take flushes it early, so a word cut
  // by a window end reaches the RAM before the next window. The gather keeps
  // its lanes after a flush, so a later take in the same word merges.
  reg  [     WORD_W-1:0] gather_reg;
  reg  [WORD_ADDR_W-1:0] gather_word_reg;
  reg                    dirty_reg;
  reg  [     WORD_W-1:0] full_word_reg;

  wire                   lane_write = take & (take_lane == 2'd0) & dirty_reg;
  wire                   flush = ~take & idle & dirty_reg;

  always @(posedge clk) begin
    if (!rst_n) dirty_reg <= 1'b0;
    else if (take) dirty_reg <= 1'b1;
    else if (flush) dirty_reg <= 1'b0;
  end

  always @(posedge clk) begin
    if (take) begin
      gather_reg[take_lane*SAMPLE_W+:SAMPLE_W] <= take_sample;
      gather_word_reg <= take_word;
      if (take_lane == 2'd3) full_word_reg <= {take_sample, gather_reg[3*SAMPLE_W-1:0]};
    end
  end

  // --------------------------------------------------------------------------
  // Window-start fetch
  // --------------------------------------------------------------------------
  // A tracking search sums x(q-N) from its first beat q, which opens a new
  // window, so no lane slot has read its word. The words of x(q-N) are read
  // on idle clocks once the beats have passed them, and land in the current
  // and next N words.
  reg                    fetch_pending_reg;
  reg                    fetch_ready_reg;
  reg                    fetch_second_reg;
  reg  [            2:0] land_valid_reg;
  reg  [            2:0] land_current_reg;

  wire                   fetch = ~take & ~dirty_reg & fetch_ready_reg;
  wire                   fetch_last = fetch_lane_zero | fetch_second_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      fetch_pending_reg <= 1'b0;
      fetch_ready_reg   <= 1'b0;
      fetch_second_reg  <= 1'b0;
    end else if (fetch_arm) begin
      fetch_pending_reg <= fetch_track;
      fetch_ready_reg   <= 1'b0;
      fetch_second_reg  <= 1'b0;
    end else if (!fetch_track) begin
      fetch_pending_reg <= 1'b0;
      fetch_ready_reg   <= 1'b0;
    end else if (fetch) begin
      fetch_second_reg <= ~fetch_last;
      if (fetch_last) begin
        fetch_pending_reg <= 1'b0;
        fetch_ready_reg   <= 1'b0;
      end
    end else if (fetch_pending_reg && fetch_past) fetch_ready_reg <= 1'b1;
  end

  always @(posedge clk) begin
    if (!rst_n) land_valid_reg <= 3'd0;
    else land_valid_reg <= {land_valid_reg[1:0], fetch};
  end

  always @(posedge clk) begin
    land_current_reg <= {land_current_reg[1:0], ~fetch_lane_zero & ~fetch_second_reg};
  end

  // --------------------------------------------------------------------------
  // RAM port
  // --------------------------------------------------------------------------
  wire                   port_enable = (take & ((take_lane != 2'd0) | dirty_reg)) | flush | fetch;
  wire                   port_write = lane_write | flush;
  wire [WORD_ADDR_W-1:0] fetch_word = fetch_addr + {{(WORD_ADDR_W - 1) {1'b0}}, fetch_second_reg};
  wire [WORD_ADDR_W-1:0] port_addr = port_write ? gather_word_reg : take ? read_addr : fetch_word;
  wire [     WORD_W-1:0] rdata;

  mrx_ram_sp #(
      .DATA_W(WORD_W),
      .DEPTH (1 << WORD_ADDR_W),
      .ADDR_W(WORD_ADDR_W)
  ) u_ram (
      .clk   (clk),
      .enable(port_enable),
      .write (port_write),
      .addr  (port_addr),
      .wdata (gather_reg),
      .rdata (rdata)
  );

  // --------------------------------------------------------------------------
  // Words in use and words read ahead
  // --------------------------------------------------------------------------
  // A read issued by lanes 1 to 3 of word w lands as its sample reaches
  // stage 2 and serves word w + 1. At G = 4 the x(k-G) word of word w + 1 is
  // word w itself, which the RAM may not hold yet, so the completed word
  // register stands in for it.
  reg  [     WORD_W-1:0] cur_n_reg;
  reg  [     WORD_W-1:0] cur_g_reg;
  reg  [     WORD_W-1:0] cur_ng_reg;
  reg  [     WORD_W-1:0] next_n_reg;
  reg  [     WORD_W-1:0] next_g_reg;
  reg  [     WORD_W-1:0] next_ng_reg;

  wire                   word_start = (stage_lane == 2'd0);
  wire [     WORD_W-1:0] start_g = guard_four ? full_word_reg : next_g_reg;

  assign word_n  = word_start ? next_n_reg : cur_n_reg;
  assign word_g  = word_start ? start_g : cur_g_reg;
  assign word_ng = word_start ? next_ng_reg : cur_ng_reg;

  always @(posedge clk) begin
    if (stage_valid) begin
      case (stage_lane)
        2'd0: begin
          cur_n_reg  <= next_n_reg;
          cur_g_reg  <= start_g;
          cur_ng_reg <= next_ng_reg;
        end
        2'd1: next_n_reg <= rdata;
        2'd2: next_g_reg <= rdata;
        default: next_ng_reg <= rdata;
      endcase
    end else if (land_valid_reg[2]) begin
      if (land_current_reg[2]) cur_n_reg <= rdata;
      else next_n_reg <= rdata;
    end
  end

  assign busy = dirty_reg | fetch_pending_reg | (|land_valid_reg);

endmodule
