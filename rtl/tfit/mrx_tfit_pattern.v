// ============================================================================
// mrx_tfit_pattern.v : pattern and allocation snoop, stream list
// ============================================================================

`include "mrx_defs.vh"

module mrx_tfit_pattern #(
    parameter integer FFT_LOG2_MAX = 12
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    tbl_req_valid,
    input  wire                    tbl_req_write,
    input  wire                    tbl_req_bank,
    input  wire [             5:0] tbl_req_id,
    input  wire [            13:0] tbl_req_addr,
    input  wire [             1:0] tbl_req_wdata,
    // stream list of one bank, positions below the cluster size only
    input  wire                    bank,
    input  wire [             5:0] cluster_size,
    output reg  [             3:0] stream_count,
    output reg  [             7:0] stream_layer1,
    output reg  [            31:0] stream_rows,
    output reg  [            11:0] row_count,
    output reg  [            47:0] row_stream,
    // allocation flags of one group of eight clusters
    input  wire                    alloc_bank,
    input  wire [FFT_LOG2_MAX-7:0] alloc_group,
    output wire [             7:0] alloc_flags,
    output wire                    busy
);

  localparam integer MAX_CLUSTERS = 1 << (FFT_LOG2_MAX - 3);
  localparam integer CLUSTER_W = FFT_LOG2_MAX - 3;

  // --------------------------------------------------------------------------
  // Snooped tables
  // --------------------------------------------------------------------------
  reg [255:0] pattern_reg[0:1];
  reg [MAX_CLUSTERS-1:0] alloc_reg[0:1];
  reg [1:0] dirty_reg;

  wire pattern_write = tbl_req_valid & tbl_req_write & (tbl_req_id == `MRX_TBL_PATTERN) &
      (tbl_req_addr[13:7] == 7'd0);
  wire cluster_write = tbl_req_valid & tbl_req_write & (tbl_req_id == `MRX_TBL_CLUSTER) &
      (tbl_req_addr[13:CLUSTER_W] == {(14 - CLUSTER_W) {1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      pattern_reg[0] <= 256'd0;
      pattern_reg[1] <= 256'd0;
      alloc_reg[0]   <= {MAX_CLUSTERS{1'b0}};
      alloc_reg[1]   <= {MAX_CLUSTERS{1'b0}};
    end else begin
      if (pattern_write)
        pattern_reg[tbl_req_bank][{tbl_req_addr[6:0], 1'b0}+:2] <= tbl_req_wdata[1:0];
      if (cluster_write) alloc_reg[tbl_req_bank][tbl_req_addr[CLUSTER_W-1:0]] <= tbl_req_wdata[0];
    end
  end

  assign alloc_flags = alloc_reg[alloc_bank][{alloc_group, 3'b000}+:8];

  // --------------------------------------------------------------------------
  // Stream scan
  // --------------------------------------------------------------------------
  localparam [1:0] SCAN_IDLE = 2'd0, SCAN_RUN = 2'd1, SCAN_COMMIT = 2'd2;

  reg     [ 1:0] scan_state_reg;
  reg            scan_bank_reg;
  reg     [ 4:0] scan_pos_reg;
  reg     [ 3:0] scan_count_reg;
  reg     [ 7:0] scan_layer1_reg;
  reg     [31:0] scan_rows_reg;
  reg     [11:0] scan_row_count_reg;
  reg     [47:0] scan_row_stream_reg;
  reg     [39:0] scan_position_reg;
  reg     [79:0] scan_row_position_reg;

  reg     [ 3:0] derived_count_reg       [0:1];
  reg     [ 7:0] derived_layer1_reg      [0:1];
  reg     [31:0] derived_rows_reg        [0:1];
  reg     [11:0] derived_row_count_reg   [0:1];
  reg     [47:0] derived_row_stream_reg  [0:1];
  reg     [39:0] derived_position_reg    [0:1];
  reg     [79:0] derived_row_position_reg[0:1];

  // Row types at the scanned position
  reg     [ 3:0] rows_layer0;
  reg     [ 3:0] rows_layer1;
  integer        row_index;
  always @(*) begin
    for (row_index = 0; row_index < 4; row_index = row_index + 1) begin
      rows_layer0[row_index] = pattern_reg[scan_bank_reg][{row_index[1:0], scan_pos_reg, 1'b0}+:2] ==
          `MRX_RE_PILOT0;
      rows_layer1[row_index] = pattern_reg[scan_bank_reg][{row_index[1:0], scan_pos_reg, 1'b0}+:2] ==
          `MRX_RE_PILOT1;
    end
  end

  wire [3:0] index_layer0 = scan_count_reg;
  wire [3:0] index_layer1 = scan_count_reg + {3'd0, |rows_layer0};
  wire [3:0] count_next = index_layer1 + {3'd0, |rows_layer1};

  // Next stream-list state
  reg [ 7:0] layer1_next;
  reg [31:0] rows_next;
  reg [11:0] row_count_next;
  reg [47:0] row_stream_next;
  reg [39:0] position_next;
  reg [79:0] row_position_next;
  integer    pilot_row;
  always @(*) begin
    layer1_next       = scan_layer1_reg;
    rows_next         = scan_rows_reg;
    row_count_next    = scan_row_count_reg;
    row_stream_next   = scan_row_stream_reg;
    position_next     = scan_position_reg;
    row_position_next = scan_row_position_reg;
    if ((|rows_layer0) && !index_layer0[3]) begin
      rows_next[{index_layer0[2:0], 2'b00}+:4] = rows_layer0;
      position_next[index_layer0[2:0]*5+:5] = scan_pos_reg;
    end
    if ((|rows_layer1) && !index_layer1[3]) begin
      rows_next[{index_layer1[2:0], 2'b00}+:4] = rows_layer1;
      layer1_next[index_layer1[2:0]] = 1'b1;
      position_next[index_layer1[2:0]*5+:5] = scan_pos_reg;
    end
    for (pilot_row = 0; pilot_row < 4; pilot_row = pilot_row + 1) begin
      if ((rows_layer0[pilot_row] | rows_layer1[pilot_row]) &&
          (scan_row_count_reg[pilot_row*3+:3] < 3'd4)) begin
        row_stream_next[pilot_row*12+scan_row_count_reg[pilot_row*3+:2]*3+:3] =
            rows_layer0[pilot_row] ? index_layer0[2:0] : index_layer1[2:0];
        row_position_next[pilot_row*20+scan_row_count_reg[pilot_row*3+:2]*5+:5] = scan_pos_reg;
        row_count_next[pilot_row*3+:3] = scan_row_count_reg[pilot_row*3+:3] + 3'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      scan_state_reg <= SCAN_IDLE;
      scan_bank_reg  <= 1'b0;
      scan_pos_reg   <= 5'd0;
      dirty_reg      <= 2'b00;
    end else begin
      if (pattern_write) dirty_reg[tbl_req_bank] <= 1'b1;
      case (scan_state_reg)
        SCAN_IDLE: begin
          if (dirty_reg != 2'b00) begin
            scan_bank_reg  <= ~dirty_reg[0];
            scan_state_reg <= SCAN_RUN;
            scan_pos_reg   <= 5'd0;
            if (!(pattern_write && (tbl_req_bank == ~dirty_reg[0])))
              dirty_reg[~dirty_reg[0]] <= 1'b0;
          end
        end
        SCAN_RUN: begin
          scan_pos_reg <= scan_pos_reg + 5'd1;
          if (scan_pos_reg == 5'd31) scan_state_reg <= SCAN_COMMIT;
        end
        default: scan_state_reg <= SCAN_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (scan_state_reg == SCAN_IDLE) begin
      scan_count_reg        <= 4'd0;
      scan_layer1_reg       <= 8'd0;
      scan_rows_reg         <= 32'd0;
      scan_row_count_reg    <= 12'd0;
      scan_row_stream_reg   <= 48'd0;
      scan_position_reg     <= 40'd0;
      scan_row_position_reg <= 80'd0;
    end else if (scan_state_reg == SCAN_RUN) begin
      scan_count_reg        <= (count_next > 4'd8) ? 4'd8 : count_next;
      scan_layer1_reg       <= layer1_next;
      scan_rows_reg         <= rows_next;
      scan_row_count_reg    <= row_count_next;
      scan_row_stream_reg   <= row_stream_next;
      scan_position_reg     <= position_next;
      scan_row_position_reg <= row_position_next;
    end
  end

  // Commit
  always @(posedge clk) begin
    if (!rst_n) begin
      derived_count_reg[0]        <= 4'd0;
      derived_count_reg[1]        <= 4'd0;
      derived_layer1_reg[0]       <= 8'd0;
      derived_layer1_reg[1]       <= 8'd0;
      derived_rows_reg[0]         <= 32'd0;
      derived_rows_reg[1]         <= 32'd0;
      derived_row_count_reg[0]    <= 12'd0;
      derived_row_count_reg[1]    <= 12'd0;
      derived_row_stream_reg[0]   <= 48'd0;
      derived_row_stream_reg[1]   <= 48'd0;
      derived_position_reg[0]     <= 40'd0;
      derived_position_reg[1]     <= 40'd0;
      derived_row_position_reg[0] <= 80'd0;
      derived_row_position_reg[1] <= 80'd0;
    end else if (scan_state_reg == SCAN_COMMIT) begin
      derived_count_reg[scan_bank_reg]        <= scan_count_reg;
      derived_layer1_reg[scan_bank_reg]       <= scan_layer1_reg;
      derived_rows_reg[scan_bank_reg]         <= scan_rows_reg;
      derived_row_count_reg[scan_bank_reg]    <= scan_row_count_reg;
      derived_row_stream_reg[scan_bank_reg]   <= scan_row_stream_reg;
      derived_position_reg[scan_bank_reg]     <= scan_position_reg;
      derived_row_position_reg[scan_bank_reg] <= scan_row_position_reg;
    end
  end

  // --------------------------------------------------------------------------
  // Selection by cluster size
  // --------------------------------------------------------------------------
  // The scan covers all 32 positions, and positions at or above S can hold
  // anything. Streams and row pilots are numbered in ascending position, so
  // those below S are a prefix of each list and are kept by comparing their
  // recorded positions with S.
  wire [ 3:0] bank_count = derived_count_reg[bank];
  wire [ 7:0] bank_layer1 = derived_layer1_reg[bank];
  wire [31:0] bank_rows = derived_rows_reg[bank];
  wire [11:0] bank_row_count = derived_row_count_reg[bank];
  wire [47:0] bank_row_stream = derived_row_stream_reg[bank];
  wire [39:0] bank_position = derived_position_reg[bank];
  wire [79:0] bank_row_position = derived_row_position_reg[bank];

  reg [ 7:0] stream_below;
  reg [15:0] pilot_below;
  reg [ 3:0] count_below;
  reg [11:0] row_count_below;
  integer    stream;
  integer    lane;
  always @(*) begin
    count_below = 4'd0;
    for (stream = 0; stream < 8; stream = stream + 1) begin
      stream_below[stream] = (stream < bank_count) &&
          ({1'b0, bank_position[stream*5+:5]} < cluster_size);
      count_below = count_below + {3'd0, stream_below[stream]};
    end
    for (pilot_row = 0; pilot_row < 4; pilot_row = pilot_row + 1) begin
      row_count_below[pilot_row*3+:3] = 3'd0;
      for (lane = 0; lane < 4; lane = lane + 1) begin
        pilot_below[pilot_row*4+lane] = (lane < bank_row_count[pilot_row*3+:3]) &&
            ({1'b0, bank_row_position[pilot_row*20+lane*5+:5]} < cluster_size);
        row_count_below[pilot_row*3+:3] = row_count_below[pilot_row*3+:3] +
            {2'd0, pilot_below[pilot_row*4+lane]};
      end
    end
  end

  integer field;
  always @(posedge clk) begin
    if (!rst_n) begin
      stream_count  <= 4'd0;
      stream_layer1 <= 8'd0;
      stream_rows   <= 32'd0;
      row_count     <= 12'd0;
      row_stream    <= 48'd0;
    end else begin
      stream_count <= count_below;
      row_count    <= row_count_below;
      for (field = 0; field < 8; field = field + 1) begin
        stream_layer1[field]    <= bank_layer1[field] & stream_below[field];
        stream_rows[field*4+:4] <= stream_below[field] ? bank_rows[field*4+:4] : 4'd0;
      end
      for (field = 0; field < 16; field = field + 1)
      row_stream[field*3+:3] <= pilot_below[field] ? bank_row_stream[field*3+:3] : 3'd0;
    end
  end

  assign busy = (scan_state_reg != SCAN_IDLE) | (dirty_reg != 2'b00);

endmodule
