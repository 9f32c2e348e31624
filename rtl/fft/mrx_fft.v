// ============================================================================
// mrx_fft.v : radix-2^2 SDF FFT with block floating point
// ============================================================================

`include "mrx_defs.vh"

module mrx_fft #(
    parameter integer FFT_LOG2_MAX = 12
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    scan_enable,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only word 0 is defined
    input  wire [           511:0] cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [           511:0] sts,
    output wire [            31:0] events,
    output wire [             0:0] gate_en,
    // window input
    input  wire                    cp_fft_valid,
    output wire                    fft_cp_ready,
    input  wire                    cp_fft_sof,
    input  wire                    cp_fft_eof,
    input  wire                    cp_fft_marker,
    input  wire [             1:0] cp_fft_ant,
    input  wire [ `MRX_DESC_W-1:0] cp_fft_desc,
    input  wire [            15:0] cp_fft_peak,
    input  wire [            31:0] cp_fft_data,
    // ping-pong output
    output wire                    fft_map_valid,
    output wire                    fft_map_half,
    output wire [             1:0] fft_map_ant,
    output wire [ `MRX_DESC_W-1:0] fft_map_desc,
    output wire                    fft_map_marker,
    output wire [             4:0] fft_map_exp,
    input  wire                    map_fft_done,
    input  wire                    map_fft_rd_en,
    input  wire                    map_fft_rd_half,
    input  wire [FFT_LOG2_MAX-1:0] map_fft_rd_addr,
    output wire [            31:0] fft_map_rd_data
);

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  localparam integer LOG2_MIN = 7;
  localparam integer DATA_W = 18;
  localparam integer SLOT_W = 2;
  localparam integer SHIFT_W = 5;
  localparam integer INFO_W = SLOT_W + SHIFT_W;
  localparam integer DESC_W = `MRX_DESC_W;
  localparam integer TWIDDLE_LATENCY = 7;
  localparam integer INPUT_LATENCY = 3;
  localparam integer OUTPUT_LATENCY = 4;
  localparam integer FLUSH_MARGIN = 4;
  localparam [5:0] SHIFT_LIMIT = 6'd30;
  localparam integer SHIFT_BASE = 12;
  localparam integer COUNT_W = FFT_LOG2_MAX + 2;
  localparam integer FLUSH_W = FFT_LOG2_MAX + 2;
  localparam integer DEADLINE_W = FFT_LOG2_MAX + 4;
  localparam integer LAG_W = 8;

  function integer stage_latency;
    input integer stage;
    begin
      stage_latency = (1 << stage) + 2;
      if ((stage % 2 == 0) && (stage >= 2)) stage_latency = stage_latency + TWIDDLE_LATENCY;
    end
  endfunction

  // Cycles from the input of stage `first` to the input of stage `last`
  function integer path_latency;
    input integer first;
    input integer last;
    integer stage;
    begin
      path_latency = 0;
      for (stage = last + 1; stage <= first; stage = stage + 1) begin
        path_latency = path_latency + stage_latency(stage);
      end
    end
  endfunction

  // Clocked cycles needed after the last sample of a frame of 2^size points
  function integer flush_cycles;
    input integer size;
    begin
      flush_cycles = 0;
      if (size >= LOG2_MIN && size <= FFT_LOG2_MAX)
        flush_cycles = INPUT_LATENCY + path_latency(size - 1, -1) + OUTPUT_LATENCY + FLUSH_MARGIN;
    end
  endfunction

  // Cycles from the accepted start of frame to the write of its first bin
  function integer first_write_cycles;
    input integer size;
    begin
      first_write_cycles = 0;
      if (size >= LOG2_MIN && size <= FFT_LOG2_MAX)
        first_write_cycles = INPUT_LATENCY + path_latency(size - 1, -1) + OUTPUT_LATENCY;
    end
  endfunction

  // Cycles until the last sample of a frame of 2^size points has passed
  // the entry of frames of 2^entry points
  function integer clear_cycles;
    input integer size;
    input integer entry;
    begin
      clear_cycles = 0;
      if (size > entry && size <= FFT_LOG2_MAX) clear_cycles = path_latency(size - 1, entry - 1);
    end
  endfunction

  // --------------------------------------------------------------------------
  // Clock gate
  // --------------------------------------------------------------------------
  wire               fft_clk;
  reg  [FLUSH_W-1:0] flush_reg;
  reg                read_pending_reg;
  reg  [        3:0] gate_log2_reg;
  wire               gate_enable;

  assign gate_enable = !rst_n || cp_fft_valid || (flush_reg != {FLUSH_W{1'b0}}) ||
                       map_fft_rd_en || read_pending_reg || map_fft_done;
  assign gate_en = gate_enable;

  mrx_clock_gate u_gate (
      .clk        (clk),
      .enable     (gate_enable),
      .test_enable(scan_enable),
      .gated_clk  (fft_clk)
  );

  // --------------------------------------------------------------------------
  // Input acceptance
  // --------------------------------------------------------------------------
  reg               in_frame_reg;
  wire [       3:0] offered_log2 = cp_fft_desc[`MRX_DESC_FFT_LOG2];
  wire              can_alloc_frame;
  wire              can_alloc_marker;
  wire [SLOT_W-1:0] alloc_slot;
  wire [      15:0] entry_clear;
  wire              offered_clear = entry_clear[offered_log2];
  wire              accept;
  wire              frame_accept;
  wire              sample_valid;
  wire              frame_end;

  assign fft_cp_ready = rst_n && !in_frame_reg &&
                        (cp_fft_marker ? can_alloc_marker : (can_alloc_frame && offered_clear));
  assign accept = cp_fft_valid && cp_fft_sof && fft_cp_ready;
  assign frame_accept = accept && !cp_fft_marker;
  assign sample_valid = frame_accept || (in_frame_reg && cp_fft_valid);
  assign frame_end = in_frame_reg && cp_fft_valid && cp_fft_eof;

  always @(posedge fft_clk) begin
    if (!rst_n) in_frame_reg <= 1'b0;
    else if (frame_accept) in_frame_reg <= 1'b1;
    else if (frame_end) in_frame_reg <= 1'b0;
  end

  // Busy time after the last sample, kept on the free clock for the gate.
  // The margin lets the write strobe and CLIP register clear before the
  // clock stops, otherwise a held CLIP pulse would be counted every cycle.
  genvar size_index;
  wire [FFT_LOG2_MAX+1:0] flush_table[0:15];
  generate
    for (size_index = 0; size_index < 16; size_index = size_index + 1) begin : g_flush
      localparam integer FLUSH = flush_cycles(size_index);
      assign flush_table[size_index] = FLUSH[FLUSH_W-1:0];
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      flush_reg        <= {FLUSH_W{1'b0}};
      read_pending_reg <= 1'b0;
      gate_log2_reg    <= 4'd0;
    end else begin
      read_pending_reg <= map_fft_rd_en;
      if (frame_accept) gate_log2_reg <= offered_log2;
      if (frame_end) flush_reg <= flush_table[gate_log2_reg];
      else if (flush_reg != {FLUSH_W{1'b0}}) flush_reg <= flush_reg - 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Bypass clearance
  // --------------------------------------------------------------------------
  // A frame entering at stage L-1 waits until the last sample of every
  // larger frame has passed that stage's input.
  reg [3:0] frame_log2_reg;

  genvar entry;
  generate
    for (entry = 0; entry < 16; entry = entry + 1) begin : g_entry
      // Sizes outside the supported range are never accepted
      if (entry < LOG2_MIN || entry > FFT_LOG2_MAX) begin : g_never
        assign entry_clear[entry] = 1'b0;
      end else if (entry == FFT_LOG2_MAX) begin : g_always
        assign entry_clear[entry] = 1'b1;
      end else begin : g_count
        reg  [COUNT_W-1:0] clear_count_reg;
        wire [COUNT_W-1:0] load_table      [0:15];
        for (size_index = 0; size_index < 16; size_index = size_index + 1) begin : g_load
          localparam integer LOAD = clear_cycles(size_index, entry);
          assign load_table[size_index] = LOAD[COUNT_W-1:0];
        end

        always @(posedge fft_clk) begin
          if (!rst_n) clear_count_reg <= {COUNT_W{1'b0}};
          else if (frame_end && frame_log2_reg > entry)
            clear_count_reg <= load_table[frame_log2_reg];
          else if (clear_count_reg != {COUNT_W{1'b0}}) clear_count_reg <= clear_count_reg - 1'b1;
        end

        assign entry_clear[entry] = (clear_count_reg == {COUNT_W{1'b0}});
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Input pipeline
  // --------------------------------------------------------------------------
  reg stage1_valid_reg;
  reg [FFT_LOG2_MAX-1:0] stage1_pos_reg;
  reg [31:0] stage1_data_reg;
  reg [15:0] stage1_peak_reg;
  reg [3:0] stage1_shift_out_reg;
  reg [SLOT_W-1:0] stage1_slot_reg;
  reg stage2_valid_reg;
  reg [FFT_LOG2_MAX-1:0] stage2_pos_reg;
  reg [31:0] stage2_data_reg;
  reg [3:0] stage2_log2_reg;
  reg [3:0] stage2_shift_out_reg;
  reg [SLOT_W-1:0] stage2_slot_reg;
  reg [3:0] stage2_norm_reg;
  reg stage3_valid_reg;
  reg [FFT_LOG2_MAX-1:0] stage3_pos_reg;
  reg [3:0] stage3_log2_reg;
  reg [INFO_W-1:0] stage3_info_reg;
  reg [DATA_W-1:0] stage3_re_reg;
  reg [DATA_W-1:0] stage3_im_reg;
  wire stage1_start = stage1_valid_reg && (stage1_pos_reg == {FFT_LOG2_MAX{1'b0}});
  wire [4:0] peak_zeros;
  wire peak_zero;
  wire [3:0] norm_shift;
  reg [4:0] exp_table[0:(1<<SLOT_W)-1];

  always @(posedge fft_clk) begin
    if (!rst_n) stage1_valid_reg <= 1'b0;
    else stage1_valid_reg <= sample_valid;
  end

  always @(posedge fft_clk) begin
    if (sample_valid) stage1_data_reg <= cp_fft_data;
    if (frame_accept) begin
      stage1_pos_reg       <= {FFT_LOG2_MAX{1'b0}};
      stage1_peak_reg      <= cp_fft_peak;
      frame_log2_reg       <= offered_log2;
      stage1_shift_out_reg <= cp_fft_desc[`MRX_DESC_FFT_SHIFT];
      stage1_slot_reg      <= alloc_slot;
    end else if (sample_valid) begin
      stage1_pos_reg <= stage1_pos_reg + 1'b1;
    end
  end

  mrx_lzc #(
      .WIDTH  (16),
      .COUNT_W(5)
  ) u_peak_lzc (
      .value(stage1_peak_reg),
      .count(peak_zeros),
      .zero (peak_zero)
  );

  assign norm_shift = peak_zero ? 4'd15 : (peak_zeros == 5'd0) ? 4'd0 : peak_zeros[3:0] - 1'b1;

  always @(posedge fft_clk) begin
    if (!rst_n) stage2_valid_reg <= 1'b0;
    else stage2_valid_reg <= stage1_valid_reg;
  end

  always @(posedge fft_clk) begin
    stage2_pos_reg  <= stage1_pos_reg;
    stage2_data_reg <= stage1_data_reg;
    if (stage1_start) begin
      stage2_log2_reg      <= frame_log2_reg;
      stage2_shift_out_reg <= stage1_shift_out_reg;
      stage2_slot_reg      <= stage1_slot_reg;
      stage2_norm_reg      <= norm_shift;
    end
  end

  // Frame exponent E = L - s - 1
  always @(posedge fft_clk) begin
    if (stage1_start)
      exp_table[stage1_slot_reg] <= {1'b0, frame_log2_reg} - {1'b0, norm_shift} - 5'd1;
    if (accept && cp_fft_marker) exp_table[alloc_slot] <= 5'd0;
  end

  // Normalize by 2^(s+1) and derive the output shift t = FFT_SHIFT + s + 12 - L
  wire [DATA_W-1:0] sample_re = {{(DATA_W - 16) {stage2_data_reg[15]}}, stage2_data_reg[15:0]};
  wire [DATA_W-1:0] sample_im = {{(DATA_W - 16) {stage2_data_reg[31]}}, stage2_data_reg[31:16]};
  wire [       5:0] shift_sum = {2'b00, stage2_shift_out_reg} + {2'b00, stage2_norm_reg} +
                                SHIFT_BASE[5:0] - {2'b00, stage2_log2_reg};
  wire [SHIFT_W-1:0] out_shift = (shift_sum > SHIFT_LIMIT) ? SHIFT_LIMIT[SHIFT_W-1:0] :
                                                           shift_sum[SHIFT_W-1:0];

  always @(posedge fft_clk) begin
    if (!rst_n) stage3_valid_reg <= 1'b0;
    else stage3_valid_reg <= stage2_valid_reg;
  end

  always @(posedge fft_clk) begin
    stage3_pos_reg  <= stage2_pos_reg;
    stage3_log2_reg <= stage2_log2_reg;
    stage3_info_reg <= {stage2_slot_reg, out_shift};
    stage3_re_reg   <= sample_re << ({1'b0, stage2_norm_reg} + 5'd1);
    stage3_im_reg   <= sample_im << ({1'b0, stage2_norm_reg} + 5'd1);
  end

  // --------------------------------------------------------------------------
  // Stage chain
  // --------------------------------------------------------------------------
  // Index d of the chain feeds stage d from stage d+1
  localparam integer LINKS = FFT_LOG2_MAX - 1;
  wire [             LINKS-1:0] chain_valid;
  wire [FFT_LOG2_MAX*LINKS-1:0] chain_pos;
  wire [           4*LINKS-1:0] chain_log2;
  wire [      INFO_W*LINKS-1:0] chain_info;
  wire [      DATA_W*LINKS-1:0] chain_re;
  wire [      DATA_W*LINKS-1:0] chain_im;
  wire                          last_valid;
  wire [      FFT_LOG2_MAX-1:0] last_pos;
  wire [                   3:0] last_log2;
  wire [            INFO_W-1:0] last_info;
  wire [            DATA_W-1:0] last_re;
  wire [            DATA_W-1:0] last_im;

  genvar stage;
  generate
    for (stage = FFT_LOG2_MAX - 1; stage >= 0; stage = stage - 1) begin : g_stage
      localparam integer ENTRY_SIZE = stage + 1;
      localparam [3:0] ENTRY_LOG2 = ENTRY_SIZE[3:0];
      wire                    in_valid;
      wire [FFT_LOG2_MAX-1:0] in_pos;
      wire [             3:0] in_log2;
      wire [      INFO_W-1:0] in_info;
      wire [      DATA_W-1:0] in_re;
      wire [      DATA_W-1:0] in_im;
      wire                    bf_valid;
      wire [FFT_LOG2_MAX-1:0] bf_pos;
      wire [             3:0] bf_log2;
      wire [      INFO_W-1:0] bf_info;
      wire [      DATA_W-1:0] bf_re;
      wire [      DATA_W-1:0] bf_im;
      wire                    next_valid;
      wire [FFT_LOG2_MAX-1:0] next_pos;
      wire [             3:0] next_log2;
      wire [      INFO_W-1:0] next_info;
      wire [      DATA_W-1:0] next_re;
      wire [      DATA_W-1:0] next_im;

      // Entry point of frames of 2^(stage+1) points
      if (stage == FFT_LOG2_MAX - 1) begin : g_top
        assign in_valid = stage3_valid_reg && (stage3_log2_reg == ENTRY_LOG2);
        assign in_pos   = stage3_pos_reg;
        assign in_log2  = stage3_log2_reg;
        assign in_info  = stage3_info_reg;
        assign in_re    = stage3_re_reg;
        assign in_im    = stage3_im_reg;
      end else if (stage + 1 >= LOG2_MIN) begin : g_entry
        wire enter = stage3_valid_reg && (stage3_log2_reg == ENTRY_LOG2);
        assign in_valid = enter || chain_valid[stage];
        assign in_pos   = enter ? stage3_pos_reg : chain_pos[stage*FFT_LOG2_MAX+:FFT_LOG2_MAX];
        assign in_log2  = enter ? stage3_log2_reg : chain_log2[stage*4+:4];
        assign in_info  = enter ? stage3_info_reg : chain_info[stage*INFO_W+:INFO_W];
        assign in_re    = enter ? stage3_re_reg : chain_re[stage*DATA_W+:DATA_W];
        assign in_im    = enter ? stage3_im_reg : chain_im[stage*DATA_W+:DATA_W];
      end else begin : g_inner
        assign in_valid = chain_valid[stage];
        assign in_pos   = chain_pos[stage*FFT_LOG2_MAX+:FFT_LOG2_MAX];
        assign in_log2  = chain_log2[stage*4+:4];
        assign in_info  = chain_info[stage*INFO_W+:INFO_W];
        assign in_re    = chain_re[stage*DATA_W+:DATA_W];
        assign in_im    = chain_im[stage*DATA_W+:DATA_W];
      end

      mrx_fft_stage #(
          .STAGE   (stage),
          .LOG2_MAX(FFT_LOG2_MAX),
          .DATA_W  (DATA_W),
          .INFO_W  (INFO_W)
      ) u_butterfly (
          .clk      (fft_clk),
          .rst_n    (rst_n),
          .in_valid (in_valid),
          .in_pos   (in_pos),
          .in_log2  (in_log2),
          .in_info  (in_info),
          .in_re    (in_re),
          .in_im    (in_im),
          .out_valid(bf_valid),
          .out_pos  (bf_pos),
          .out_log2 (bf_log2),
          .out_info (bf_info),
          .out_re   (bf_re),
          .out_im   (bf_im)
      );

      if ((stage % 2 == 0) && (stage >= 2)) begin : g_twiddle
        mrx_fft_twiddle #(
            .STAGE   (stage),
            .LOG2_MAX(FFT_LOG2_MAX),
            .DATA_W  (DATA_W),
            .INFO_W  (INFO_W)
        ) u_twiddle (
            .clk      (fft_clk),
            .rst_n    (rst_n),
            .in_valid (bf_valid),
            .in_pos   (bf_pos),
            .in_log2  (bf_log2),
            .in_info  (bf_info),
            .in_re    (bf_re),
            .in_im    (bf_im),
            .out_valid(next_valid),
            .out_pos  (next_pos),
            .out_log2 (next_log2),
            .out_info (next_info),
            .out_re   (next_re),
            .out_im   (next_im)
        );
      end else begin : g_direct
        assign next_valid = bf_valid;
        assign next_pos   = bf_pos;
        assign next_log2  = bf_log2;
        assign next_info  = bf_info;
        assign next_re    = bf_re;
        assign next_im    = bf_im;
      end

      if (stage > 0) begin : g_link
        assign chain_valid[stage-1] = next_valid;
        assign chain_pos[(stage-1)*FFT_LOG2_MAX+:FFT_LOG2_MAX] = next_pos;
        assign chain_log2[(stage-1)*4+:4] = next_log2;
        assign chain_info[(stage-1)*INFO_W+:INFO_W] = next_info;
        assign chain_re[(stage-1)*DATA_W+:DATA_W] = next_re;
        assign chain_im[(stage-1)*DATA_W+:DATA_W] = next_im;
      end else begin : g_last
        assign last_valid = next_valid;
        assign last_pos   = next_pos;
        assign last_log2  = next_log2;
        assign last_info  = next_info;
        assign last_re    = next_re;
        assign last_im    = next_im;
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Output scaling
  // --------------------------------------------------------------------------
  wire                    write_valid;
  wire                    write_last;
  wire                    write_clip;
  wire [      SLOT_W-1:0] write_slot;
  wire [FFT_LOG2_MAX-1:0] write_addr;
  wire [            31:0] write_data;

  mrx_fft_output #(
      .LOG2_MAX(FFT_LOG2_MAX),
      .DATA_W  (DATA_W),
      .SLOT_W  (SLOT_W)
  ) u_output (
      .clk        (fft_clk),
      .rst_n      (rst_n),
      .in_valid   (last_valid),
      .in_pos     (last_pos),
      .in_log2    (last_log2),
      .in_slot    (last_info[INFO_W-1:SHIFT_W]),
      .in_shift   (last_info[SHIFT_W-1:0]),
      .in_re      (last_re),
      .in_im      (last_im),
      .write_valid(write_valid),
      .write_last (write_last),
      .write_clip (write_clip),
      .write_slot (write_slot),
      .write_addr (write_addr),
      .write_data (write_data)
  );

  // --------------------------------------------------------------------------
  // Ping-pong buffer
  // --------------------------------------------------------------------------
  wire                    head_valid;
  wire                    head_marker;
  wire                    head_half;
  wire [      SLOT_W-1:0] head_slot;
  wire [             1:0] ram_enable;
  wire [             1:0] ram_write;
  /* verilator lint_off UNUSEDSIGNAL */
  // Observed by the bound checker only
  wire [             1:0] ram_read;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [FFT_LOG2_MAX-1:0] ram_addr0;
  wire [FFT_LOG2_MAX-1:0] ram_addr1;
  wire [            31:0] ram_wdata;
  wire [            31:0] ram_rdata0;
  wire [            31:0] ram_rdata1;
  wire [             1:0] map_owned;
  wire [             1:0] claimed;
  wire [        SLOT_W:0] level;
  wire                    frame_done;
  wire                    write_blocked;
  wire                    early_allowed;
  wire                    early_half;
  wire                    alloc_half;
  wire [             1:0] reclaimed;
  reg  [      DESC_W-1:0] desc_table     [0:(1<<SLOT_W)-1];
  reg  [             1:0] ant_table      [0:(1<<SLOT_W)-1];
  reg  [             1:0] read_half_pipe;

  mrx_fft_pingpong #(
      .ADDR_W(FFT_LOG2_MAX),
      .DATA_W(32),
      .SLOT_W(SLOT_W)
  ) u_pingpong (
      .clk             (fft_clk),
      .rst_n           (rst_n),
      .alloc_valid     (accept),
      .alloc_marker    (cp_fft_marker),
      .early_allowed   (early_allowed),
      .early_half      (early_half),
      .alloc_half      (alloc_half),
      .alloc_slot      (alloc_slot),
      .can_alloc_frame (can_alloc_frame),
      .can_alloc_marker(can_alloc_marker),
      .write_valid     (write_valid),
      .write_last      (write_last),
      .write_slot      (write_slot),
      .write_addr      (write_addr),
      .write_data      (write_data),
      .head_valid      (head_valid),
      .head_marker     (head_marker),
      .head_half       (head_half),
      .head_slot       (head_slot),
      .map_done        (map_fft_done),
      .map_rd_en       (map_fft_rd_en),
      .map_rd_half     (map_fft_rd_half),
      .map_rd_addr     (map_fft_rd_addr),
      .ram_enable      (ram_enable),
      .ram_write       (ram_write),
      .ram_read        (ram_read),
      .ram_addr0       (ram_addr0),
      .ram_addr1       (ram_addr1),
      .ram_wdata       (ram_wdata),
      .map_owned       (map_owned),
      .claimed         (claimed),
      .reclaimed       (reclaimed),
      .level           (level),
      .frame_done      (frame_done),
      .write_blocked   (write_blocked)
  );

  // --------------------------------------------------------------------------
  // Early claim
  // --------------------------------------------------------------------------
  // Unless LATE_CLAIM is set, mrx_map returns a frame within N + lag cycles of
  // its presentation and a marker within lag cycles. deadline_reg then bounds
  // the cycles from now to the return of every queued entry. An entry is
  // presented once its last bin is written and the entry ahead of it has
  // returned, so its bound is the later of the two plus its own hold. A frame
  // may claim a held half when the holder returns before the frame's first
  // write.
  localparam integer ENTRIES = 1 << SLOT_W;
  localparam [LAG_W-1:0] DEFAULT_LAG = 8'd5;

  wire late_claim = cfg[0];
  wire [LAG_W-1:0] lag_field = cfg[15:8];
  wire [LAG_W-1:0] map_lag = (lag_field == {LAG_W{1'b0}}) ? DEFAULT_LAG : lag_field;
  wire [DEADLINE_W-1:0] first_write_table[0:15];
  wire [DEADLINE_W-1:0] offered_size = {{(DEADLINE_W - 1) {1'b0}}, 1'b1} << offered_log2;
  wire [DEADLINE_W-1:0] offered_hold = (cp_fft_marker ? {DEADLINE_W{1'b0}} : offered_size) +
                                       {{(DEADLINE_W - LAG_W) {1'b0}}, map_lag};
  // Cycles from the cycle after the sof beat to the last write of the frame
  wire [DEADLINE_W-1:0] offered_written = first_write_table[offered_log2] + offered_size -
                                          {{(DEADLINE_W - 2) {1'b0}}, 2'd2};
  reg [DEADLINE_W-1:0] deadline_reg[0:ENTRIES-1];
  reg [DEADLINE_W-1:0] written_left_reg[0:ENTRIES-1];
  reg [DEADLINE_W-1:0] hold_reg[0:ENTRIES-1];
  reg [ENTRIES-1:0] shown_reg;
  reg [SLOT_W-1:0] holder_reg[0:1];
  wire [1:0] early_ok;
  wire [DEADLINE_W-1:0] holder_deadline[0:1];

  generate
    for (size_index = 0; size_index < 16; size_index = size_index + 1) begin : g_first_write
      localparam integer FIRST_WRITE = first_write_cycles(size_index);
      assign first_write_table[size_index] = FIRST_WRITE[DEADLINE_W-1:0];
    end
  endgenerate

  // Each bound is exact for the next cycle, so a predecessor's bound this
  // cycle already includes the one cycle from its return to the presentation.
  genvar slot;
  generate
    for (slot = 0; slot < ENTRIES; slot = slot + 1) begin : g_deadline
      localparam [SLOT_W-1:0] SELF = slot;
      localparam [SLOT_W-1:0] AHEAD = slot - 1;
      wire is_head = (head_slot == SELF);
      wire shown_now = is_head && head_valid;
      wire [DEADLINE_W-1:0] written_next = (written_left_reg[slot] != {DEADLINE_W{1'b0}}) ?
          written_left_reg[slot] - 1'b1 : {DEADLINE_W{1'b0}};
      wire [DEADLINE_W-1:0] shown_base = shown_reg[slot] ? deadline_reg[slot] : hold_reg[slot];
      wire [DEADLINE_W-1:0] shown_next = (shown_base != {DEADLINE_W{1'b0}}) ?
          shown_base - 1'b1 : {DEADLINE_W{1'b0}};
      wire [DEADLINE_W-1:0] waiting = (!is_head && deadline_reg[AHEAD] > written_left_reg[slot]) ?
          deadline_reg[AHEAD] : written_left_reg[slot];

      always @(posedge clk) begin
        if (!rst_n) begin
          deadline_reg[slot]     <= {DEADLINE_W{1'b0}};
          written_left_reg[slot] <= {DEADLINE_W{1'b0}};
          hold_reg[slot]         <= {DEADLINE_W{1'b0}};
          shown_reg[slot]        <= 1'b0;
        end else if (accept && alloc_slot == SELF) begin
          written_left_reg[slot] <= cp_fft_marker ? {DEADLINE_W{1'b0}} : offered_written;
          hold_reg[slot]         <= offered_hold;
          shown_reg[slot]        <= 1'b0;
          deadline_reg[slot]     <= {DEADLINE_W{1'b1}};
        end else begin
          written_left_reg[slot] <= written_next;
          shown_reg[slot]        <= shown_now;
          if (shown_now) deadline_reg[slot] <= shown_next;
          else deadline_reg[slot] <= waiting + hold_reg[slot];
        end
      end
    end
  endgenerate

  genvar half;
  generate
    for (half = 0; half < 2; half = half + 1) begin : g_holder
      always @(posedge fft_clk) begin
        if (frame_accept && alloc_half == half) holder_reg[half] <= alloc_slot;
      end

      assign holder_deadline[half] = deadline_reg[holder_reg[half]];
      assign early_ok[half] = !late_claim && !reclaimed[half] &&
          (holder_deadline[half] < first_write_table[offered_log2]);
    end
  endgenerate

  // Claim the half that returns first
  assign early_allowed = |early_ok;
  assign early_half = (early_ok == 2'b11) ? (holder_deadline[1] < holder_deadline[0]) : early_ok[1];

  always @(posedge fft_clk) begin
    if (accept) begin
      desc_table[alloc_slot] <= cp_fft_desc;
      ant_table[alloc_slot]  <= cp_fft_ant;
    end
  end

  mrx_ram_sp #(
      .DATA_W(32),
      .DEPTH (1 << FFT_LOG2_MAX),
      .ADDR_W(FFT_LOG2_MAX)
  ) u_half0 (
      .clk   (fft_clk),
      .enable(ram_enable[0]),
      .write (ram_write[0]),
      .addr  (ram_addr0),
      .wdata (ram_wdata),
      .rdata (ram_rdata0)
  );

  mrx_ram_sp #(
      .DATA_W(32),
      .DEPTH (1 << FFT_LOG2_MAX),
      .ADDR_W(FFT_LOG2_MAX)
  ) u_half1 (
      .clk   (fft_clk),
      .enable(ram_enable[1]),
      .write (ram_write[1]),
      .addr  (ram_addr1),
      .wdata (ram_wdata),
      .rdata (ram_rdata1)
  );

  always @(posedge fft_clk) begin
    read_half_pipe <= {read_half_pipe[0], map_fft_rd_half};
  end

  assign fft_map_rd_data = read_half_pipe[1] ? ram_rdata1 : ram_rdata0;
  assign fft_map_valid   = head_valid;
  assign fft_map_half    = head_half;
  assign fft_map_marker  = head_marker;
  assign fft_map_ant     = ant_table[head_slot];
  assign fft_map_desc    = desc_table[head_slot];
  assign fft_map_exp     = exp_table[head_slot];

  // --------------------------------------------------------------------------
  // Events and status
  // --------------------------------------------------------------------------
  reg [31:0] frame_count_reg;
  reg [31:0] clip_count_reg;
  reg [31:0] marker_count_reg;
  reg [31:0] blocked_count_reg;

  always @(posedge fft_clk) begin
    if (!rst_n) begin
      frame_count_reg <= 32'd0;
      clip_count_reg <= 32'd0;
      marker_count_reg <= 32'd0;
      blocked_count_reg <= 32'd0;
    end else begin
      if (frame_done) frame_count_reg <= frame_count_reg + 1'b1;
      if (write_clip) clip_count_reg <= clip_count_reg + 1'b1;
      if (accept && cp_fft_marker) marker_count_reg <= marker_count_reg + 1'b1;
      if (write_blocked) blocked_count_reg <= blocked_count_reg + 1'b1;
    end
  end

  assign events = {{(31 - `MRX_EVT_CLIP) {1'b0}}, write_clip, {`MRX_EVT_CLIP{1'b0}}};
  assign sts = {
    {11{32'd0}},
    blocked_count_reg,
    {{(26 - SLOT_W) {1'b0}}, map_owned, in_frame_reg, claimed, level},
    marker_count_reg,
    clip_count_reg,
    frame_count_reg
  };

endmodule
