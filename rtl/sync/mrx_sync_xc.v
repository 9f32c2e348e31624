// ============================================================================
// mrx_sync_xc.v : sequence cross-correlator with segment sums
// ============================================================================

`include "mrx_defs.vh"

module mrx_sync_xc #(
    parameter integer NUM_ANT = 4
) (
    input  wire               clk,
    input  wire               intake_clk,
    input  wire               rst_n,
    input  wire               arm,
    input  wire               enable,
    input  wire [       31:0] start_index,
    input  wire               bank,
    // Lengths are whole segments, so the low five bits are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [        8:0] seq_len,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [        3:0] sample_shift,
    input  wire [       23:0] window_length,
    input  wire [       15:0] threshold,
    input  wire [NUM_ANT-1:0] ant_mask,
    input  wire               fe_valid,
    // The upper antenna bit is unused in a two-antenna build
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [        1:0] fe_ant,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [       31:0] fe_index,
    input  wire [       31:0] fe_data,
    input  wire [NUM_ANT-1:0] fe_running,
    input  wire               freq_start,
    input  wire               tbl_req_valid,
    input  wire               tbl_req_write,
    input  wire               tbl_req_bank,
    input  wire [        5:0] tbl_req_id,
    input  wire [       13:0] tbl_req_addr,
    // Entries are eight bits wide
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [       31:0] tbl_req_wdata,
    /* verilator lint_on UNUSEDSIGNAL */
    output reg                tbl_rsp_valid,
    output reg  [       31:0] tbl_rsp_rdata,
    output wire               busy,
    output reg                done,
    output reg  [       31:0] peak_index,
    output reg  [       31:0] peak_metric,
    output reg  [       17:0] peak_energy,
    output wire               freq_done,
    output wire               found,
    output wire [       15:0] coarse_angle
);

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  localparam integer ANT_BITS = (NUM_ANT > 2) ? 2 : 1;
  localparam integer TAPS = 256;
  localparam integer SEGMENTS = 8;
  localparam integer SEG_TAPS = 32;
  localparam integer TAP_W = 8;
  localparam integer GROUP4_W = 11;
  localparam integer GROUP16_W = 13;
  localparam integer SEG_W = 14;
  localparam integer EGROUP4_W = 10;
  localparam integer EGROUP16_W = 12;
  localparam integer ESEG_W = 13;
  localparam integer SQUARE_W = 26;
  localparam integer METRIC_W = 32;
  localparam integer ENERGY_W = 18;
  localparam integer SEGS_W = 2 * SEG_W * SEGMENTS;
  localparam integer PRIME = TAPS - 1;

  // --------------------------------------------------------------------------
  // Sequence table
  // --------------------------------------------------------------------------
  // Both banks are flat vectors rather than an array, because every tap reads
  // its own constant entry and an array would be built with 256 read ports
  reg  [TAPS*TAP_W-1:0] bank0_reg;
  reg  [TAPS*TAP_W-1:0] bank1_reg;
  reg              request_reg;
  reg              request_write_reg;
  reg  [      8:0] request_entry_reg;
  reg              request_hit_reg;
  reg  [TAP_W-1:0] request_data_reg;

  wire             request = tbl_req_valid & (tbl_req_id == `MRX_TBL_SYNC_SEQ);

  // The request is taken on the free clock, so the id compare stays out of
  // the gate enable and the gate opens on request_reg
  always @(posedge intake_clk) begin
    if (!rst_n) request_reg <= 1'b0;
    else request_reg <= request;
  end

  always @(posedge intake_clk) begin
    if (request) begin
      request_write_reg <= tbl_req_write;
      request_entry_reg <= {tbl_req_bank, tbl_req_addr[7:0]};
      request_hit_reg   <= (tbl_req_addr[13:8] == 6'd0);
      request_data_reg  <= tbl_req_wdata[TAP_W-1:0];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) tbl_rsp_valid <= 1'b0;
    else tbl_rsp_valid <= request_reg;
  end

  wire [TAP_W-1:0] request_word = request_entry_reg[8] ?
      bank1_reg[request_entry_reg[7:0]*TAP_W+:TAP_W] : bank0_reg[request_entry_reg[7:0]*TAP_W+:TAP_W];

  always @(posedge clk) begin
    if (request_reg) begin
      if (request_write_reg && request_hit_reg) begin
        if (request_entry_reg[8]) bank1_reg[request_entry_reg[7:0]*TAP_W+:TAP_W] <= request_data_reg;
        else bank0_reg[request_entry_reg[7:0]*TAP_W+:TAP_W] <= request_data_reg;
      end
      tbl_rsp_rdata <= (request_hit_reg && !request_write_reg) ?
                       {{(32 - TAP_W) {1'b0}}, request_word} : 32'd0;
    end
  end

  // Taps of the search bank, zero past the sequence length
  wire [3:0] segment_count = seq_len[8:5];
  wire [TAPS*TAP_W-1:0] taps;

  genvar tap;
  generate
    for (tap = 0; tap < TAPS; tap = tap + 1) begin : g_tap
      wire used = ((tap / SEG_TAPS) < segment_count);
      wire [TAP_W-1:0] entry = bank ? bank1_reg[tap*TAP_W+:TAP_W] : bank0_reg[tap*TAP_W+:TAP_W];
      assign taps[tap*TAP_W+:TAP_W] = used ? entry : {TAP_W{1'b0}};
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Intake
  // --------------------------------------------------------------------------
  function automatic [3:0] reduce(input [15:0] value, input [3:0] shift);
    reg signed [15:0] shifted;
    begin
      shifted = $signed(value) >>> shift;
      if (shifted > 16'sd7) reduce = 4'h7;
      else if (shifted < -16'sd8) reduce = 4'h8;
      else reduce = shifted[3:0];
    end
  endfunction

  wire [NUM_ANT-1:0] lanes = ant_mask & fe_running;
  wire [NUM_ANT-1:0] lowest_lane = lanes & ~(lanes - 1'b1);
  reg [ANT_BITS-1:0] highest_ant;
  reg [ANT_BITS-1:0] lowest_ant;
  integer scan;

  always @(*) begin
    highest_ant = {ANT_BITS{1'b0}};
    lowest_ant  = {ANT_BITS{1'b0}};
    for (scan = 0; scan < NUM_ANT; scan = scan + 1) begin
      if (lanes[scan]) highest_ant = scan[ANT_BITS-1:0];
      if (lowest_lane[scan]) lowest_ant = scan[ANT_BITS-1:0];
    end
  end

  // Both bounds are tested against fe_index side by side. The window end
  // comes from registers, so the port passes one subtraction, not a
  // subtraction and a compare in series.
  wire [31:0] window_end = start_index + {8'd0, window_length};
  wire [31:0] offset_now = fe_index - start_index;
  // Only the sign of the distance to the end is used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] end_now = fe_index - window_end;
  /* verilator lint_on UNUSEDSIGNAL */
  wire        take = enable & fe_valid & lanes[fe_ant[ANT_BITS-1:0]] & ~offset_now[31] & end_now[31];

  reg x0_valid_reg;
  reg [7:0] x0_sample_reg;
  reg [ANT_BITS-1:0] x0_ant_reg;
  reg [31:0] x0_index_reg;
  reg [31:0] x0_offset_reg;
  reg x0_first_reg;
  reg x0_last_reg;

  // The window test of a beat is registered on the free clock, so the gate
  // opens a clock later on x0_valid_reg and no port compare reaches it
  always @(posedge intake_clk) begin
    if (!rst_n) x0_valid_reg <= 1'b0;
    else x0_valid_reg <= take;
  end

  always @(posedge intake_clk) begin
    if (take) begin
      x0_sample_reg <= {reduce(fe_data[31:16], sample_shift), reduce(fe_data[15:0], sample_shift)};
      x0_ant_reg    <= fe_ant[ANT_BITS-1:0];
      x0_index_reg  <= fe_index;
      x0_offset_reg <= offset_now;
      x0_first_reg  <= (fe_ant[ANT_BITS-1:0] == lowest_ant);
      x0_last_reg   <= (fe_ant[ANT_BITS-1:0] == highest_ant);
    end
  end

  // --------------------------------------------------------------------------
  // Sample history, newest at position 0
  // --------------------------------------------------------------------------
  // One shift line per antenna, every tap read in parallel, so the lines
  // stay in flops rather than in a memory
  wire [TAPS*TAP_W-1:0] history       [0:NUM_ANT-1];

  genvar line;
  generate
    for (line = 0; line < NUM_ANT; line = line + 1) begin : g_history
      reg [TAPS*TAP_W-1:0] line_reg;

      always @(posedge clk) begin
        if (x0_valid_reg && (x0_ant_reg == line[ANT_BITS-1:0])) line_reg <= {line_reg[(TAPS-1)*TAP_W-1:0], x0_sample_reg};
      end

      assign history[line] = line_reg;
    end
  endgenerate


  reg                  x1_valid_reg;
  reg [  ANT_BITS-1:0] x1_ant_reg;
  reg [          31:0] x1_index_reg;
  reg [          31:0] x1_offset_reg;
  reg                  x1_first_reg;
  reg                  x1_last_reg;

  always @(posedge clk) begin
    if (!rst_n) x1_valid_reg <= 1'b0;
    else x1_valid_reg <= x0_valid_reg;
  end

  always @(posedge clk) begin
    if (x0_valid_reg) begin
      x1_ant_reg              <= x0_ant_reg;
      x1_index_reg            <= x0_index_reg;
      x1_offset_reg           <= x0_offset_reg;
      x1_first_reg            <= x0_first_reg;
      x1_last_reg             <= x0_last_reg;
    end
  end

  // --------------------------------------------------------------------------
  // Tap products, summed in groups of four
  // --------------------------------------------------------------------------
  wire       [TAPS*TAP_W-1:0] window = history[x1_ant_reg];

  reg signed [  GROUP4_W-1:0] group4_re                        [0:63];
  reg signed [  GROUP4_W-1:0] group4_im                        [0:63];
  reg        [ EGROUP4_W-1:0] egroup4                          [0:63];
  integer                     group;
  integer                     member;
  reg signed [           3:0] h_i;
  reg signed [           3:0] h_q;
  reg signed [           3:0] s_i;
  reg signed [           3:0] s_q;
  reg signed [  GROUP4_W-1:0] acc_re;
  reg signed [  GROUP4_W-1:0] acc_im;
  reg        [ EGROUP4_W-1:0] acc_energy;
  reg signed [           7:0] square_i;
  reg signed [           7:0] square_q;

  // Tap j meets the sample at history position 255 - j
  always @(*) begin
    for (group = 0; group < 64; group = group + 1) begin
      acc_re     = {GROUP4_W{1'b0}};
      acc_im     = {GROUP4_W{1'b0}};
      acc_energy = {EGROUP4_W{1'b0}};
      for (member = 0; member < 4; member = member + 1) begin
        h_i = window[(TAPS-1-(4*group+member))*TAP_W+:4];
        h_q = window[(TAPS-1-(4*group+member))*TAP_W+4+:4];
        s_i = taps[(4*group+member)*TAP_W+:4];
        s_q = taps[(4*group+member)*TAP_W+4+:4];
        acc_re = acc_re + h_i * s_i + h_q * s_q;
        acc_im = acc_im + h_q * s_i - h_i * s_q;
        square_i = h_i * h_i;
        square_q = h_q * h_q;
        acc_energy = acc_energy + {2'b00, square_i} + {2'b00, square_q};
      end
      group4_re[group] = acc_re;
      group4_im[group] = acc_im;
      egroup4[group]   = acc_energy;
    end
  end

  reg                        x2_valid_reg;
  reg     [ 64*GROUP4_W-1:0] x2_re_reg;
  reg     [ 64*GROUP4_W-1:0] x2_im_reg;
  reg     [64*EGROUP4_W-1:0] x2_energy_reg;
  reg     [    ANT_BITS-1:0] x2_ant_reg;
  reg     [            31:0] x2_index_reg;
  reg     [            31:0] x2_offset_reg;
  reg                        x2_first_reg;
  reg                        x2_last_reg;
  integer                    pack;

  always @(posedge clk) begin
    if (!rst_n) x2_valid_reg <= 1'b0;
    else x2_valid_reg <= x1_valid_reg;
  end

  always @(posedge clk) begin
    if (x1_valid_reg) begin
      for (pack = 0; pack < 64; pack = pack + 1) begin
        x2_re_reg[pack*GROUP4_W+:GROUP4_W]       <= group4_re[pack];
        x2_im_reg[pack*GROUP4_W+:GROUP4_W]       <= group4_im[pack];
        x2_energy_reg[pack*EGROUP4_W+:EGROUP4_W] <= egroup4[pack];
      end
      x2_ant_reg    <= x1_ant_reg;
      x2_index_reg  <= x1_index_reg;
      x2_offset_reg <= x1_offset_reg;
      x2_first_reg  <= x1_first_reg;
      x2_last_reg   <= x1_last_reg;
    end
  end

  // --------------------------------------------------------------------------
  // Groups of sixteen taps
  // --------------------------------------------------------------------------
  reg                         x3_valid_reg;
  reg     [ 16*GROUP16_W-1:0] x3_re_reg;
  reg     [ 16*GROUP16_W-1:0] x3_im_reg;
  reg     [16*EGROUP16_W-1:0] x3_energy_reg;
  reg     [     ANT_BITS-1:0] x3_ant_reg;
  reg     [             31:0] x3_index_reg;
  reg     [             31:0] x3_offset_reg;
  reg                         x3_first_reg;
  reg                         x3_last_reg;
  reg     [ 16*GROUP16_W-1:0] sum16_re;
  reg     [ 16*GROUP16_W-1:0] sum16_im;
  reg     [16*EGROUP16_W-1:0] sum16_energy;
  integer                     quad;
  integer                     part;

  always @(*) begin
    sum16_re     = {16 * GROUP16_W{1'b0}};
    sum16_im     = {16 * GROUP16_W{1'b0}};
    sum16_energy = {16 * EGROUP16_W{1'b0}};
    for (quad = 0; quad < 16; quad = quad + 1) begin
      for (part = 0; part < 4; part = part + 1) begin
        sum16_re[quad*GROUP16_W+:GROUP16_W] = sum16_re[quad*GROUP16_W+:GROUP16_W] +
            {{(GROUP16_W - GROUP4_W) {x2_re_reg[(4*quad+part)*GROUP4_W+GROUP4_W-1]}},
             x2_re_reg[(4*quad+part)*GROUP4_W+:GROUP4_W]};
        sum16_im[quad*GROUP16_W+:GROUP16_W] = sum16_im[quad*GROUP16_W+:GROUP16_W] +
            {{(GROUP16_W - GROUP4_W) {x2_im_reg[(4*quad+part)*GROUP4_W+GROUP4_W-1]}},
             x2_im_reg[(4*quad+part)*GROUP4_W+:GROUP4_W]};
        sum16_energy[quad*EGROUP16_W+:EGROUP16_W] = sum16_energy[quad*EGROUP16_W+:EGROUP16_W] +
            {{(EGROUP16_W - EGROUP4_W) {1'b0}}, x2_energy_reg[(4*quad+part)*EGROUP4_W+:EGROUP4_W]};
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) x3_valid_reg <= 1'b0;
    else x3_valid_reg <= x2_valid_reg;
  end

  always @(posedge clk) begin
    if (x2_valid_reg) begin
      x3_re_reg     <= sum16_re;
      x3_im_reg     <= sum16_im;
      x3_energy_reg <= sum16_energy;
      x3_ant_reg    <= x2_ant_reg;
      x3_index_reg  <= x2_index_reg;
      x3_offset_reg <= x2_offset_reg;
      x3_first_reg  <= x2_first_reg;
      x3_last_reg   <= x2_last_reg;
    end
  end

  // --------------------------------------------------------------------------
  // Segment sums of 32 taps
  // --------------------------------------------------------------------------
  reg                    x4_valid_reg;
  reg     [  SEGS_W-1:0] x4_segments_reg;
  reg     [8*ESEG_W-1:0] x4_energy_reg;
  reg     [ANT_BITS-1:0] x4_ant_reg;
  reg     [        31:0] x4_index_reg;
  reg     [        31:0] x4_offset_reg;
  reg                    x4_first_reg;
  reg                    x4_last_reg;
  integer                segment;

  always @(posedge clk) begin
    if (!rst_n) x4_valid_reg <= 1'b0;
    else x4_valid_reg <= x3_valid_reg;
  end

  // Each segment is {Q, I}, segment s at bits 2*SEG_W*s
  always @(posedge clk) begin
    if (x3_valid_reg) begin
      for (segment = 0; segment < SEGMENTS; segment = segment + 1) begin
        x4_segments_reg[2*SEG_W*segment+:SEG_W] <=
            {x3_re_reg[(2*segment+1)*GROUP16_W-1], x3_re_reg[2*segment*GROUP16_W+:GROUP16_W]} +
            {x3_re_reg[(2*segment+2)*GROUP16_W-1], x3_re_reg[(2*segment+1)*GROUP16_W+:GROUP16_W]};
        x4_segments_reg[2*SEG_W*segment+SEG_W+:SEG_W] <=
            {x3_im_reg[(2*segment+1)*GROUP16_W-1], x3_im_reg[2*segment*GROUP16_W+:GROUP16_W]} +
            {x3_im_reg[(2*segment+2)*GROUP16_W-1], x3_im_reg[(2*segment+1)*GROUP16_W+:GROUP16_W]};
        x4_energy_reg[segment*ESEG_W+:ESEG_W] <= (segment < segment_count) ?
            ({1'b0, x3_energy_reg[2*segment*EGROUP16_W+:EGROUP16_W]} +
             {1'b0, x3_energy_reg[(2*segment+1)*EGROUP16_W+:EGROUP16_W]}) : {ESEG_W{1'b0}};
      end
      x4_ant_reg    <= x3_ant_reg;
      x4_index_reg  <= x3_index_reg;
      x4_offset_reg <= x3_offset_reg;
      x4_first_reg  <= x3_first_reg;
      x4_last_reg   <= x3_last_reg;
    end
  end

  // --------------------------------------------------------------------------
  // Squared magnitudes and beat metric
  // --------------------------------------------------------------------------
  reg                          x5_valid_reg;
  reg        [16*SQUARE_W-1:0] x5_square_reg;
  reg        [   ENERGY_W-1:0] x5_energy_reg;
  reg        [     SEGS_W-1:0] x5_segments_reg;
  reg        [   ANT_BITS-1:0] x5_ant_reg;
  reg        [           31:0] x5_index_reg;
  reg        [           31:0] x5_offset_reg;
  reg                          x5_first_reg;
  reg                          x5_last_reg;
  reg        [   ENERGY_W-1:0] energy_total;
  reg        [16*SQUARE_W-1:0] squares;
  reg signed [      SEG_W-1:0] component;
  reg signed [   SQUARE_W-1:0] component_square;
  integer                      square;

  always @(*) begin
    energy_total = {ENERGY_W{1'b0}};
    squares      = {16 * SQUARE_W{1'b0}};
    for (square = 0; square < 2 * SEGMENTS; square = square + 1) begin
      component                          = x4_segments_reg[square*SEG_W+:SEG_W];
      component_square                   = component * component;
      squares[square*SQUARE_W+:SQUARE_W] = component_square;
    end
    for (square = 0; square < SEGMENTS; square = square + 1) begin
      energy_total = energy_total + {{(ENERGY_W - ESEG_W) {1'b0}}, x4_energy_reg[square*ESEG_W+:ESEG_W]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) x5_valid_reg <= 1'b0;
    else x5_valid_reg <= x4_valid_reg;
  end

  always @(posedge clk) begin
    if (x4_valid_reg) begin
      x5_square_reg   <= squares;
      x5_energy_reg   <= energy_total;
      x5_segments_reg <= x4_segments_reg;
      x5_ant_reg      <= x4_ant_reg;
      x5_index_reg    <= x4_index_reg;
      x5_offset_reg   <= x4_offset_reg;
      x5_first_reg    <= x4_first_reg;
      x5_last_reg     <= x4_last_reg;
    end
  end

  reg                      x6_valid_reg;
  reg     [4*METRIC_W-1:0] x6_partial_reg;
  reg     [  ENERGY_W-1:0] x6_energy_reg;
  reg     [    SEGS_W-1:0] x6_segments_reg;
  reg     [  ANT_BITS-1:0] x6_ant_reg;
  reg     [          31:0] x6_index_reg;
  reg     [          31:0] x6_offset_reg;
  reg                      x6_first_reg;
  reg                      x6_last_reg;
  reg     [4*METRIC_W-1:0] partials;
  integer                  four;
  integer                  item;

  always @(*) begin
    partials = {4 * METRIC_W{1'b0}};
    for (four = 0; four < 4; four = four + 1) begin
      for (item = 0; item < 4; item = item + 1) begin
        partials[four*METRIC_W+:METRIC_W] = partials[four*METRIC_W+:METRIC_W] +
            {{(METRIC_W - SQUARE_W) {1'b0}}, x5_square_reg[(4*four+item)*SQUARE_W+:SQUARE_W]};
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) x6_valid_reg <= 1'b0;
    else x6_valid_reg <= x5_valid_reg;
  end

  always @(posedge clk) begin
    if (x5_valid_reg) begin
      x6_partial_reg  <= partials;
      x6_energy_reg   <= x5_energy_reg;
      x6_segments_reg <= x5_segments_reg;
      x6_ant_reg      <= x5_ant_reg;
      x6_index_reg    <= x5_index_reg;
      x6_offset_reg   <= x5_offset_reg;
      x6_first_reg    <= x5_first_reg;
      x6_last_reg     <= x5_last_reg;
    end
  end

  reg                x7_valid_reg;
  reg [METRIC_W-1:0] x7_metric_reg;
  reg [ENERGY_W-1:0] x7_energy_reg;
  reg [  SEGS_W-1:0] x7_segments_reg;
  reg [ANT_BITS-1:0] x7_ant_reg;
  reg [        31:0] x7_index_reg;
  reg [        31:0] x7_offset_reg;
  reg                x7_first_reg;
  reg                x7_last_reg;

  always @(posedge clk) begin
    if (!rst_n) x7_valid_reg <= 1'b0;
    else x7_valid_reg <= x6_valid_reg;
  end

  always @(posedge clk) begin
    if (x6_valid_reg) begin
      x7_metric_reg   <= x6_partial_reg[0+:METRIC_W] + x6_partial_reg[METRIC_W+:METRIC_W] +
                         x6_partial_reg[2*METRIC_W+:METRIC_W] + x6_partial_reg[3*METRIC_W+:METRIC_W];
      x7_energy_reg <= x6_energy_reg;
      x7_segments_reg <= x6_segments_reg;
      x7_ant_reg <= x6_ant_reg;
      x7_index_reg <= x6_index_reg;
      x7_offset_reg <= x6_offset_reg;
      x7_first_reg <= x6_first_reg;
      x7_last_reg <= x6_last_reg;
    end
  end

  // --------------------------------------------------------------------------
  // Sum over antennas and peak search
  // --------------------------------------------------------------------------
  reg                    period_valid_reg;
  reg     [METRIC_W-1:0] period_metric_reg;
  reg     [ENERGY_W-1:0] period_energy_reg;
  reg     [        31:0] period_index_reg;
  reg     [        31:0] period_offset_reg;
  reg     [  SEGS_W-1:0] period_segments_reg[0:NUM_ANT-1];
  reg     [  SEGS_W-1:0] peak_segments_reg  [0:NUM_ANT-1];
  reg     [ NUM_ANT-1:0] period_lanes_reg;
  reg     [ NUM_ANT-1:0] peak_lanes_reg;
  reg                    seen_reg;
  integer                copy;

  always @(posedge clk) begin
    if (!rst_n) period_valid_reg <= 1'b0;
    else period_valid_reg <= x7_valid_reg & x7_last_reg;
  end

  always @(posedge clk) begin
    if (x7_valid_reg) begin
      period_metric_reg <= (x7_first_reg ? {METRIC_W{1'b0}} : period_metric_reg) + x7_metric_reg;
      period_energy_reg <= (x7_first_reg ? {ENERGY_W{1'b0}} : period_energy_reg) + x7_energy_reg;
      period_index_reg <= x7_index_reg;
      period_offset_reg <= x7_offset_reg;
      period_segments_reg[x7_ant_reg] <= x7_segments_reg;
      period_lanes_reg               <= (x7_first_reg ? {NUM_ANT{1'b0}} : period_lanes_reg) |
                                        ({{(NUM_ANT - 1) {1'b0}}, 1'b1} << x7_ant_reg);
    end
  end

  wire candidate = (period_offset_reg >= PRIME) & (period_offset_reg < {8'd0, window_length});
  wire better = candidate & (!seen_reg | (period_metric_reg > peak_metric));

  always @(posedge clk) begin
    if (!rst_n || arm) begin
      seen_reg <= 1'b0;
      done     <= 1'b0;
    end else begin
      done <= period_valid_reg & (period_offset_reg == {8'd0, window_length} - 32'd1);
      if (period_valid_reg && better) seen_reg <= 1'b1;
    end
  end

  // Peak result, reset because status words read it
  always @(posedge clk) begin
    if (!rst_n) begin
      peak_index  <= 32'd0;
      peak_metric <= 32'd0;
      peak_energy <= 18'd0;
    end else if (period_valid_reg && better) begin
      peak_index  <= period_index_reg;
      peak_metric <= period_metric_reg;
      peak_energy <= period_energy_reg;
    end
  end

  always @(posedge clk) begin
    if (period_valid_reg && better) begin
      peak_lanes_reg <= period_lanes_reg;
      for (copy = 0; copy < NUM_ANT; copy = copy + 1) begin
        peak_segments_reg[copy] <= period_segments_reg[copy];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Acceptance and coarse frequency
  // --------------------------------------------------------------------------
  wire [NUM_ANT*SEGS_W-1:0] peak_segments;
  wire                      freq_busy;

  genvar flat;
  generate
    for (flat = 0; flat < NUM_ANT; flat = flat + 1) begin : g_flat
      assign peak_segments[flat*SEGS_W+:SEGS_W] = peak_segments_reg[flat];
    end
  endgenerate

  mrx_sync_freq #(
      .NUM_ANT(NUM_ANT)
  ) u_freq (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (freq_start),
      .seen         (seen_reg),
      .peak_metric  (peak_metric),
      .peak_energy  (peak_energy),
      .threshold    (threshold),
      .segment_count(segment_count),
      .peak_lanes   (peak_lanes_reg),
      .peak_segments(peak_segments),
      .busy         (freq_busy),
      .done         (freq_done),
      .found        (found),
      .coarse_angle (coarse_angle)
  );

  // --------------------------------------------------------------------------
  // Activity
  // --------------------------------------------------------------------------
  assign busy = arm | request_reg | tbl_rsp_valid | x0_valid_reg | x1_valid_reg |
                x2_valid_reg | x3_valid_reg | x4_valid_reg | x5_valid_reg | x6_valid_reg |
                x7_valid_reg | period_valid_reg | done | freq_busy;

endmodule
