// ============================================================================
// mrx_fft.v : radix-2^2 SDF FFT with block floating point
// ============================================================================

`include "mrx_defs.vh"

module mrx_fft #(
    parameter integer FFT_LOG2_MAX = 12
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        scan_enable,
    output wire [    `MRX_COUNT_W-1:0] sts_frames,
    output wire [    `MRX_COUNT_W-1:0] sts_clips,
    output wire [    `MRX_COUNT_W-1:0] sts_markers,
    output wire [`MRX_FFT_SLOTS_W-1:0] sts_slots,
    output wire [    `MRX_COUNT_W-1:0] sts_waits,
    output wire [                31:0] events,
    output wire [                 0:0] gate_en,
    // window input
    input  wire                        cp_fft_valid,
    output wire                        fft_cp_ready,
    input  wire                        cp_fft_sof,
    input  wire                        cp_fft_eof,
    input  wire                        cp_fft_marker,
    input  wire [                 1:0] cp_fft_ant,
    input  wire [     `MRX_DESC_W-1:0] cp_fft_desc,
    input  wire [                15:0] cp_fft_peak,
    input  wire [                31:0] cp_fft_data,
    // output slots
    output wire                        fft_map_valid,
    input  wire                        map_fft_ready,
    output wire [                 1:0] fft_map_slot,
    output wire [                 1:0] fft_map_ant,
    output wire [     `MRX_DESC_W-1:0] fft_map_desc,
    output wire                        fft_map_marker,
    output wire [                 4:0] fft_map_exp,
    input  wire                        map_fft_done,
    input  wire [      FFT_LOG2_MAX:0] map_fft_left,
    input  wire                        map_fft_rd_en,
    input  wire [                 1:0] map_fft_rd_slot,
    input  wire [    FFT_LOG2_MAX-1:0] map_fft_rd_addr,
    output wire [                31:0] fft_map_rd_data
);

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  localparam integer LOG2_MIN = 7;
  localparam integer DATA_W = 18;
  localparam integer ENTRY_W = 2;
  localparam integer SHIFT_W = 5;
  localparam integer INFO_W = ENTRY_W + SHIFT_W;
  localparam integer DESC_W = `MRX_DESC_W;
  localparam integer TWIDDLE_LATENCY = 4;
  localparam integer INPUT_LATENCY = 2;
  localparam integer OUTPUT_LATENCY = 3;
  localparam integer FLUSH_MARGIN = 4;
  localparam [5:0] SHIFT_LIMIT = 6'd30;
  localparam integer SHIFT_BASE = 12;
  localparam integer COUNT_W = FFT_LOG2_MAX + 2;
  localparam integer FLUSH_W = FFT_LOG2_MAX + 2;
  localparam integer FIRST_W = FFT_LOG2_MAX + 2;
  localparam integer RELEASE_MARGIN = 4;

  function integer stage_latency;
    input integer stage;
    begin
      stage_latency = (1 << stage) + 1;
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
  reg  [        1:0] read_pending_reg;
  reg  [        3:0] gate_log2_reg;
  wire [        2:0] map_owned;
  wire               gate_busy;
  wire               gate_enable;

  // A frame waiting for mrx_map and a slot that mrx_map holds are the unit's
  // own state, so they keep the gate open and mrx_map's ready and read enable
  // never reach it
  assign gate_busy = (flush_reg != {FLUSH_W{1'b0}}) || fft_map_valid || (|map_owned);
  assign gate_en   = gate_enable;

  mrx_clock_gate_hold u_gate (
      .clk        (clk),
      .rst_n      (rst_n),
      .wake       (cp_fft_valid),
      .pulse      ((|read_pending_reg) | map_fft_done),
      .busy       (gate_busy),
      .test_enable(scan_enable),
      .gated_clk  (fft_clk),
      .enable     (gate_enable)
  );

  // --------------------------------------------------------------------------
  // Input acceptance
  // --------------------------------------------------------------------------
  reg                in_frame_reg;
  wire [        3:0] offered_log2 = cp_fft_desc[`MRX_DESC_FFT_LOG2];
  wire [       15:0] entry_clear;
  wire               offered_clear = entry_clear[offered_log2];
  wire               offer_valid = cp_fft_valid && cp_fft_sof;
  wire               offer_ok = !in_frame_reg && (cp_fft_marker || offered_clear);
  wire [FIRST_W-1:0] first_write_table                                            [0:15];
  wire               accept;
  wire [ENTRY_W-1:0] accept_entry;
  wire               frame_accept;
  wire               sample_valid;
  wire               frame_end;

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
      read_pending_reg <= 2'b00;
      gate_log2_reg    <= 4'd0;
    end else begin
      read_pending_reg <= {read_pending_reg[0], map_fft_rd_en};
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
  reg [3:0] stage1_log2_reg;
  reg [3:0] stage1_shift_out_reg;
  reg [ENTRY_W-1:0] stage1_entry_reg;
  reg [3:0] stage1_norm_reg;
  reg stage2_valid_reg;
  reg [FFT_LOG2_MAX-1:0] stage2_pos_reg;
  reg [3:0] stage2_log2_reg;
  reg [INFO_W-1:0] stage2_info_reg;
  reg [DATA_W-1:0] stage2_re_reg;
  reg [DATA_W-1:0] stage2_im_reg;
  wire [4:0] peak_zeros;
  wire peak_zero;
  wire [3:0] norm_shift;
  reg [4:0] exp_table[0:(1<<ENTRY_W)-1];

  // The input shift comes from the peak of the sof beat itself
  mrx_lzc #(
      .WIDTH  (16),
      .COUNT_W(5)
  ) u_peak_lzc (
      .value(cp_fft_peak),
      .count(peak_zeros),
      .zero (peak_zero)
  );

  assign norm_shift = peak_zero ? 4'd15 : (peak_zeros == 5'd0) ? 4'd0 : peak_zeros[3:0] - 1'b1;

  always @(posedge fft_clk) begin
    if (!rst_n) stage1_valid_reg <= 1'b0;
    else stage1_valid_reg <= sample_valid;
  end

  always @(posedge fft_clk) begin
    if (sample_valid) stage1_data_reg <= cp_fft_data;
    if (frame_accept) begin
      stage1_pos_reg       <= {FFT_LOG2_MAX{1'b0}};
      frame_log2_reg       <= offered_log2;
      stage1_log2_reg      <= offered_log2;
      stage1_shift_out_reg <= cp_fft_desc[`MRX_DESC_FFT_SHIFT];
      stage1_entry_reg     <= accept_entry;
      stage1_norm_reg      <= norm_shift;
    end else if (sample_valid) begin
      stage1_pos_reg <= stage1_pos_reg + 1'b1;
    end
  end

  // Frame exponent E = L - s - 1
  always @(posedge fft_clk) begin
    if (frame_accept) exp_table[accept_entry] <= {1'b0, offered_log2} - {1'b0, norm_shift} - 5'd1;
    if (accept && cp_fft_marker) exp_table[accept_entry] <= 5'd0;
  end

  // Normalize by 2^(s+1) and derive the output shift t = FFT_SHIFT + s + 12 - L
  wire [DATA_W-1:0] sample_re = {{(DATA_W - 16) {stage1_data_reg[15]}}, stage1_data_reg[15:0]};
  wire [DATA_W-1:0] sample_im = {{(DATA_W - 16) {stage1_data_reg[31]}}, stage1_data_reg[31:16]};
  wire [       5:0] shift_sum = {2'b00, stage1_shift_out_reg} + {2'b00, stage1_norm_reg} +
                                SHIFT_BASE[5:0] - {2'b00, stage1_log2_reg};
  wire [SHIFT_W-1:0] out_shift = (shift_sum > SHIFT_LIMIT) ? SHIFT_LIMIT[SHIFT_W-1:0] :
                                                           shift_sum[SHIFT_W-1:0];

  always @(posedge fft_clk) begin
    if (!rst_n) stage2_valid_reg <= 1'b0;
    else stage2_valid_reg <= stage1_valid_reg;
  end

  always @(posedge fft_clk) begin
    stage2_pos_reg  <= stage1_pos_reg;
    stage2_log2_reg <= stage1_log2_reg;
    stage2_info_reg <= {stage1_entry_reg, out_shift};
    stage2_re_reg   <= sample_re << ({1'b0, stage1_norm_reg} + 5'd1);
    stage2_im_reg   <= sample_im << ({1'b0, stage1_norm_reg} + 5'd1);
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
        assign in_valid = stage2_valid_reg && (stage2_log2_reg == ENTRY_LOG2);
        assign in_pos   = stage2_pos_reg;
        assign in_log2  = stage2_log2_reg;
        assign in_info  = stage2_info_reg;
        assign in_re    = stage2_re_reg;
        assign in_im    = stage2_im_reg;
      end else if (stage + 1 >= LOG2_MIN) begin : g_entry
        wire enter = stage2_valid_reg && (stage2_log2_reg == ENTRY_LOG2);
        assign in_valid = enter || chain_valid[stage];
        assign in_pos   = enter ? stage2_pos_reg : chain_pos[stage*FFT_LOG2_MAX+:FFT_LOG2_MAX];
        assign in_log2  = enter ? stage2_log2_reg : chain_log2[stage*4+:4];
        assign in_info  = enter ? stage2_info_reg : chain_info[stage*INFO_W+:INFO_W];
        assign in_re    = enter ? stage2_re_reg : chain_re[stage*DATA_W+:DATA_W];
        assign in_im    = enter ? stage2_im_reg : chain_im[stage*DATA_W+:DATA_W];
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
  wire [     ENTRY_W-1:0] write_entry;
  wire [FFT_LOG2_MAX-1:0] write_addr;
  wire [            31:0] write_data;

  mrx_fft_output #(
      .LOG2_MAX(FFT_LOG2_MAX),
      .DATA_W  (DATA_W),
      .ENTRY_W (ENTRY_W)
  ) u_output (
      .clk        (fft_clk),
      .rst_n      (rst_n),
      .in_valid   (last_valid),
      .in_pos     (last_pos),
      .in_log2    (last_log2),
      .in_entry   (last_info[INFO_W-1:SHIFT_W]),
      .in_shift   (last_info[SHIFT_W-1:0]),
      .in_re      (last_re),
      .in_im      (last_im),
      .write_valid(write_valid),
      .write_last (write_last),
      .write_clip (write_clip),
      .write_entry(write_entry),
      .write_addr (write_addr),
      .write_data (write_data)
  );

  // --------------------------------------------------------------------------
  // Output slots and admission
  // --------------------------------------------------------------------------
  localparam integer TAG_W = DESC_W + 2;

  wire [        2:0] claimed;
  wire [        1:0] claim_slot;
  wire [        1:0] release_slot;
  wire [        2:0] level;
  wire               frame_done;
  wire               slot_wait;
  wire [ENTRY_W-1:0] head_entry;
  wire [  TAG_W-1:0] head_tag;
  wire               ready;
  /* verilator lint_off UNUSEDSIGNAL */
  // Observed by the bound checker only
  wire [        2:0] ram_enable;
  wire [        2:0] ram_write;
  /* verilator lint_on UNUSEDSIGNAL */

  // The register can miss its first edge in reset behind the gate, so reset masks it
  assign fft_cp_ready = rst_n && ready;

  generate
    for (size_index = 0; size_index < 16; size_index = size_index + 1) begin : g_first_write
      localparam integer FIRST_WRITE = first_write_cycles(size_index);
      assign first_write_table[size_index] = FIRST_WRITE[FIRST_W-1:0];
    end
  endgenerate

  mrx_fft_slots #(
      .ADDR_W (FFT_LOG2_MAX),
      .DATA_W (32),
      .TAG_W  (TAG_W),
      .FIRST_W(FIRST_W),
      .MARGIN (RELEASE_MARGIN)
  ) u_slots (
      .clk              (fft_clk),
      .rst_n            (rst_n),
      .offer_valid      (offer_valid),
      .offer_marker     (cp_fft_marker),
      .offer_ok         (offer_ok),
      .offer_first_write(first_write_table[offered_log2]),
      .offer_tag        ({cp_fft_ant, cp_fft_desc}),
      .ready            (ready),
      .accept           (accept),
      .accept_entry     (accept_entry),
      .write_valid      (write_valid),
      .write_last       (write_last),
      .write_entry      (write_entry),
      .write_addr       (write_addr),
      .write_data       (write_data),
      .head_valid       (fft_map_valid),
      .head_marker      (fft_map_marker),
      .head_entry       (head_entry),
      .head_slot        (fft_map_slot),
      .head_tag         (head_tag),
      .map_take         (map_fft_ready),
      .map_done         (map_fft_done),
      .map_left         (map_fft_left),
      .map_rd_en        (map_fft_rd_en),
      .map_rd_slot      (map_fft_rd_slot),
      .map_rd_addr      (map_fft_rd_addr),
      .map_rd_data      (fft_map_rd_data),
      .claimed          (claimed),
      .map_owned        (map_owned),
      .claim_slot       (claim_slot),
      .release_slot     (release_slot),
      .level            (level),
      .frame_done       (frame_done),
      .slot_wait        (slot_wait),
      .ram_enable       (ram_enable),
      .ram_write        (ram_write)
  );

  assign fft_map_ant  = head_tag[TAG_W-1:DESC_W];
  assign fft_map_desc = head_tag[DESC_W-1:0];
  assign fft_map_exp  = exp_table[head_entry];

  // --------------------------------------------------------------------------
  // Events and status
  // --------------------------------------------------------------------------
  reg [31:0] frame_count_reg;
  reg [31:0] clip_count_reg;
  reg [31:0] marker_count_reg;
  reg [31:0] wait_count_reg;

  always @(posedge fft_clk) begin
    if (!rst_n) begin
      frame_count_reg  <= 32'd0;
      clip_count_reg   <= 32'd0;
      marker_count_reg <= 32'd0;
      wait_count_reg   <= 32'd0;
    end else begin
      if (frame_done) frame_count_reg <= frame_count_reg + 1'b1;
      if (write_clip) clip_count_reg <= clip_count_reg + 1'b1;
      if (accept && cp_fft_marker) marker_count_reg <= marker_count_reg + 1'b1;
      if (slot_wait) wait_count_reg <= wait_count_reg + 1'b1;
    end
  end

  assign events = {{(31 - `MRX_EVT_CLIP) {1'b0}}, write_clip, {`MRX_EVT_CLIP{1'b0}}};
  assign sts_frames = frame_count_reg;
  assign sts_clips = clip_count_reg;
  assign sts_markers = marker_count_reg;
  assign sts_slots = {release_slot, claim_slot, map_owned, in_frame_reg, claimed, level};
  assign sts_waits = wait_count_reg;

endmodule
