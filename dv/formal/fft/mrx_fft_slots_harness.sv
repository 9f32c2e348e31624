// ============================================================================
// mrx_fft_slots_harness.sv : ownership proof harness of the FFT output slots
// ============================================================================

module mrx_fft_slots_harness #(
    parameter integer ADDR_W = 2,
    parameter integer DATA_W = 1,
    parameter integer TAG_W  = 2,
    parameter integer FIRST  = 6
) (
    input wire              clk,
    input wire              rst_n,
    input wire              offer_valid,
    input wire              offer_marker,
    input wire              offer_clear,
    input wire [ TAG_W-1:0] offer_tag,
    input wire              map_take,
    input wire              map_done,
    input wire [  ADDR_W:0] map_left,
    input wire              map_rd_en,
    input wire [       1:0] map_rd_slot,
    input wire [ADDR_W-1:0] map_rd_addr
);

  localparam integer FRAME = 1 << ADDR_W;
  localparam integer FIRST_W = 5;
  localparam [FIRST_W-1:0] FIRST_WRITE = FIRST;
  localparam [1:0] LAST_SLOT = 2'd2;

  function [1:0] next_slot;
    input [1:0] slot;
    begin
      next_slot = (slot == LAST_SLOT) ? 2'd0 : slot + 2'd1;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Reset in the first cycle
  // --------------------------------------------------------------------------
  reg started = 1'b0;
  reg checked = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
    checked <= started && rst_n;
  end

  always @(*) begin
    if (!started) assume (!rst_n);
  end

  wire live = started && rst_n;

  // --------------------------------------------------------------------------
  // Design
  // --------------------------------------------------------------------------
  wire              ready;
  wire              accept;
  wire [       1:0] accept_entry;
  wire              head_valid;
  wire              head_marker;
  wire [       1:0] head_entry;
  wire [       1:0] head_slot;
  wire [ TAG_W-1:0] head_tag;
  wire [DATA_W-1:0] map_rd_data;
  wire [       2:0] claimed;
  wire [       2:0] map_owned;
  wire [       1:0] claim_slot;
  wire [       1:0] release_slot;
  wire [       2:0] level;
  wire              frame_done;
  wire              slot_wait;
  wire [       2:0] ram_enable;
  wire [       2:0] ram_write;
  reg               in_frame;
  reg               write_valid;
  reg               write_last;
  reg  [       1:0] write_entry;
  reg  [ADDR_W-1:0] write_addr;
  reg  [       1:0] write_spec_slot;

  mrx_fft_slots #(
      .ADDR_W (ADDR_W),
      .DATA_W (DATA_W),
      .TAG_W  (TAG_W),
      .FIRST_W(FIRST_W),
      .MARGIN (4)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .offer_valid      (offer_valid),
      .offer_marker     (offer_marker),
      .offer_ok         (!in_frame && (offer_marker || offer_clear)),
      .offer_first_write(FIRST_WRITE),
      .offer_tag        (offer_tag),
      .ready            (ready),
      .accept           (accept),
      .accept_entry     (accept_entry),
      .write_valid      (write_valid),
      .write_last       (write_last),
      .write_entry      (write_entry),
      .write_addr       (write_addr),
      .write_data       ({DATA_W{1'b0}}),
      .head_valid       (head_valid),
      .head_marker      (head_marker),
      .head_entry       (head_entry),
      .head_slot        (head_slot),
      .head_tag         (head_tag),
      .map_take         (map_take),
      .map_done         (map_done),
      .map_left         (map_left),
      .map_rd_en        (map_rd_en),
      .map_rd_slot      (map_rd_slot),
      .map_rd_addr      (map_rd_addr),
      .map_rd_data      (map_rd_data),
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

  // --------------------------------------------------------------------------
  // Reference counts
  // --------------------------------------------------------------------------
  // Frames claim the slots in turn from reset, and mrx_map takes and releases
  // them in order, so plain counts give every reference slot.
  wire accept_frame = accept && !offer_marker;
  wire take = map_take && head_valid;
  wire take_frame = take && !head_marker;

  reg [TAG_W-1:0] admitted_tag;
  reg [TAG_W-1:0] taken_tag;
  reg [      1:0] next_claim;
  reg [      1:0] next_take;
  reg [      1:0] next_release;
  reg [      1:0] held;
  reg [      2:0] fft_claim;

  always @(posedge clk) begin
    if (!rst_n) begin
      admitted_tag <= {TAG_W{1'b0}};
      taken_tag    <= {TAG_W{1'b0}};
      next_claim   <= 2'd0;
      next_take    <= 2'd0;
      next_release <= 2'd0;
      held         <= 2'd0;
      fft_claim    <= 3'b000;
    end else begin
      if (accept) admitted_tag <= admitted_tag + 1'b1;
      if (take) taken_tag <= taken_tag + 1'b1;
      if (accept_frame) next_claim <= next_slot(next_claim);
      if (take_frame) next_take <= next_slot(next_take);
      if (map_done) next_release <= next_slot(next_release);
      held <= held + {1'b0, take_frame} - {1'b0, map_done};
      if (accept_frame) fft_claim[next_claim] <= 1'b1;
      if (take_frame) fft_claim[next_take] <= 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // Window input and pipeline
  // --------------------------------------------------------------------------
  // A window is input for FRAME cycles from its sof beat, and its bins are
  // written on FRAME consecutive cycles from FIRST cycles after that beat.
  reg [ADDR_W-1:0] input_count;
  reg [ FIRST-1:0] delay_valid;
  reg [       1:0] delay_entry [0:FIRST-1];
  reg [       1:0] delay_slot  [0:FIRST-1];
  reg [ADDR_W-1:0] burst_count;
  integer stage;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_frame    <= 1'b0;
      input_count <= {ADDR_W{1'b0}};
      delay_valid <= {FIRST{1'b0}};
      write_valid <= 1'b0;
      write_last  <= 1'b0;
      burst_count <= {ADDR_W{1'b0}};
    end else begin
      if (accept_frame) begin
        in_frame    <= 1'b1;
        input_count <= {ADDR_W{1'b0}};
      end else if (in_frame) begin
        input_count <= input_count + 1'b1;
        if (input_count == FRAME - 2) in_frame <= 1'b0;
      end

      delay_valid <= {delay_valid[FIRST-2:0], accept_frame};

      if (delay_valid[FIRST-2]) begin
        write_valid <= 1'b1;
        write_last  <= 1'b0;
        burst_count <= {ADDR_W{1'b0}};
      end else if (write_valid && !write_last) begin
        burst_count <= burst_count + 1'b1;
        write_last  <= (burst_count == FRAME - 2);
      end else begin
        write_valid <= 1'b0;
        write_last  <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    delay_entry[0] <= accept_entry;
    delay_slot[0]  <= next_claim;
    for (stage = 1; stage < FIRST; stage = stage + 1) begin
      delay_entry[stage] <= delay_entry[stage-1];
      delay_slot[stage]  <= delay_slot[stage-1];
    end
    if (delay_valid[FIRST-2]) begin
      write_entry     <= delay_entry[FIRST-2];
      write_spec_slot <= delay_slot[FIRST-2];
    end
  end

  always @(*) begin
    write_addr = burst_count;
  end

  // --------------------------------------------------------------------------
  // Environment
  // --------------------------------------------------------------------------
  reg             past_offer;
  reg             past_accept;
  reg             past_marker;
  reg             past_clear;
  reg [TAG_W-1:0] past_tag;
  reg [ ADDR_W:0] past_left;

  always @(posedge clk) begin
    past_offer  <= offer_valid;
    past_accept <= accept;
    past_marker <= offer_marker;
    past_clear  <= offer_clear;
    past_tag    <= offer_tag;
    past_left   <= map_left;
  end

  always @(*) begin
    if (live) begin
      // A sof beat is held until it is accepted, and the bypass rule only clears
      assume (!offer_valid || !in_frame);
      assume (!offer_valid || offer_tag == admitted_tag);
      if (checked && past_offer && !past_accept) begin
        assume (offer_valid && offer_marker == past_marker && offer_tag == past_tag);
        assume (!past_clear || offer_clear);
      end

      // mrx_map releases only what it holds. While map_fft_left is set it reads
      // its oldest slot on every cycle and releases it with the last read.
      assume (!map_done || held != 2'd0);
      if (map_left != 0) begin
        assume (held != 2'd0);
        assume (map_rd_en && map_rd_slot == next_release);
      end
      assume ((map_left == 1) == (map_done && map_left != 0));
      assume (!map_done || map_left <= 1);
      if (checked && past_left > 1) assume (map_left == past_left - 1'b1);
    end
  end

  // --------------------------------------------------------------------------
  // Ownership at the RAM pins
  // --------------------------------------------------------------------------
  // --------------------------------------------------------------------------
  // Invariants
  // --------------------------------------------------------------------------
  // Each proof target includes these, so that it is inductive: the pointers,
  // owner masks and queue entries of the design agree with the reference
  // counts, and every window in the pipeline is a queued frame entry that is
  // not yet complete.
  wire [2:0] one_owned = 3'b001 << next_release;
  wire [2:0] two_owned = one_owned | (3'b001 << next_slot(next_release));
  wire [2:0] owned_reference = (held == 2'd0) ? 3'b000 : (held == 2'd1) ? one_owned :
                               (held == 2'd2) ? two_owned : 3'b111;

  // Queue against the reference counts
  reg       queue_ok;
  reg [1:0] expect_slot;
  reg [2:0] frames_queued;
  reg [2:0] markers_queued;
  reg [2:0] claim_reference;
  reg [1:0] take_reference;
  integer   position;

  always @(*) begin
    queue_ok = (dut.level <= 3'd4) && (dut.level[1:0] == dut.tail_reg - dut.head_reg) &&
               (admitted_tag == taken_tag + dut.level[TAG_W-1:0]);
    expect_slot = next_take;
    frames_queued = 3'd0;
    markers_queued = 3'd0;
    claim_reference = 3'b000;
    take_reference = next_release;
    for (position = 0; position < 3; position = position + 1) begin
      if (position < held) take_reference = next_slot(take_reference);
    end
    for (position = 0; position < 4; position = position + 1) begin
      if (position < dut.level) begin
        if (!dut.entry_valid[dut.head_reg + position[1:0]]) queue_ok = 1'b0;
        if (dut.entry_tag[dut.head_reg + position[1:0]] != taken_tag + position[TAG_W-1:0])
          queue_ok = 1'b0;
        if (dut.entry_marker[dut.head_reg + position[1:0]]) begin
          if (!dut.entry_complete[dut.head_reg + position[1:0]]) queue_ok = 1'b0;
          markers_queued = markers_queued + 3'd1;
        end else begin
          if (dut.entry_slot[dut.head_reg + position[1:0]] != expect_slot) queue_ok = 1'b0;
          claim_reference = claim_reference | (3'b001 << expect_slot);
          expect_slot = next_slot(expect_slot);
          frames_queued = frames_queued + 3'd1;
        end
      end else begin
        if (dut.entry_valid[dut.head_reg + position[1:0]]) queue_ok = 1'b0;
      end
    end
    if (expect_slot != next_claim) queue_ok = 1'b0;
    if ((markers_queued != 3'd0) != dut.marker_queued) queue_ok = 1'b0;
    if (markers_queued > 3'd1) queue_ok = 1'b0;
    if (frames_queued + {1'b0, held} > 3'd3) queue_ok = 1'b0;
    if (claim_reference != fft_claim) queue_ok = 1'b0;
    if (next_claim == 2'd3 || next_take == 2'd3 || next_release == 2'd3) queue_ok = 1'b0;
    if (take_reference != next_take) queue_ok = 1'b0;
  end

  // Window pipeline against the queue
  reg       pipe_ok;
  reg       in_flight;
  reg [1:0] entry;
  integer   i;
  integer   j;

  always @(*) begin
    pipe_ok = (in_frame == (delay_valid[FRAME-2:0] != 0)) &&
              (!in_frame || input_count <= FRAME - 2);
    if (in_frame && !delay_valid[input_count]) pipe_ok = 1'b0;
    if (delay_valid[FIRST-1] != (write_valid && burst_count == 0)) pipe_ok = 1'b0;
    if (write_valid && write_last != (burst_count == FRAME - 1)) pipe_ok = 1'b0;
    if (!write_valid && write_last) pipe_ok = 1'b0;
    for (i = 0; i < FIRST - 1; i = i + 1) begin
      if (delay_valid[i]) begin
        if (write_valid && i > burst_count + 1) pipe_ok = 1'b0;
        for (j = i + 1; j < FIRST - 1; j = j + 1) begin
          if (delay_valid[j] && j - i < FRAME) pipe_ok = 1'b0;
          if (delay_valid[j] && delay_entry[j] == delay_entry[i]) pipe_ok = 1'b0;
        end
        if (write_valid && write_entry == delay_entry[i]) pipe_ok = 1'b0;
        if (!dut.entry_valid[delay_entry[i]] || dut.entry_marker[delay_entry[i]] ||
            dut.entry_complete[delay_entry[i]] ||
            dut.entry_slot[delay_entry[i]] != delay_slot[i])
          pipe_ok = 1'b0;
      end
    end
    if (write_valid) begin
      if (!dut.entry_valid[write_entry] || dut.entry_marker[write_entry] ||
          dut.entry_complete[write_entry] || dut.entry_slot[write_entry] != write_spec_slot)
        pipe_ok = 1'b0;
    end
    for (i = 0; i < 4; i = i + 1) begin
      entry = i[1:0];
      in_flight = write_valid && write_entry == entry;
      for (j = 0; j < FIRST - 1; j = j + 1) begin
        if (delay_valid[j] && delay_entry[j] == entry) in_flight = 1'b1;
      end
      if (dut.entry_valid[entry] && !dut.entry_complete[entry] && !in_flight) pipe_ok = 1'b0;
    end
  end

  // The registered head flag equals the decode of the head entry
  wire       head_flag_ok = head_valid == (dut.entry_valid[dut.head_reg] &&
                                           dut.entry_complete[dut.head_reg]);

  wire       state_ok = (claim_slot == next_claim) && (release_slot == next_release) &&
                        (claimed == fft_claim) && (map_owned == owned_reference) &&
                        (!head_valid || head_marker || head_slot == next_take) && queue_ok &&
                        pipe_ok && head_flag_ok;

`ifdef CHECK_OWNERSHIP
  // The three properties of each slot are one target with the invariant that
  // a window in flight keeps its slot claimed, not owned by mrx_map and not
  // presented.
  reg     pins_ok;
  reg     flight_ok;
  integer index;

  always @(*) begin
    pins_ok = 1'b1;
    for (index = 0; index < 3; index = index + 1) begin
      if (ram_write[index] && map_owned[index]) pins_ok = 1'b0;
      if (ram_enable[index] && !ram_write[index] && !map_owned[index]) pins_ok = 1'b0;
      if (ram_write[index] != (write_valid && write_spec_slot == index[1:0])) pins_ok = 1'b0;
    end

    flight_ok = 1'b1;
    for (index = 0; index < FIRST; index = index + 1) begin
      if (delay_valid[index]) begin
        if (!fft_claim[delay_slot[index]] || map_owned[delay_slot[index]]) flight_ok = 1'b0;
        if (head_valid && !head_marker && head_slot == delay_slot[index]) flight_ok = 1'b0;
      end
    end
    if (write_valid) begin
      if (!fft_claim[write_spec_slot] || map_owned[write_spec_slot]) flight_ok = 1'b0;
      if (head_valid && !head_marker && head_slot == write_spec_slot) flight_ok = 1'b0;
    end
  end

  always @(*) begin
    if (live) assert (pins_ok && state_ok && flight_ok);
  end
`endif

  // --------------------------------------------------------------------------
  // Order
  // --------------------------------------------------------------------------
  // Entries are taken in admission order, each exactly once, and mrx_map owns
  // exactly the slots it has taken and not released.

`ifdef CHECK_ORDER
  always @(*) begin
    if (live) assert (state_ok && (!take || head_tag == taken_tag));
  end
`endif

  // --------------------------------------------------------------------------
  // Admission bound
  // --------------------------------------------------------------------------
  // A window whose slot is released while it waits is accepted within two cycles
  reg  [1:0] wait_age;
  wire       release_for_offer = offer_valid && !offer_marker && offer_clear && !in_frame &&
                                 !fft_claim[next_claim] && map_done && next_release == next_claim;

  always @(posedge clk) begin
    if (!rst_n || accept) wait_age <= 2'd0;
    else if (release_for_offer) wait_age <= 2'd1;
    else if (wait_age != 2'd0) wait_age <= wait_age + 2'd1;
  end

`ifdef CHECK_BOUND
  always @(*) begin
    if (live) assert (state_ok && wait_age != 2'd3 && (wait_age != 2'd2 || accept));
  end
`endif

`ifdef DEPTH_COVER
  // --------------------------------------------------------------------------
  // Slot reuse
  // --------------------------------------------------------------------------
  // The fourth frame writes its last bin into a slot used once already, and a
  // frame is admitted into a slot that mrx_map still reads
  reg [2:0] frames_written;

  always @(posedge clk) begin
    if (!rst_n) frames_written <= 3'd0;
    else if (write_valid && write_last && frames_written != 3'd7)
      frames_written <= frames_written + 3'd1;
  end

  always @(posedge clk) begin
    if (live) begin
      cover (frames_written == 3'd3 && write_valid && write_last);
      cover (accept_frame && map_owned[next_claim]);
    end
  end
`endif

endmodule
