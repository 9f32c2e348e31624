// ============================================================================
// mrx_ls_hist.v : pilot history on wide single-port banks
// ============================================================================

module mrx_ls_hist #(
    parameter integer NUM_ANT      = 4,
    parameter integer FFT_LOG2_MAX = 12,
    parameter integer PTR_W        = FFT_LOG2_MAX + 2,
    parameter integer SLOT_W       = FFT_LOG2_MAX - 3
) (
    input  wire              clk,
    input  wire              free_clk,
    input  wire              rst_n,
    // slot description
    input  wire              meta_write,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the low TABLE_W bits of a slot number select a table entry
    input  wire [SLOT_W-1:0] meta_slot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [ PTR_W-1:0] meta_base,
    input  wire [       5:0] meta_stride,
    input  wire              meta_preamble,
    // pilot writes
    input  wire              wr_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Antenna numbers at or above NUM_ANT do not occur
    input  wire [       1:0] wr_ant,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [ PTR_W-1:0] wr_addr,
    input  wire [      31:0] wr_data,
    input  wire              wr_close,
    // cluster reads
    output wire              rd_ready,
    input  wire              rd_en,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [       1:0] rd_ant,
    input  wire [SLOT_W-1:0] rd_slot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [       8:0] rd_cluster,
    output reg  [     127:0] rd_data,
    output wire              request,
    output wire              busy
);

  localparam integer TABLE_W = (SLOT_W < 7) ? SLOT_W : 7;
  localparam integer TABLE_SLOTS = 1 << TABLE_W;
  localparam integer ANT_W = (NUM_ANT > 1) ? $clog2(NUM_ANT) : 1;
  localparam integer LANES = 8;
  localparam integer WORD_W = 32 * LANES;
  localparam integer INDEX_W = PTR_W - 3;
  localparam integer TAG_W = ANT_W + INDEX_W;
  localparam integer ROW_W = TAG_W - 1;
  localparam integer BANK_DEPTH = 1 << ROW_W;
  localparam integer QUEUE_DEPTH = 4;
  localparam integer QUEUE_PTR_W = 2;
  localparam integer LEVEL_W = 3;
  localparam integer AGE_W = 4;
  localparam [AGE_W-1:0] AGE_LIMIT = 4'd8;

  // --------------------------------------------------------------------------
  // Slot table
  // --------------------------------------------------------------------------
  // Every slot is described by the START beat of its frame before mrx_tfit is
  // told of it, so entries are never read before they are written. mrx_map
  // hands out slot numbers in turn and holds at most 127 in use, so the low
  // seven bits of a slot number that can still be read are unique.
  reg  [  PTR_W-1:0] slot_base_reg                       [0:TABLE_SLOTS-1];
  reg  [        2:0] slot_stride_reg                     [0:TABLE_SLOTS-1];
  wire [TABLE_W-1:0] meta_entry = meta_slot[TABLE_W-1:0];
  wire [TABLE_W-1:0] read_entry = rd_slot[TABLE_W-1:0];

  always @(posedge clk) begin
    if (meta_write) begin
      slot_base_reg[meta_entry] <= meta_base;
      slot_stride_reg[meta_entry] <= (meta_preamble || meta_stride > 6'd4) ? 3'd4 : meta_stride[2:0];
    end
  end

  // --------------------------------------------------------------------------
  // Word assembly
  // --------------------------------------------------------------------------
  // Pilots of a frame fill one word at a time. A word leaves for its bank
  // queue when its last lane is written or the frame closes. The lanes below
  // a frame's first pilot come from the antenna's last flushed word, because
  // mrx_map places each slot right after the previous one and the macros have
  // no write mask.
  reg combine_active_reg;
  reg [ANT_W-1:0] combine_ant_reg;
  reg [INDEX_W-1:0] combine_index_reg;
  reg [WORD_W-1:0] combine_data_reg;
  reg [WORD_W-33:0] carry_data_reg[0:NUM_ANT-1];

  wire [ANT_W-1:0] write_ant = wr_ant[ANT_W-1:0];
  wire [INDEX_W-1:0] write_index = wr_addr[PTR_W-1:3];
  wire [2:0] write_lane = wr_addr[2:0];
  wire [   WORD_W-1:0] combine_base = combine_active_reg ? combine_data_reg :
      {wr_data, carry_data_reg[write_ant]};
  reg [WORD_W-1:0] combine_fill;
  integer fill_lane;

  always @(*) begin
    combine_fill = combine_base;
    for (fill_lane = 0; fill_lane < LANES; fill_lane = fill_lane + 1) begin
      if (write_lane == fill_lane[2:0]) combine_fill[32*fill_lane+:32] = wr_data;
    end
  end

  wire flush_full = wr_valid & (write_lane == 3'd7);
  wire flush_close = wr_close & combine_active_reg;
  wire push = flush_full | flush_close;
  wire [  TAG_W-1:0] push_tag = flush_full ? {write_ant, write_index} : {combine_ant_reg, combine_index_reg};
  wire [WORD_W-1:0] push_data = flush_full ? combine_fill : combine_data_reg;
  wire [ANT_W-1:0] push_ant = push_tag[TAG_W-1-:ANT_W];

  always @(posedge clk) begin
    if (!rst_n) combine_active_reg <= 1'b0;
    else if (push) combine_active_reg <= 1'b0;
    else if (wr_valid) combine_active_reg <= 1'b1;
  end

  always @(posedge clk) begin
    if (wr_valid) begin
      combine_ant_reg   <= write_ant;
      combine_index_reg <= write_index;
      combine_data_reg  <= combine_fill;
    end
    if (push) carry_data_reg[push_ant] <= push_data[WORD_W-33:0];
  end

  // --------------------------------------------------------------------------
  // Read request and address
  // --------------------------------------------------------------------------
  // The slot table is looked up while the request is registered. The first
  // pilot's address is formed in the next cycle and goes to the wrappers'
  // input registers, which present it to the macros.
  // The request registers run on the free clock, because rd_en is decoded by
  // mrx_tfit and must not reach the gate enable. request_reg opens the gate
  // for the cycle that uses the request.
  reg             request_reg;
  reg [ANT_W-1:0] request_ant_reg;
  reg [PTR_W-1:0] request_base_reg;
  reg [      2:0] request_stride_reg;
  reg [      8:0] request_cluster_reg;

  always @(posedge free_clk) begin
    if (!rst_n) request_reg <= 1'b0;
    else request_reg <= rd_en;
  end

  always @(posedge free_clk) begin
    if (rd_en) begin
      request_ant_reg     <= rd_ant[ANT_W-1:0];
      request_base_reg    <= slot_base_reg[read_entry];
      request_stride_reg  <= slot_stride_reg[read_entry];
      request_cluster_reg <= rd_cluster;
    end
  end

  wire [       11:0] read_offset = request_cluster_reg * request_stride_reg;
  wire [  PTR_W-1:0] read_first = request_base_reg + {{(PTR_W - 12) {1'b0}}, read_offset};

  // Four pilots from any lane span at most two words, one in each bank
  wire [INDEX_W-1:0] first_index = read_first[PTR_W-1:3];
  wire [INDEX_W-1:0] next_index = first_index + {{(INDEX_W - 1) {1'b0}}, 1'b1};
  wire [        2:0] first_lane = read_first[2:0];
  wire               spans = (first_lane > 3'd4);
  wire               first_odd = first_index[0];
  wire [INDEX_W-1:0] even_index = first_odd ? next_index : first_index;
  wire [INDEX_W-1:0] odd_index = first_odd ? first_index : next_index;
  wire [        1:0] read_need;
  wire [  TAG_W-1:0] read_tag                                                             [0:1];

  assign read_need[0] = request_reg & (!first_odd | spans);
  assign read_need[1] = request_reg & (first_odd | spans);
  assign read_tag[0]  = {request_ant_reg, even_index};
  assign read_tag[1]  = {request_ant_reg, odd_index};

  // The words still outside the banks are looked up a cycle after the read
  // reaches the port. A word of a bank the read needs cannot be written in
  // that cycle, so every copy the port missed is still queued or assembled,
  // and any later copy only adds lanes.
  reg             snap_reg;
  reg [TAG_W-1:0] snap_tag_reg  [0:1];
  reg [      2:0] snap_lane_reg;
  reg             snap_odd_reg;

  always @(posedge clk) begin
    if (!rst_n) snap_reg <= 1'b0;
    else snap_reg <= request_reg;
  end

  always @(posedge clk) begin
    if (request_reg) begin
      snap_tag_reg[0] <= read_tag[0];
      snap_tag_reg[1] <= read_tag[1];
      snap_lane_reg   <= first_lane;
      snap_odd_reg    <= first_odd;
    end
  end

  // --------------------------------------------------------------------------
  // Banks and write queues
  // --------------------------------------------------------------------------
  // A queued word is written in any cycle in which the read at the port does
  // not need its bank. One that has waited AGE_LIMIT cycles, or a second word
  // in the queue, lowers rd_ready in the same cycle. The request of the next
  // cycle is then withheld, so a free port cycle reaches the bank two cycles
  // later and the queue never holds more than three words.
  wire [       1:0] queue_block_next;
  wire [       1:0] queue_pending;
  wire [       1:0] bank_write;
  wire [       1:0] forward_hit;
  wire [WORD_W-1:0] forward_data     [0:1];
  wire [WORD_W-1:0] bank_rdata       [0:1];

  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      reg  [      ROW_W-1:0] queue_row_reg                                      [0:QUEUE_DEPTH-1];
      reg  [     WORD_W-1:0] queue_data_reg                                     [0:QUEUE_DEPTH-1];
      reg  [QUEUE_PTR_W-1:0] queue_head_reg;
      reg  [QUEUE_PTR_W-1:0] queue_tail_reg;
      reg  [    LEVEL_W-1:0] queue_level_reg;
      reg  [      AGE_W-1:0] queue_age_reg;

      wire                   queue_push = push & (push_tag[0] == bank[0]);
      wire                   queue_pop = bank_write[bank];
      wire                   queue_valid = (queue_level_reg != {LEVEL_W{1'b0}});

      // Next level and age
      wire [    LEVEL_W-1:0] queue_level_next;
      wire [      AGE_W-1:0] queue_age_next;
      wire                   queue_valid_next;

      assign queue_level_next = queue_level_reg + {{(LEVEL_W - 1) {1'b0}}, queue_push} -
          {{(LEVEL_W - 1) {1'b0}}, queue_pop};
      assign queue_age_next = (queue_pop || !queue_valid) ? {AGE_W{1'b0}} :
          (queue_age_reg != AGE_LIMIT) ? queue_age_reg + {{(AGE_W - 1) {1'b0}}, 1'b1} : queue_age_reg;
      assign queue_valid_next = (queue_level_next != {LEVEL_W{1'b0}});

      always @(posedge clk) begin
        if (!rst_n) begin
          queue_head_reg  <= {QUEUE_PTR_W{1'b0}};
          queue_tail_reg  <= {QUEUE_PTR_W{1'b0}};
          queue_level_reg <= {LEVEL_W{1'b0}};
          queue_age_reg   <= {AGE_W{1'b0}};
        end else begin
          if (queue_push) queue_tail_reg <= queue_tail_reg + {{(QUEUE_PTR_W - 1) {1'b0}}, 1'b1};
          if (queue_pop) queue_head_reg <= queue_head_reg + {{(QUEUE_PTR_W - 1) {1'b0}}, 1'b1};
          queue_level_reg <= queue_level_next;
          queue_age_reg   <= queue_age_next;
        end
      end

      always @(posedge clk) begin
        if (queue_push) begin
          queue_row_reg[queue_tail_reg]  <= {push_ant, push_tag[INDEX_W-1:1]};
          queue_data_reg[queue_tail_reg] <= push_data;
        end
      end

      assign queue_pending[bank] = queue_valid;
      assign queue_block_next[bank] = (queue_level_next >= 3'd2) |
          (queue_valid_next & (queue_age_next == AGE_LIMIT));
      assign bank_write[bank] = queue_valid & !read_need[bank];

      // Port
      // The word's parity is the bank, so it is dropped from the row
      wire [ROW_W-1:0] head_row = queue_row_reg[queue_head_reg];
      wire [ROW_W-1:0] read_row = {read_tag[bank][TAG_W-1-:ANT_W], read_tag[bank][INDEX_W-1:1]};
      wire [ROW_W-1:0] snap_row = {
        snap_tag_reg[bank][TAG_W-1-:ANT_W], snap_tag_reg[bank][INDEX_W-1:1]
      };

      mrx_ram_sp #(
          .DATA_W(WORD_W),
          .DEPTH (BANK_DEPTH),
          .ADDR_W(ROW_W)
      ) u_ram (
          .clk(clk),
          .enable(read_need[bank] | bank_write[bank]),
          .write(bank_write[bank]),
          .addr(bank_write[bank] ? head_row : read_row),
          .wdata(queue_data_reg[queue_head_reg]),
          .rdata(bank_rdata[bank])
      );

      // Words not yet in the bank, newest last
      reg                       hit;
      reg     [     WORD_W-1:0] hit_data;
      reg     [QUEUE_PTR_W-1:0] entry;
      integer                   age;

      always @(*) begin
        hit      = 1'b0;
        hit_data = queue_data_reg[queue_head_reg];
        for (age = 0; age < QUEUE_DEPTH; age = age + 1) begin
          entry = queue_head_reg + age[QUEUE_PTR_W-1:0];
          if ((age < queue_level_reg) && (queue_row_reg[entry] == snap_row)) begin
            hit      = 1'b1;
            hit_data = queue_data_reg[entry];
          end
        end
        if (combine_active_reg && ({combine_ant_reg, combine_index_reg} == snap_tag_reg[bank])) begin
          hit      = 1'b1;
          hit_data = combine_data_reg;
        end
      end

      assign forward_hit[bank]  = hit;
      assign forward_data[bank] = hit_data;
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Lane selection and merge
  // --------------------------------------------------------------------------
  // Lane i is pilot first + i, taken from a bank lane or a forwarded copy.
  // The source is decoded to a one-hot select a stage ahead of the merge, and
  // whichever of select and copy is unused is cleared, so rd_data is a plain
  // AND-OR of the wrappers' output registers and the stage registers. This
  // keeps the output path within its port budget.
  localparam integer SOURCES = 2 * LANES;

  reg     [        3:0] position          [0:3];
  reg     [        3:0] lane_source       [0:3];
  reg     [        3:0] lane_hit;
  reg     [       31:0] lane_forward      [0:3];
  reg                   stage_valid_reg;
  reg                   merge_valid_reg;
  reg     [       15:0] stage_source_reg;
  reg     [        3:0] stage_hit_reg;
  reg     [      127:0] stage_forward_reg;
  reg     [SOURCES-1:0] merge_select_next [0:3];
  reg     [SOURCES-1:0] merge_select_reg  [0:3];
  reg     [      127:0] merge_forward_reg;
  integer               lane;
  integer               source;

  // Source of each lane
  always @(*) begin
    for (lane = 0; lane < 4; lane = lane + 1) begin
      position[lane]     = {1'b0, snap_lane_reg} + lane[3:0];
      lane_source[lane]  = {snap_odd_reg ^ position[lane][3], position[lane][2:0]};
      lane_hit[lane]     = forward_hit[lane_source[lane][3]];
      lane_forward[lane] = forward_data[lane_source[lane][3]][32*lane_source[lane][2:0]+:32];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_reg <= 1'b0;
      merge_valid_reg <= 1'b0;
    end else begin
      stage_valid_reg <= snap_reg;
      merge_valid_reg <= stage_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (snap_reg) begin
      stage_source_reg  <= {lane_source[3], lane_source[2], lane_source[1], lane_source[0]};
      stage_hit_reg     <= lane_hit;
      stage_forward_reg <= {lane_forward[3], lane_forward[2], lane_forward[1], lane_forward[0]};
    end
  end

  // One-hot select
  always @(*) begin
    for (lane = 0; lane < 4; lane = lane + 1) begin
      for (source = 0; source < SOURCES; source = source + 1) begin
        merge_select_next[lane][source] = !stage_hit_reg[lane] &&
            (stage_source_reg[4*lane+:4] == source[3:0]);
      end
    end
  end

  always @(posedge clk) begin
    if (stage_valid_reg) begin
      for (lane = 0; lane < 4; lane = lane + 1) begin
        merge_select_reg[lane] <= merge_select_next[lane];
        merge_forward_reg[32*lane+:32] <= stage_hit_reg[lane] ?
            stage_forward_reg[32*lane+:32] : 32'd0;
      end
    end
  end

  // AND-OR merge
  wire [2*WORD_W-1:0] merge_word = {bank_rdata[1], bank_rdata[0]};

  always @(*) begin
    for (lane = 0; lane < 4; lane = lane + 1) begin
      rd_data[32*lane+:32] = merge_forward_reg[32*lane+:32];
      for (source = 0; source < SOURCES; source = source + 1) begin
        rd_data[32*lane+:32] = rd_data[32*lane+:32] |
            ({32{merge_select_reg[lane][source]}} & merge_word[32*source+:32]);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Read ready and clock demand
  // --------------------------------------------------------------------------
  // rd_ready is formed from the next queue state, so it shows the block of the
  // queues as they stand in its own cycle and grants the request of the next.
  reg ready_reg;
  reg write_d1_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ready_reg    <= 1'b1;
      write_d1_reg <= 1'b0;
    end else begin
      ready_reg    <= !(|queue_block_next);
      write_d1_reg <= |bank_write;
    end
  end

  assign rd_ready = ready_reg;
  assign request = request_reg;

  // The wrappers write a cycle after the queue pops, which holds the gate open
  assign busy = snap_reg | stage_valid_reg | merge_valid_reg | write_d1_reg | (|queue_pending);

endmodule
