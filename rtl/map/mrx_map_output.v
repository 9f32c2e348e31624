// ============================================================================
// mrx_map_output.v : data RE words, link beats and frame close
// ============================================================================

`include "mrx_defs.vh"

module mrx_map_output #(
    parameter integer NUM_ANT      = 4,
    parameter integer FFT_LOG2_MAX = 12,
    parameter integer SLOT_W       = FFT_LOG2_MAX - 3
) (
    input  wire                    clk,
    input  wire                    rst_n,
    // frame context, one entry per START or MARKER token
    input  wire                    ctx_push,
    input  wire [ `MRX_DESC_W-1:0] ctx_desc,
    input  wire [             1:0] ctx_ant,
    input  wire                    ctx_first,
    input  wire                    ctx_drop,
    input  wire [      SLOT_W-1:0] ctx_slot,
    input  wire [FFT_LOG2_MAX+1:0] ctx_hist_base,
    input  wire [             5:0] ctx_stride,
    input  wire [FFT_LOG2_MAX+3:0] ctx_rebuf_base,
    // last pipeline stage
    input  wire                    f_valid,
    input  wire                    f_token,
    input  wire                    f_start,
    input  wire [             1:0] f_kind,
    input  wire [             2:0] f_seq,
    input  wire [            31:0] f_data,
    // data RE words
    output reg                     push_valid,
    output reg  [             1:0] push_ant,
    output reg  [FFT_LOG2_MAX+1:0] push_addr,
    output reg  [            63:0] push_data,
    // link to mrx_ls
    output reg                     map_ls_valid,
    output reg  [             1:0] map_ls_type,
    output reg  [             1:0] map_ls_ant,
    output reg  [ `MRX_DESC_W-1:0] map_ls_desc,
    output reg                     map_ls_first,
    output reg  [      SLOT_W-1:0] map_ls_slot,
    output reg  [FFT_LOG2_MAX+1:0] map_ls_base,
    output reg  [             5:0] map_ls_stride,
    output reg                     map_ls_layer,
    output reg  [             2:0] map_ls_seq,
    output reg  [            31:0] map_ls_data,
    // frame close of a first antenna frame
    output reg                     close_valid,
    output reg  [      SLOT_W-1:0] close_slot,
    output reg  [  FFT_LOG2_MAX:0] close_pilots,
    output reg  [  FFT_LOG2_MAX:0] close_data,
    output reg                     drop_event,
    output wire                    busy
);

  localparam integer M = FFT_LOG2_MAX;
  localparam integer RE_PTR_W = M + 4;
  localparam integer COUNT_W = M + 1;
  localparam integer ANT_W = (NUM_ANT > 1) ? $clog2(NUM_ANT) : 1;
  localparam integer CTX_W = `MRX_DESC_W + 2 + 1 + 1 + SLOT_W + (M + 2) + 6 + RE_PTR_W;
  localparam integer CTX_DEPTH = 4;

  localparam [1:0] BEAT_PILOT = 2'd0;
  localparam [1:0] BEAT_START = 2'd1;
  localparam [1:0] BEAT_END = 2'd2;
  localparam [1:0] BEAT_MARKER = 2'd3;

  // --------------------------------------------------------------------------
  // Context queue
  // --------------------------------------------------------------------------
  wire             head_valid;
  wire [CTX_W-1:0] head;
  // Observed by the bound checker only, the front holds at most two frames in flight
  /* verilator lint_off UNUSEDSIGNAL */
  wire             ctx_ready;
  wire [      2:0] ctx_level;
  /* verilator lint_on UNUSEDSIGNAL */
  wire             token_start = f_valid & f_token & (f_kind == BEAT_START);
  wire             token_end = f_valid & f_token & (f_kind == BEAT_END);
  wire             token_marker = f_valid & f_token & (f_kind == BEAT_MARKER);

  // A frame opens on its START token, or on its first RE when that carries
  // the START beat
  wire             open_frame = token_start | f_start;

  mrx_fifo #(
      .DATA_W (CTX_W),
      .DEPTH  (CTX_DEPTH),
      .LEVEL_W(3)
  ) u_context (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(ctx_push),
      .s_ready(ctx_ready),
      .s_data({
        ctx_desc, ctx_ant, ctx_first, ctx_drop, ctx_slot, ctx_hist_base, ctx_stride, ctx_rebuf_base
      }),
      .m_valid(head_valid),
      .m_ready(open_frame | token_marker),
      .m_data(head),
      .level(ctx_level)
  );

  wire [`MRX_DESC_W-1:0] head_desc = head[CTX_W-1-:`MRX_DESC_W];
  wire [            1:0] head_ant = head[RE_PTR_W+6+M+2+SLOT_W+1+1+:2];
  wire                   head_first = head[RE_PTR_W+6+M+2+SLOT_W+1];
  wire                   head_drop = head[RE_PTR_W+6+M+2+SLOT_W];
  wire [     SLOT_W-1:0] head_slot = head[RE_PTR_W+6+M+2+:SLOT_W];
  wire [          M+1:0] head_hist_base = head[RE_PTR_W+6+:M+2];
  wire [            5:0] head_stride = head[RE_PTR_W+:6];
  wire [   RE_PTR_W-1:0] head_rebuf_base = head[RE_PTR_W-1:0];

  // --------------------------------------------------------------------------
  // Frame in progress
  // --------------------------------------------------------------------------
  reg  [`MRX_DESC_W-1:0] frame_desc_reg;
  reg  [            1:0] frame_ant_reg;
  reg                    frame_first_reg;
  reg  [     SLOT_W-1:0] frame_slot_reg;
  reg  [   RE_PTR_W-1:0] frame_rebuf_base_reg;
  reg  [    COUNT_W-1:0] data_count_reg;
  reg  [    COUNT_W-1:0] pilot_count_reg;
  reg                    hold_valid_reg;
  reg  [           31:0] hold_data_reg;
  reg  [ 32*NUM_ANT-1:0] tail_data_reg;

  wire                   f_data_re = f_valid & ~f_token & (f_kind == `MRX_RE_DATA);
  wire                   f_pilot = f_valid & ~f_token & f_kind[1];

  always @(posedge clk) begin
    if (open_frame) begin
      frame_desc_reg       <= head_desc;
      frame_ant_reg        <= head_ant;
      frame_first_reg      <= head_first;
      frame_slot_reg       <= head_slot;
      frame_rebuf_base_reg <= head_rebuf_base;
    end
  end

  // An RE that opens its frame takes the context from the queue head
  wire [RE_PTR_W-1:0] frame_base = f_start ? head_rebuf_base : frame_rebuf_base_reg;
  wire [COUNT_W-1:0] frame_data_count = open_frame ? {COUNT_W{1'b0}} : data_count_reg;
  wire [COUNT_W-1:0] frame_pilot_count = open_frame ? {COUNT_W{1'b0}} : pilot_count_reg;
  wire [1:0] frame_ant = f_start ? head_ant : frame_ant_reg;
  wire frame_hold = hold_valid_reg & ~f_start;

  // The word address drops the lane bit and the wrap bit of the pointer
  /* verilator lint_off UNUSEDSIGNAL */
  wire [RE_PTR_W-1:0] re_ptr = frame_base + {{(RE_PTR_W - COUNT_W) {1'b0}}, frame_data_count};
  /* verilator lint_on UNUSEDSIGNAL */
  wire re_lane = re_ptr[0];

  // Symbols are packed without gaps and the RAM has no write mask. A frame that
  // ends in lane 0 writes its last word with lane 1 zero, and the next symbol
  // rewrites that word with the same lane 0, kept per antenna.
  wire tail_word = token_end & hold_valid_reg;
  wire [ANT_W-1:0] ant_index = frame_ant[ANT_W-1:0];
  wire [31:0] lane0_data = frame_hold ? hold_data_reg : tail_data_reg[32*ant_index+:32];

  always @(posedge clk) begin
    if (!rst_n) begin
      push_valid     <= 1'b0;
      hold_valid_reg <= 1'b0;
    end else begin
      push_valid <= (f_data_re & re_lane) | tail_word;
      if (token_start) hold_valid_reg <= 1'b0;
      else if (f_data_re) hold_valid_reg <= ~re_lane;
      else if (tail_word | f_start) hold_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    data_count_reg  <= frame_data_count + {{(COUNT_W - 1) {1'b0}}, f_data_re};
    pilot_count_reg <= frame_pilot_count + {{(COUNT_W - 1) {1'b0}}, f_pilot};
    if (f_data_re & ~re_lane) hold_data_reg <= f_data;
    if (tail_word) tail_data_reg[32*ant_index+:32] <= hold_data_reg;
    push_ant  <= frame_ant;
    push_addr <= re_ptr[M+2:1];
    push_data <= tail_word ? {32'd0, hold_data_reg} : {f_data, lane0_data};
  end

  // --------------------------------------------------------------------------
  // Frame close
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      close_valid <= 1'b0;
      drop_event  <= 1'b0;
    end else begin
      close_valid <= token_end & frame_first_reg;
      drop_event  <= token_marker & head_drop;
    end
  end

  always @(posedge clk) begin
    if (token_end) begin
      close_slot <= frame_slot_reg;
      close_pilots <= pilot_count_reg;
      close_data   <= (frame_desc_reg[`MRX_DESC_KIND] == `MRX_KIND_DATA) ? data_count_reg : {COUNT_W{1'b0}};
    end
  end

  // --------------------------------------------------------------------------
  // Link beats
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) map_ls_valid <= 1'b0;
    else map_ls_valid <= f_pilot | open_frame | token_end | token_marker;
  end

  always @(posedge clk) begin
    if (open_frame) begin
      map_ls_type   <= BEAT_START;
      map_ls_ant    <= head_ant;
      map_ls_desc   <= head_desc;
      map_ls_first  <= head_first;
      map_ls_slot   <= head_slot;
      map_ls_base   <= head_hist_base;
      map_ls_stride <= head_stride;
    end else if (token_marker) begin
      map_ls_type <= BEAT_MARKER;
      map_ls_ant  <= head_ant;
      map_ls_desc <= head_desc;
    end else if (token_end) begin
      map_ls_type <= BEAT_END;
      map_ls_ant  <= frame_ant_reg;
      map_ls_desc <= frame_desc_reg;
    end else begin
      map_ls_type  <= BEAT_PILOT;
      map_ls_ant   <= frame_ant_reg;
      map_ls_layer <= f_kind[0];
      map_ls_seq   <= f_seq;
      map_ls_data  <= f_data;
    end
  end

  assign busy = head_valid | push_valid | map_ls_valid | close_valid | drop_event;

endmodule
