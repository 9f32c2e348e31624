// ============================================================================
// mrx_fft_checker.sv : bound assertions of the FFT unit
// ============================================================================

module mrx_fft_checker #(
    parameter integer FFT_LOG2_MAX = 12
) (
    input wire                    clk,
    input wire                    rst_n,
    input wire                    cp_fft_valid,
    input wire                    fft_cp_ready,
    input wire                    cp_fft_sof,
    input wire                    cp_fft_eof,
    input wire                    cp_fft_marker,
    input wire [             1:0] cp_fft_ant,
    input wire [           175:0] cp_fft_desc,
    input wire [            15:0] cp_fft_peak,
    input wire [            31:0] cp_fft_data,
    input wire                    fft_map_valid,
    input wire                    map_fft_ready,
    input wire [             1:0] fft_map_slot,
    input wire [             1:0] fft_map_ant,
    input wire [           175:0] fft_map_desc,
    input wire                    fft_map_marker,
    input wire [             4:0] fft_map_exp,
    input wire                    map_fft_done,
    input wire [  FFT_LOG2_MAX:0] map_fft_left,
    input wire                    map_fft_rd_en,
    input wire [             1:0] map_fft_rd_slot,
    input wire [            31:0] events,
    input wire                    offer_ok,
    input wire                    admissible,
    input wire [             1:0] accept_entry,
    input wire [             2:0] claimed,
    input wire [             2:0] map_owned,
    input wire [             1:0] claim_slot,
    input wire [             1:0] release_slot,
    input wire                    write_valid,
    input wire                    write_last,
    input wire [             1:0] write_entry,
    input wire [             1:0] head_entry,
    input wire                    head_decode,
    input wire [             2:0] ram_enable,
    input wire [             2:0] ram_write
);

  localparam integer LOG2_MIN = 7;
  localparam integer EVENT_CLIP = 13;

  // Inputs are random before the first reset, so checking starts with it
  reg  armed = 1'b0;
  wire off = !rst_n || !armed;

  always @(posedge clk) begin
    if (!rst_n) armed <= 1'b1;
  end

  // The registered head flag equals the decode of the head entry
  head_flag_registered :
  assert property (@(posedge clk) disable iff (off) fft_map_valid == head_decode);

  // --------------------------------------------------------------------------
  // Window length
  // --------------------------------------------------------------------------
  wire                  offer = cp_fft_valid && cp_fft_sof;
  wire                  accept = offer && fft_cp_ready;
  wire                  accept_frame = accept && !cp_fft_marker;
  wire [           3:0] offered_log2 = cp_fft_desc[20:17];
  reg  [FFT_LOG2_MAX:0] samples_left;

  always @(posedge clk) begin
    if (!rst_n) samples_left <= '0;
    else if (accept_frame) samples_left <= (1 << offered_log2) - 1;
    else if (samples_left != 0 && cp_fft_valid) samples_left <= samples_left - 1'b1;
  end

  window_size_in_range :
  assert property (@(posedge clk) disable iff (off)
      accept_frame |-> offered_log2 >= LOG2_MIN && offered_log2 <= FFT_LOG2_MAX);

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
    if (accept_frame) window_peak <= cp_fft_peak;
  end

  wire [16:0] sample_i_size = magnitude(cp_fft_data[15:0]);
  wire [16:0] sample_q_size = magnitude(cp_fft_data[31:16]);

  first_sample_within_peak :
  assert property (@(posedge clk) disable iff (off)
      accept_frame |->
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
      offer && !fft_cp_ready |=>
      offer && $stable(cp_fft_marker) && $stable(cp_fft_ant) && $stable(cp_fft_desc) &&
      $stable(cp_fft_peak) && $stable(cp_fft_data));

  no_ready_in_reset :
  assert property (@(posedge clk) armed && !rst_n |-> !fft_cp_ready);

  output_stable :
  assert property (@(posedge clk) disable iff (off)
      fft_map_valid && !map_fft_ready |=>
      fft_map_valid && $stable(fft_map_slot) && $stable(fft_map_ant) && $stable(fft_map_desc) &&
      $stable(fft_map_marker) && $stable(fft_map_exp));

  // --------------------------------------------------------------------------
  // Read contract of mrx_map
  // --------------------------------------------------------------------------
  // While map_fft_left is not zero the slot read now is read on every cycle
  // up to its release, which comes with the last read.
  left_reads_every_cycle :
  assert property (@(posedge clk) disable iff (off)
      map_fft_left != 0 |-> map_fft_rd_en && map_fft_rd_slot == release_slot);

  left_counts_down :
  assert property (@(posedge clk) disable iff (off)
      map_fft_left > 1 |=> map_fft_left == $past(map_fft_left) - 1'b1);

  left_one_releases :
  assert property (@(posedge clk) disable iff (off) map_fft_left == 1 |-> map_fft_done);

  done_releases_held_slot :
  assert property (@(posedge clk) disable iff (off) map_fft_done |-> map_owned[release_slot]);

  // --------------------------------------------------------------------------
  // Admission rule
  // --------------------------------------------------------------------------
  ready_follows_rule :
  assert property (@(posedge clk) disable iff (off)
      fft_cp_ready == ($past(rst_n) && $past(offer && !accept && offer_ok && admissible)));

  frame_slot_released :
  assert property (@(posedge clk) disable iff (off)
      accept_frame |-> !claimed[claim_slot] &&
      (!map_owned[claim_slot] || (release_slot == claim_slot && map_fft_left != 0)));

  // A waiting window is accepted within two cycles of the release of its slot
  admitted_within_bound :
  assert property (@(posedge clk) disable iff (off)
      offer && offer_ok && !cp_fft_marker && !claimed[claim_slot] && map_fft_done &&
      release_slot == claim_slot |-> ##[0:2] accept);

  // --------------------------------------------------------------------------
  // Ownership at the macro pins
  // --------------------------------------------------------------------------
  reg [1:0] entry_slot[0:3];
  reg [7:0] entry_order[0:3];
  reg [7:0] admitted_count;
  reg [7:0] taken_count;

  always @(posedge clk) begin
    if (!rst_n) begin
      admitted_count <= 8'd0;
      taken_count    <= 8'd0;
    end else begin
      if (accept_frame) admitted_count <= admitted_count + 8'd1;
      if (fft_map_valid && map_fft_ready && !fft_map_marker) taken_count <= taken_count + 8'd1;
    end
    if (accept_frame) begin
      entry_slot[accept_entry]  <= claim_slot;
      entry_order[accept_entry] <= admitted_count;
    end
  end

  // Frames are taken by mrx_map exactly once each, in admission order
  taken_in_admission_order :
  assert property (@(posedge clk) disable iff (off)
      fft_map_valid && map_fft_ready && !fft_map_marker |->
      entry_order[head_entry] == taken_count && fft_map_slot == entry_slot[head_entry]);

  genvar slot;
  generate
    for (slot = 0; slot < 3; slot = slot + 1) begin : g_slot
      fft_never_writes_map_slot :
      assert property (@(posedge clk) disable iff (off)
          ram_write[slot] |-> !map_owned[slot] && claimed[slot]);

      map_never_reads_fft_slot :
      assert property (@(posedge clk) disable iff (off)
          ram_enable[slot] && !ram_write[slot] |-> map_owned[slot]);

      write_lands_in_claimed_slot :
      assert property (@(posedge clk) disable iff (off)
          ram_write[slot] == (write_valid && entry_slot[write_entry] == slot));

      map_reads_own_slot :
      assert property (@(posedge clk) disable iff (off)
          map_fft_rd_en && map_fft_rd_slot == slot |-> map_owned[slot]);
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
    .map_fft_ready  (map_fft_ready),
    .fft_map_slot   (fft_map_slot),
    .fft_map_ant    (fft_map_ant),
    .fft_map_desc   (fft_map_desc),
    .fft_map_marker (fft_map_marker),
    .fft_map_exp    (fft_map_exp),
    .map_fft_done   (map_fft_done),
    .map_fft_left   (map_fft_left),
    .map_fft_rd_en  (map_fft_rd_en),
    .map_fft_rd_slot(map_fft_rd_slot),
    .events         (events),
    .offer_ok       (offer_ok),
    .admissible     (u_slots.admissible),
    .accept_entry   (accept_entry),
    .claimed        (claimed),
    .map_owned      (map_owned),
    .claim_slot     (claim_slot),
    .release_slot   (release_slot),
    .write_valid    (write_valid),
    .write_last     (write_last),
    .write_entry    (write_entry),
    .head_entry     (head_entry),
    .head_decode    (u_slots.entry_valid[head_entry] && u_slots.entry_complete[head_entry]),
    .ram_enable     (ram_enable),
    .ram_write      (ram_write)
);

// ============================================================================
// Clock gate
// ============================================================================
// Runs on the free clock, so a closed gate cannot hide the cycle it checks
module mrx_fft_gate_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       gate_enable,
    input logic       gate_busy,
    input logic       fft_map_valid,
    input logic       map_fft_ready,
    input logic       map_fft_done,
    input logic [2:0] ram_enable,
    input logic [2:0] ram_write,
    input logic       sample_valid,
    input logic       stage1_valid_reg,
    input logic       stage2_valid_reg,
    input logic       write_valid,
    input logic       frame_end
);

  logic reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  gate_covers_busy :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) gate_busy |-> gate_enable);

  // A take by mrx_map changes the output queue in the cycle its ready rises
  gate_covers_take :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      fft_map_valid && map_fft_ready |-> gate_enable);

  // Every event that changes the unit's state is clocked
  gate_covers_state_change :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      map_fft_done || (|ram_enable) || sample_valid || stage1_valid_reg || stage2_valid_reg ||
      write_valid || frame_end |-> gate_enable);

  // A read of a slot returns its data over the next two edges
  gate_covers_read_return :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      |(ram_enable & ~ram_write) |=> gate_enable ##1 gate_enable);

endmodule

bind mrx_fft mrx_fft_gate_checker u_gate_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .gate_enable     (gate_enable),
    .gate_busy       (gate_busy),
    .fft_map_valid   (fft_map_valid),
    .map_fft_ready   (map_fft_ready),
    .map_fft_done    (map_fft_done),
    .ram_enable      (ram_enable),
    .ram_write       (ram_write),
    .sample_valid    (sample_valid),
    .stage1_valid_reg(stage1_valid_reg),
    .stage2_valid_reg(stage2_valid_reg),
    .write_valid     (write_valid),
    .frame_end       (frame_end)
);
