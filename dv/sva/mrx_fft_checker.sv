// ============================================================================
// mrx_fft_checker.sv : bound assertions of the FFT unit
// ============================================================================

module mrx_fft_checker #(
    parameter integer FFT_LOG2_MAX = 12
) (
    input wire         clk,
    input wire         rst_n,
    input wire         cp_fft_valid,
    input wire         fft_cp_ready,
    input wire         cp_fft_sof,
    input wire         cp_fft_eof,
    input wire         cp_fft_marker,
    input wire [  1:0] cp_fft_ant,
    input wire [175:0] cp_fft_desc,
    input wire [ 15:0] cp_fft_peak,
    input wire [ 31:0] cp_fft_data,
    input wire         fft_map_valid,
    input wire         fft_map_half,
    input wire [  1:0] fft_map_ant,
    input wire [175:0] fft_map_desc,
    input wire         fft_map_marker,
    input wire [  4:0] fft_map_exp,
    input wire         map_fft_done,
    input wire         map_fft_rd_en,
    input wire         map_fft_rd_half,
    input wire [ 31:0] events,
    input wire [  1:0] ram_write,
    input wire [  1:0] ram_read,
    input wire [  1:0] map_owned,
    input wire [  1:0] claimed,
    input wire [  1:0] reclaimed,
    input wire [  1:0] write_slot,
    input wire [  1:0] alloc_slot,
    input wire         alloc_half,
    input wire         write_blocked
);

  localparam integer LOG2_MIN = 7;
  localparam integer EVENT_CLIP = 13;

  // Inputs are random before the first reset, so checking starts with it
  reg  armed = 1'b0;
  wire off = !rst_n || !armed;

  always @(posedge clk) begin
    if (!rst_n) armed <= 1'b1;
  end

  // --------------------------------------------------------------------------
  // Window length
  // --------------------------------------------------------------------------
  wire                  accept = cp_fft_valid && cp_fft_sof && fft_cp_ready;
  wire [           3:0] offered_log2 = cp_fft_desc[20:17];
  reg  [FFT_LOG2_MAX:0] samples_left;

  always @(posedge clk) begin
    if (!rst_n) samples_left <= '0;
    else if (accept && !cp_fft_marker) samples_left <= (1 << offered_log2) - 1;
    else if (samples_left != 0 && cp_fft_valid) samples_left <= samples_left - 1'b1;
  end

  window_size_in_range :
  assert property (@(posedge clk) disable iff (off)
      accept && !cp_fft_marker |-> offered_log2 >= LOG2_MIN && offered_log2 <= FFT_LOG2_MAX);

  window_samples_contiguous :
  assert property (@(posedge clk) disable iff (off)
      samples_left != 0 |-> cp_fft_valid && !cp_fft_sof);

  window_eof_on_last :
  assert property (@(posedge clk) disable iff (off)
      samples_left != 0 |-> cp_fft_eof == (samples_left == 1));

  // --------------------------------------------------------------------------
  // Input peak contract
  // --------------------------------------------------------------------------
  // A sample above the presented peak overflows the normalized datapath
  // without any other sign, so the contract is checked on every sample.
  function automatic [16:0] magnitude(input [15:0] value);
    magnitude = value[15] ? 17'd65536 - {1'b0, value} : {1'b0, value};
  endfunction

  reg [15:0] window_peak;

  always @(posedge clk) begin
    if (accept && !cp_fft_marker) window_peak <= cp_fft_peak;
  end

  wire [16:0] sample_i_size = magnitude(cp_fft_data[15:0]);
  wire [16:0] sample_q_size = magnitude(cp_fft_data[31:16]);

  first_sample_within_peak :
  assert property (@(posedge clk) disable iff (off)
      accept && !cp_fft_marker |->
      sample_i_size <= {1'b0, cp_fft_peak} && sample_q_size <= {1'b0, cp_fft_peak});

  sample_within_peak :
  assert property (@(posedge clk) disable iff (off)
      samples_left != 0 |->
      sample_i_size <= {1'b0, window_peak} && sample_q_size <= {1'b0, window_peak});

  marker_single_beat :
  assert property (@(posedge clk) disable iff (off)
      cp_fft_valid && cp_fft_marker |-> cp_fft_sof && cp_fft_eof);

  // --------------------------------------------------------------------------
  // Link stability
  // --------------------------------------------------------------------------
  offer_stable :
  assert property (@(posedge clk) disable iff (off)
      cp_fft_valid && cp_fft_sof && !fft_cp_ready |=>
      cp_fft_valid && cp_fft_sof && $stable(
      cp_fft_marker
  ) && $stable(
      cp_fft_ant
  ) && $stable(
      cp_fft_desc
  ) && $stable(
      cp_fft_peak
  ) && $stable(
      cp_fft_data
  ));

  no_ready_in_reset :
  assert property (@(posedge clk) armed && !rst_n |-> !fft_cp_ready);

  output_stable :
  assert property (@(posedge clk) disable iff (off)
      fft_map_valid && !map_fft_done |=>
      fft_map_valid && $stable(
      fft_map_half
  ) && $stable(
      fft_map_ant
  ) && $stable(
      fft_map_desc
  ) && $stable(
      fft_map_marker
  ) && $stable(
      fft_map_exp
  ));

  done_while_valid :
  assert property (@(posedge clk) disable iff (off) map_fft_done |-> fft_map_valid);

  // --------------------------------------------------------------------------
  // Ping-pong ownership
  // --------------------------------------------------------------------------
  map_reads_own_half :
  assert property (@(posedge clk) disable iff (off)
      map_fft_rd_en |-> fft_map_valid && !fft_map_marker && map_fft_rd_half == fft_map_half);

  owned_half_of_presented_frame :
  assert property (@(posedge clk) disable iff (off)
      map_owned == ({2{fft_map_valid && !fft_map_marker}} & {fft_map_half, !fft_map_half}));

  // Writer of each half since its last return
  wire       returned = map_fft_done && fft_map_valid && !fft_map_marker;
  reg  [1:0] writer_known;
  reg  [1:0] writer_slot                                                 [0:1];

  genvar half;
  generate
    for (half = 0; half < 2; half = half + 1) begin : g_half
      always @(posedge clk) begin
        if (!rst_n || (returned && fft_map_half == half)) writer_known[half] <= 1'b0;
        else if (ram_write[half]) begin
          writer_known[half] <= 1'b1;
          writer_slot[half]  <= write_slot;
        end
      end

      one_writer_between_returns :
      assert property (@(posedge clk) disable iff (off)
          writer_known[half] && ram_write[half] |-> write_slot == writer_slot[half]);

      written_half_is_claimed :
      assert property (@(posedge clk) disable iff (off)
          ram_write[half] |-> claimed[half] || reclaimed[half]);

      fft_never_writes_map_half :
      assert property (@(posedge clk) disable iff (off) ram_write[half] |-> !map_owned[half]);

      map_never_reads_fft_half :
      assert property (@(posedge clk) disable iff (off) ram_read[half] |-> map_owned[half]);

      map_half_is_claimed :
      assert property (@(posedge clk) disable iff (off) map_owned[half] |-> claimed[half]);

      owned_until_done :
      assert property (@(posedge clk) disable iff (off)
          map_owned[half] && !map_fft_done |=> map_owned[half]);
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Progress of a returned half
  // --------------------------------------------------------------------------
  // The cycle after mrx_map returns a frame, the FFT may write its half again
  // and no write to it is held back.
  reg slot_half[0:3];

  always @(posedge clk) begin
    if (accept && !cp_fft_marker) slot_half[alloc_slot] <= alloc_half;
  end

  generate
    for (half = 0; half < 2; half = half + 1) begin : g_return
      half_back_after_return :
      assert property (@(posedge clk) disable iff (off)
          returned && fft_map_half == half |=>
          !(write_blocked && slot_half[write_slot] == half));
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Events
  // --------------------------------------------------------------------------
  only_clip_event :
  assert property (@(posedge clk) armed |-> (events & ~(32'd1 << EVENT_CLIP)) == 32'd0);

endmodule

bind mrx_fft mrx_fft_checker #(
    .FFT_LOG2_MAX(FFT_LOG2_MAX)
) u_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .cp_fft_valid   (cp_fft_valid),
    .fft_cp_ready   (fft_cp_ready),
    .cp_fft_sof     (cp_fft_sof),
    .cp_fft_eof     (cp_fft_eof),
    .cp_fft_marker  (cp_fft_marker),
    .cp_fft_ant     (cp_fft_ant),
    .cp_fft_desc    (cp_fft_desc),
    .cp_fft_peak    (cp_fft_peak),
    .cp_fft_data    (cp_fft_data),
    .fft_map_valid  (fft_map_valid),
    .fft_map_half   (fft_map_half),
    .fft_map_ant    (fft_map_ant),
    .fft_map_desc   (fft_map_desc),
    .fft_map_marker (fft_map_marker),
    .fft_map_exp    (fft_map_exp),
    .map_fft_done   (map_fft_done),
    .map_fft_rd_en  (map_fft_rd_en),
    .map_fft_rd_half(map_fft_rd_half),
    .events         (events),
    .ram_write      (ram_write),
    .ram_read       (ram_read),
    .map_owned      (map_owned),
    .claimed        (claimed),
    .reclaimed      (reclaimed),
    .write_slot     (write_slot),
    .alloc_slot     (alloc_slot),
    .alloc_half     (alloc_half),
    .write_blocked  (write_blocked)
);
