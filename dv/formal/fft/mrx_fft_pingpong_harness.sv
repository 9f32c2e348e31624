// ============================================================================
// mrx_fft_pingpong_harness.sv : ownership proof harness of the ping-pong buffer
// ============================================================================

module mrx_fft_pingpong_harness #(
    parameter integer ADDR_W = 2,
    parameter integer DATA_W = 2,
    parameter integer SLOT_W = 2
) (
    input wire              clk,
    input wire              rst_n,
    input wire              alloc_valid,
    input wire              alloc_marker,
    input wire              early_allowed,
    input wire              early_half,
    input wire              write_valid,
    input wire              write_last,
    input wire [SLOT_W-1:0] write_slot,
    input wire [ADDR_W-1:0] write_addr,
    input wire [DATA_W-1:0] write_data,
    input wire              map_done,
    input wire              map_rd_en,
    input wire              map_rd_half,
    input wire [ADDR_W-1:0] map_rd_addr
);

  localparam integer DEPTH = 1 << SLOT_W;

  wire [SLOT_W-1:0] alloc_slot;
  wire              can_alloc_frame;
  wire              can_alloc_marker;
  wire              head_valid;
  wire              head_marker;
  wire              head_half;
  wire [SLOT_W-1:0] head_slot;
  wire [       1:0] ram_enable;
  wire [       1:0] ram_write;
  wire [       1:0] ram_read;
  wire [ADDR_W-1:0] ram_addr0;
  wire [ADDR_W-1:0] ram_addr1;
  wire [DATA_W-1:0] ram_wdata;
  wire [       1:0] map_owned;
  wire [       1:0] claimed;
  wire [       1:0] reclaimed;
  wire              alloc_half;
  wire [  SLOT_W:0] level;
  wire              frame_done;
  wire              write_blocked;

  mrx_fft_pingpong #(
      .ADDR_W(ADDR_W),
      .DATA_W(DATA_W),
      .SLOT_W(SLOT_W)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .alloc_valid     (alloc_valid),
      .alloc_marker    (alloc_marker),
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
      .map_done        (map_done),
      .map_rd_en       (map_rd_en),
      .map_rd_half     (map_rd_half),
      .map_rd_addr     (map_rd_addr),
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
  // Reset in the first cycle
  // --------------------------------------------------------------------------
  reg started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // --------------------------------------------------------------------------
  // History
  // --------------------------------------------------------------------------
  reg              past_checked = 1'b0;
  reg              past_head_valid;
  reg              past_head_marker;
  reg              past_head_half;
  reg [SLOT_W-1:0] past_head_slot;
  reg              past_done;
  reg [       1:0] past_map_owned;

  always @(posedge clk) begin
    past_checked     <= started && rst_n;
    past_head_valid  <= head_valid;
    past_head_marker <= head_marker;
    past_head_half   <= head_half;
    past_head_slot   <= head_slot;
    past_done        <= map_done;
    past_map_owned   <= map_owned;
  end

  // --------------------------------------------------------------------------
  // Exclusive ownership
  // --------------------------------------------------------------------------
  always @(*) begin
    if (started && rst_n) begin
      assert (!(ram_write[0] && map_owned[0]));
      assert (!(ram_write[1] && map_owned[1]));
      assert (!ram_read[0] || map_owned[0]);
      assert (!ram_read[1] || map_owned[1]);
      assert (!(map_owned[0] && map_owned[1]));
      assert (!map_owned[0] || claimed[0]);
      assert (!map_owned[1] || claimed[1]);
      assert (level <= DEPTH);
    end
  end

  // Between two returns of a half, only one frame writes it
  reg  [       1:0] writer_known = 2'b00;
  reg  [SLOT_W-1:0] writer_slot                                       [0:1];
  wire              returned = map_done && head_valid && !head_marker;
  wire [       1:0] open_claim = claimed | reclaimed;

  genvar half;
  generate
    for (half = 0; half < 2; half = half + 1) begin : g_writer
      always @(posedge clk) begin
        if (!rst_n || (returned && head_half == half)) writer_known[half] <= 1'b0;
        else if (ram_write[half]) begin
          writer_known[half] <= 1'b1;
          writer_slot[half]  <= write_slot;
        end
      end

      always @(*) begin
        if (started && rst_n && writer_known[half] && ram_write[half])
          assert (write_slot == writer_slot[half]);
        if (started && rst_n && ram_write[half]) assert (open_claim[half]);
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Progress of a returned half
  // --------------------------------------------------------------------------
  // In the cycle after mrx_map returns a frame, no write to its half is held
  // back, whichever frame holds the half next.
  wire push = alloc_valid && (alloc_marker ? can_alloc_marker : can_alloc_frame);
  reg  slot_half                                                                 [0:DEPTH-1];
  reg  past_returned;
  reg  past_return_half;

  always @(posedge clk) begin
    if (push) slot_half[alloc_slot] <= alloc_half;
    past_returned    <= returned;
    past_return_half <= head_half;
  end

  always @(*) begin
    if (past_checked && rst_n && past_returned)
      assert (!(write_blocked && slot_half[write_slot] == past_return_half));
  end

  // A presented entry stays presented, unchanged, until it is returned
  always @(*) begin
    if (past_checked && rst_n && past_head_valid && !past_done) begin
      assert (head_valid);
      assert (head_half == past_head_half);
      assert (head_slot == past_head_slot);
      assert (head_marker == past_head_marker);
    end
    if (past_checked && rst_n && !past_done) begin
      assert (!past_map_owned[0] || map_owned[0]);
      assert (!past_map_owned[1] || map_owned[1]);
    end
  end

endmodule
