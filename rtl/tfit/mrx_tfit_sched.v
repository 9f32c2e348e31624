// ============================================================================
// mrx_tfit_sched.v : symbol queue, segments, fit release, slot free
// ============================================================================

`include "mrx_defs.vh"

module mrx_tfit_sched #(
    parameter integer NUM_ANT = 4,
    parameter integer FILL_W  = 14,
    parameter integer SLOT_W  = 9
) (
    input  wire                   clk,
    input  wire                   rst_n,
    // history notices from mrx_ls
    input  wire                   ls_tfit_valid,
    input  wire                   ls_tfit_open,
    input  wire                   ls_tfit_pilot,
    input  wire [`MRX_DESC_W-1:0] ls_tfit_desc,
    input  wire [            1:0] ls_tfit_ant,
    input  wire [     SLOT_W-1:0] ls_tfit_slot,
    output reg                    tfit_hist_free,
    // next job
    output wire                   job_valid,
    output wire                   job_partial,
    output reg  [     FILL_W-1:0] fill_count,
    input  wire                   job_done,
    input  wire                   retire_hold,
    output wire                   job_record_only,
    output wire [            1:0] job_ant,
    output wire                   job_first,
    output wire                   job_last,
    output wire [            3:0] job_lb,
    output wire [            2:0] job_la,
    output wire [  14*SLOT_W-1:0] job_window_slot,
    output wire [           27:0] job_window_row,
    output reg  [`MRX_DESC_W-1:0] job_desc,
    // status
    output wire [            8:0] queue_level,
    output reg                    overflow,
    output wire                   busy
);

  // Queue entries live in one single-port RAM. The window fields of the
  // symbols around the job (13 behind, 6 ahead) are also kept in a ring of
  // flops indexed by sequence number, because a job reads 14 of them at once.
  localparam integer DEPTH = 256;
  localparam integer INDEX_W = 8;
  localparam integer SEQ_W = INDEX_W + 1;
  localparam integer RING = 32;
  localparam integer RING_W = 5;
  localparam integer BEHIND_MAX = 13;
  localparam integer AHEAD_MAX = 6;
  localparam integer WINDOW_SPAN = BEHIND_MAX + AHEAD_MAX;
  localparam integer ENTRY_SLOT_W = SLOT_W * NUM_ANT;
  localparam integer COUNT_W = 32;
  localparam integer UNION_W = 2 * COUNT_W;
  localparam integer DESC_W = `MRX_DESC_W;

  // Entry word: descriptor, pattern row, segment end, flags, and either the
  // history slots of every antenna or, for a marker run, its two counts
  localparam integer BIT_UNION = 0;
  localparam integer BIT_RUN = BIT_UNION + UNION_W;
  localparam integer BIT_WINDOWED = BIT_RUN + 1;
  localparam integer BIT_FIT = BIT_WINDOWED + 1;
  localparam integer BIT_SEGMENT_END = BIT_FIT + 1;
  localparam integer BIT_ROW = BIT_SEGMENT_END + 1;
  localparam integer BIT_DESC = BIT_ROW + 2;
  localparam integer ENTRY_W = BIT_DESC + DESC_W;

  // --------------------------------------------------------------------------
  // Queue state
  // --------------------------------------------------------------------------
  reg [SEQ_W-1:0] head_reg;
  reg [SEQ_W-1:0] tail_reg;
  reg [SEQ_W-1:0] job_reg;
  reg [1:0] job_ant_reg;
  reg [SEQ_W-1:0] arrival_seq_reg;
  reg [SEQ_W-1:0] complete_seq_reg;
  reg [1:0] complete_ant_reg;
  reg open_reg;
  reg [SEQ_W-1:0] open_seq_reg;
  reg [1:0] open_ant_reg;
  reg [15:0] last_id_reg;
  reg any_arrival_reg;
  // Entries held (tail_reg - head_reg), counted so that sts_queue_level
  // leaves a flop
  reg [SEQ_W-1:0] level_reg;

  wire [SEQ_W-1:0] level = level_reg;
  wire [SEQ_W-1:0] job_offset = job_reg - head_reg;
  wire [SEQ_W-1:0] pending_count = tail_reg - job_reg;
  wire job_present = (job_reg != tail_reg);
  wire [SEQ_W-1:0] last_seq = tail_reg - {{(SEQ_W - 1) {1'b0}}, 1'b1};

  // --------------------------------------------------------------------------
  // Arrival decode
  // --------------------------------------------------------------------------
  wire [15:0] arrival_id = {ls_tfit_desc[`MRX_DESC_FRAME], ls_tfit_desc[`MRX_DESC_SYMBOL]};
  // A notice is the START (open) or the END of an antenna frame, or a marker
  wire notice = ls_tfit_valid | ls_tfit_open;
  wire arrival_new = notice & (!any_arrival_reg | (arrival_id != last_id_reg));
  wire arrival_drop = ls_tfit_desc[`MRX_DESC_DROP];
  wire        arrival_data = (ls_tfit_desc[`MRX_DESC_KIND] == `MRX_KIND_DATA) & !arrival_drop &
      (ls_tfit_desc[`MRX_DESC_ANT_MASK] & ((1 << NUM_ANT) - 1)) != 0;
  wire arrival_windowed = arrival_data & (ls_tfit_desc[`MRX_DESC_FIT_MODE] != `MRX_FIT_ML);
  wire        arrival_end = !arrival_windowed | ls_tfit_desc[`MRX_DESC_BURST_END] |
      ls_tfit_desc[`MRX_DESC_FRAME_LAST];
  wire arrival_cut = !arrival_windowed | ls_tfit_desc[`MRX_DESC_SEG_START];
  wire queue_full = (level == DEPTH[SEQ_W-1:0]);
  wire arrival_bank = ls_tfit_desc[`MRX_DESC_BANK];

  // Pattern row, BURST_SYM mod P
  wire [7:0] burst_sym = ls_tfit_desc[`MRX_DESC_BURST_SYM];
  wire [1:0] period_m1 = ls_tfit_desc[`MRX_DESC_PERIOD];
  wire [ 3:0] mod3_sum = {2'd0, burst_sym[1:0]} + {2'd0, burst_sym[3:2]} +
      {2'd0, burst_sym[5:4]} + {2'd0, burst_sym[7:6]};
  reg [1:0] arrival_row;
  always @(*) begin
    case (period_m1)
      2'd0: arrival_row = 2'd0;
      2'd1: arrival_row = {1'b0, burst_sym[0]};
      2'd2: begin
        case (mod3_sum)
          4'd0, 4'd3, 4'd6, 4'd9, 4'd12: arrival_row = 2'd0;
          4'd1, 4'd4, 4'd7, 4'd10: arrival_row = 2'd1;
          default: arrival_row = 2'd2;
        endcase
      end
      default: arrival_row = burst_sym[1:0];
    endcase
  end

  // --------------------------------------------------------------------------
  // Newest entry
  // --------------------------------------------------------------------------
  // The newest entry stays in flops while its later notices, a merged marker
  // or the next symbol's segment cut can still change it, and is written to
  // the RAM once the next symbol arrives.
  reg [ENTRY_W-1:0] newest_reg;

  wire newest_run = newest_reg[BIT_RUN];
  wire [COUNT_W-1:0] newest_count0 = newest_reg[BIT_UNION+:COUNT_W];
  wire [COUNT_W-1:0] newest_count1 = newest_reg[BIT_UNION+COUNT_W+:COUNT_W];
  wire [DESC_W-1:0] newest_desc = newest_reg[BIT_DESC+:DESC_W];
  wire [3:0] newest_lb = newest_desc[`MRX_DESC_LB];

  // A DROP marker joins the run of markers at the tail unless the job has
  // reached that run, so a stall of any length takes one queue entry per run.
  wire arrival_merge = arrival_new & arrival_drop & newest_run &
      (pending_count >= {{(SEQ_W - 2) {1'b0}}, 2'd2});
  wire arrival_store = arrival_new & !arrival_merge & !queue_full;
  wire slot_update = notice & !arrival_drop & !arrival_new;
  wire cut_previous = arrival_store & arrival_cut & (level != {SEQ_W{1'b0}});

  reg [ENTRY_W-1:0] newest_now;
  integer update_ant;
  integer entry_ant;
  integer ant;
  always @(*) begin
    newest_now = newest_reg;
    if (arrival_merge & !arrival_bank)
      newest_now[BIT_UNION+:COUNT_W] = newest_count0 + {{(COUNT_W - 1) {1'b0}}, 1'b1};
    if (arrival_merge & arrival_bank)
      newest_now[BIT_UNION+COUNT_W+:COUNT_W] = newest_count1 + {{(COUNT_W - 1) {1'b0}}, 1'b1};
    if (cut_previous) newest_now[BIT_SEGMENT_END] = 1'b1;
    for (update_ant = 0; update_ant < NUM_ANT; update_ant = update_ant + 1) begin
      if (slot_update && (ls_tfit_ant == update_ant[1:0]))
        newest_now[BIT_UNION+update_ant*SLOT_W+:SLOT_W] = ls_tfit_slot;
    end
  end

  reg [ENTRY_W-1:0] arrival_entry;
  always @(*) begin
    arrival_entry = {ENTRY_W{1'b0}};
    arrival_entry[BIT_DESC+:DESC_W] = ls_tfit_desc;
    arrival_entry[BIT_ROW+:2] = arrival_row;
    arrival_entry[BIT_SEGMENT_END] = arrival_end;
    arrival_entry[BIT_FIT] = arrival_data;
    arrival_entry[BIT_WINDOWED] = arrival_windowed;
    arrival_entry[BIT_RUN] = arrival_drop;
    for (entry_ant = 0; entry_ant < NUM_ANT; entry_ant = entry_ant + 1) begin
      if (!arrival_drop && (ls_tfit_ant == entry_ant[1:0]))
        arrival_entry[BIT_UNION+entry_ant*SLOT_W+:SLOT_W] = ls_tfit_slot;
    end
    if (arrival_drop) begin
      arrival_entry[BIT_UNION+:COUNT_W] = {{(COUNT_W - 1) {1'b0}}, !arrival_bank};
      arrival_entry[BIT_UNION+COUNT_W+:COUNT_W] = {{(COUNT_W - 1) {1'b0}}, arrival_bank};
    end
  end

  always @(posedge clk) begin
    if (arrival_store) newest_reg <= arrival_entry;
    else newest_reg <= newest_now;
  end

  // --------------------------------------------------------------------------
  // Entry RAM
  // --------------------------------------------------------------------------
  reg               seal_reg;
  reg [INDEX_W-1:0] seal_index_reg;
  reg [ENTRY_W-1:0] seal_data_reg;

  always @(posedge clk) begin
    if (!rst_n) seal_reg <= 1'b0;
    else seal_reg <= arrival_store & (level != {SEQ_W{1'b0}});
    if (arrival_store) begin
      seal_index_reg <= last_seq[INDEX_W-1:0];
      seal_data_reg  <= newest_now;
    end
  end

  reg                load_done_reg;
  reg                load_issued_reg;
  reg                fill_wait_reg;
  reg                fill_issued_reg;
  reg  [  SEQ_W-1:0] fill_seq_reg;

  wire               job_is_newest = job_present & (job_reg == last_seq);
  wire               load_read = !load_done_reg & !load_issued_reg & job_present & !job_is_newest;
  wire [  SEQ_W-1:0] fill_ahead = fill_seq_reg - tail_reg;
  wire               fill_arrived = fill_ahead[SEQ_W-1];
  wire               fill_in_ram = fill_arrived & (fill_ahead != {SEQ_W{1'b1}});
  wire               fill_read = fill_wait_reg & !fill_issued_reg & fill_in_ram;
  wire               grant_load = !seal_reg & load_read;
  wire               grant_fill = !seal_reg & !load_read & fill_read;

  wire [ENTRY_W-1:0] entry_rdata;

  mrx_ram_sp #(
      .DATA_W(ENTRY_W),
      .DEPTH (DEPTH),
      .ADDR_W(INDEX_W)
  ) u_entry_ram (
      .clk(clk),
      .enable(seal_reg | grant_load | grant_fill),
      .write(seal_reg),
      .addr  (seal_reg ? seal_index_reg : grant_load ? job_reg[INDEX_W-1:0] :
              fill_seq_reg[INDEX_W-1:0]),
      .wdata(seal_data_reg),
      .rdata(entry_rdata)
  );

  // Read kinds, aligned with the word three cycles later
  reg [2:0] load_pipe_reg;
  reg [2:0] fill_pipe_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      load_pipe_reg <= 3'd0;
      fill_pipe_reg <= 3'd0;
    end else begin
      load_pipe_reg <= {load_pipe_reg[1:0], grant_load};
      fill_pipe_reg <= {fill_pipe_reg[1:0], grant_fill};
    end
  end

  wire                    load_return = load_pipe_reg[2];
  wire                    fill_return = fill_pipe_reg[2];

  // --------------------------------------------------------------------------
  // Window ring
  // --------------------------------------------------------------------------
  reg  [ENTRY_SLOT_W-1:0] ring_slot_reg                  [0:RING-1];
  reg  [             1:0] ring_row_reg                   [0:RING-1];
  reg  [        RING-1:0] ring_seg_reg;

  // Sequence s is kept while s - job lies in [-13, 6]
  function automatic in_window;
    input [SEQ_W-1:0] seq;
    input [SEQ_W-1:0] job;
    reg [SEQ_W-1:0] shifted;
    begin
      shifted   = seq - job + BEHIND_MAX[SEQ_W-1:0];
      in_window = (shifted <= WINDOW_SPAN[SEQ_W-1:0]);
    end
  endfunction

  wire [RING_W-1:0] newest_slot_index = last_seq[RING_W-1:0];
  wire [RING_W-1:0] arrival_index = tail_reg[RING_W-1:0];
  wire [RING_W-1:0] fill_index = fill_seq_reg[RING_W-1:0];
  wire newest_to_ring = (level != {SEQ_W{1'b0}}) & in_window(last_seq, job_reg);
  wire arrival_to_ring = arrival_store & in_window(tail_reg, job_reg);

  integer position;
  always @(posedge clk) begin
    for (position = 0; position < RING; position = position + 1) begin
      if (fill_return && (fill_index == position[RING_W-1:0])) begin
        ring_slot_reg[position] <= entry_rdata[BIT_UNION+:ENTRY_SLOT_W];
        ring_row_reg[position]  <= entry_rdata[BIT_ROW+:2];
        ring_seg_reg[position]  <= entry_rdata[BIT_SEGMENT_END];
      end else if (newest_to_ring && (newest_slot_index == position[RING_W-1:0])) begin
        ring_slot_reg[position] <= newest_now[BIT_UNION+:ENTRY_SLOT_W];
        ring_row_reg[position]  <= newest_now[BIT_ROW+:2];
        ring_seg_reg[position]  <= newest_now[BIT_SEGMENT_END];
      end else if (arrival_to_ring && (arrival_index == position[RING_W-1:0])) begin
        ring_slot_reg[position] <= arrival_entry[BIT_UNION+:ENTRY_SLOT_W];
        ring_row_reg[position]  <= arrival_entry[BIT_ROW+:2];
        ring_seg_reg[position]  <= arrival_entry[BIT_SEGMENT_END];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Job symbol
  // --------------------------------------------------------------------------
  reg        [ENTRY_W-1:0] job_entry_reg;

  wire       [ DESC_W-1:0] job_entry_desc = job_entry_reg[BIT_DESC+:DESC_W];
  wire       [        3:0] job_mask_field = job_entry_desc[`MRX_DESC_ANT_MASK];
  wire       [        3:0] lb_full = job_entry_desc[`MRX_DESC_LB];
  wire       [        2:0] la_full = job_entry_desc[`MRX_DESC_LA];
  wire       [NUM_ANT-1:0] job_mask = job_mask_field[NUM_ANT-1:0];
  wire       [        3:0] job_mask_wide = {{(4 - NUM_ANT) {1'b0}}, job_mask};
  wire                     job_fit = job_entry_reg[BIT_FIT];
  wire                     job_windowed = job_entry_reg[BIT_WINDOWED];
  wire                     job_run = job_entry_reg[BIT_RUN];
  wire       [COUNT_W-1:0] job_count0 = job_entry_reg[BIT_UNION+:COUNT_W];
  wire       [COUNT_W-1:0] job_count1 = job_entry_reg[BIT_UNION+COUNT_W+:COUNT_W];
  wire       [ RING_W-1:0] job_index = job_reg[RING_W-1:0];

  // Lookahead clipped by a known segment end
  reg        [        2:0] la_clip;
  reg                      la_known;
  reg signed [        3:0] ahead;
  always @(*) begin
    la_clip  = la_full;
    la_known = 1'b0;
    for (ahead = 6; ahead >= 0; ahead = ahead - 1) begin
      if ((ahead[2:0] <= la_full) && ({6'd0, ahead[2:0]} < pending_count) &&
          ring_seg_reg[job_index+{2'd0, ahead[2:0]}]) begin
        la_clip  = ahead[2:0];
        la_known = 1'b1;
      end
    end
    if ({6'd0, la_full} < pending_count) la_known = 1'b1;
  end

  // Lookback clipped by the segment start or the queue head
  reg     [3:0] lb_clip;
  reg           lb_open;
  integer       behind;
  always @(*) begin
    lb_clip = 4'd0;
    lb_open = 1'b1;
    for (behind = 1; behind <= BEHIND_MAX; behind = behind + 1) begin
      if (lb_open && (behind <= lb_full) && (behind <= job_offset) &&
          !ring_seg_reg[job_index-behind[RING_W-1:0]])
        lb_clip = behind[3:0];
      else lb_open = 1'b0;
    end
  end

  // Window terms, oldest first
  genvar term;
  generate
    for (term = 0; term < 14; term = term + 1) begin : g_window
      wire [RING_W-1:0] term_index = job_index - {1'b0, lb_clip} + term[RING_W-1:0];
      wire [ENTRY_SLOT_W-1:0] term_slots = ring_slot_reg[term_index];
      assign job_window_slot[term*SLOT_W+:SLOT_W] = term_slots[job_ant_reg*SLOT_W+:SLOT_W];
      assign job_window_row[term*2+:2] = ring_row_reg[term_index];
    end
  endgenerate

  // Antenna order
  reg [1:0] first_ant;
  reg [1:0] last_ant;
  reg [1:0] next_ant;
  always @(*) begin
    first_ant = 2'd0;
    last_ant  = 2'd0;
    next_ant  = 2'd0;
    for (ant = NUM_ANT - 1; ant >= 0; ant = ant - 1) begin
      if (job_mask[ant]) first_ant = ant[1:0];
      if (job_mask[ant] && (ant[1:0] > job_ant_reg)) next_ant = ant[1:0];
    end
    for (ant = 0; ant < NUM_ANT; ant = ant + 1) begin
      if (job_mask[ant]) last_ant = ant[1:0];
    end
  end

  // Antenna a of the window's last symbol is in the history, or is being
  // written, in which case the datapath reads each cluster once its pilots are
  wire [SEQ_W-1:0] end_seq = job_reg + {6'd0, la_clip};
  wire [SEQ_W-1:0] end_after = complete_seq_reg - end_seq;
  wire             end_arrived = ((end_after != {SEQ_W{1'b0}}) && !end_after[SEQ_W-1]) ||
      ((end_after == {SEQ_W{1'b0}}) && (job_ant_reg <= complete_ant_reg));
  wire end_open = open_reg & (open_seq_reg == end_seq) & (open_ant_reg == job_ant_reg);

  wire record_only = !job_fit;

  // Marker runs give one record per marker, the markers of bank 0 first
  wire emit_bank = (job_count0 == {COUNT_W{1'b0}});
  wire run_more = emit_bank ? (job_count1 > {{(COUNT_W - 1) {1'b0}}, 1'b1}) :
      ((job_count0 > {{(COUNT_W - 1) {1'b0}}, 1'b1}) | (job_count1 != {COUNT_W{1'b0}}));

  always @(*) begin
    job_desc = job_entry_desc;
    if (job_run) job_desc[`MRX_DESC_BANK] = emit_bank;
  end

  wire job_settled = load_done_reg & !fill_wait_reg;
  wire       job_ready = job_present & job_settled &
      (record_only | (la_known & (end_arrived | end_open) & job_mask_wide[job_ant_reg]));

  wire run_emitted = job_ready & job_done & job_run;
  wire job_advance = job_ready & job_done & job_last & !(job_run & run_more);

  assign job_valid = job_ready;
  assign job_partial = !record_only & !end_arrived;
  assign job_record_only = record_only;
  assign job_ant = job_ant_reg;
  assign job_first = record_only | (job_ant_reg == first_ant);
  assign job_last = record_only | (job_ant_reg == last_ant);
  assign job_lb = job_windowed ? lb_clip : 4'd0;
  assign job_la = job_windowed ? la_clip : 3'd0;

  // Job entry and the ring slot six symbols ahead, loaded after every advance
  always @(posedge clk) begin
    if (!rst_n) begin
      load_done_reg   <= 1'b0;
      load_issued_reg <= 1'b0;
      fill_wait_reg   <= 1'b0;
      fill_issued_reg <= 1'b0;
      fill_seq_reg    <= AHEAD_MAX[SEQ_W-1:0];
    end else if (job_advance) begin
      load_done_reg   <= 1'b0;
      load_issued_reg <= 1'b0;
      fill_wait_reg   <= 1'b1;
      fill_issued_reg <= 1'b0;
      fill_seq_reg    <= job_reg + AHEAD_MAX[SEQ_W-1:0] + {{(SEQ_W - 1) {1'b0}}, 1'b1};
    end else begin
      if (grant_load) load_issued_reg <= 1'b1;
      if (job_is_newest & !load_done_reg) load_done_reg <= 1'b1;
      if (load_return) begin
        load_done_reg   <= 1'b1;
        load_issued_reg <= 1'b0;
      end
      if (grant_fill) fill_issued_reg <= 1'b1;
      if (fill_wait_reg & !fill_issued_reg & !fill_in_ram) fill_wait_reg <= 1'b0;
      if (fill_return) begin
        fill_wait_reg   <= 1'b0;
        fill_issued_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      job_entry_reg <= {ENTRY_W{1'b0}};
    end else if (load_return) begin
      job_entry_reg <= entry_rdata;
    end else if (job_is_newest & !load_done_reg) begin
      job_entry_reg <= newest_now;
    end else if (run_emitted & !emit_bank) begin
      job_entry_reg[BIT_UNION+:COUNT_W] <= job_count0 - {{(COUNT_W - 1) {1'b0}}, 1'b1};
    end else if (run_emitted & emit_bank) begin
      job_entry_reg[BIT_UNION+COUNT_W+:COUNT_W] <= job_count1 - {{(COUNT_W - 1) {1'b0}}, 1'b1};
    end
  end

  // --------------------------------------------------------------------------
  // Retirement of the head symbol
  // --------------------------------------------------------------------------
  // A segment end behind the job closes every older entry. The latest such
  // end is kept instead of a search over the queue.
  reg              cut_valid_reg;
  reg  [SEQ_W-1:0] cut_seq_reg;

  wire             job_seg = ring_seg_reg[job_index] | (cut_previous & job_is_newest);
  wire             cut_behind = cut_previous & !job_present;

  // History slot flag of the head, read from a small RAM three cycles ahead
  wire             retire;
  wire [SEQ_W-1:0] head_next = head_reg + {{(SEQ_W - 1) {1'b0}}, retire};
  wire             head_has_slot;
  reg  [      2:0] head_read_ok_reg;
  reg  [SEQ_W-1:0] head_read_seq_reg                                                  [0:2];

  mrx_ram_1r1w #(
      .DATA_W(1),
      .DEPTH (DEPTH),
      .ADDR_W(INDEX_W)
  ) u_slot_flags (
      .clk      (clk),
      .wr_enable(arrival_store),
      .wr_addr  (tail_reg[INDEX_W-1:0]),
      .wr_data  (!arrival_drop),
      .rd_enable(1'b1),
      .rd_addr  (head_next[INDEX_W-1:0]),
      .rd_data  (head_has_slot)
  );

  always @(posedge clk) begin
    if (!rst_n) head_read_ok_reg <= 3'd0;
    else head_read_ok_reg <= {head_read_ok_reg[1:0], head_next != tail_reg};
    head_read_seq_reg[0] <= head_next;
    head_read_seq_reg[1] <= head_read_seq_reg[0];
    head_read_seq_reg[2] <= head_read_seq_reg[1];
  end

  wire head_known = head_read_ok_reg[2] & (head_read_seq_reg[2] == head_reg);
  wire [3:0] reference_lb = job_present ? lb_full : newest_lb;
  // The head waits for its first END notice even when no window needs it.
  // An entry made at START can finish its job early, and mrx_map writes the
  // slot's pilot count only when that frame ends.
  wire [SEQ_W-1:0] head_after = complete_seq_reg - head_reg;
  wire head_ended = (head_after != {SEQ_W{1'b1}});
  // A job leaves the queue when its reads start, so nothing retires while
  // reads are in flight
  assign retire = !retire_hold & head_ended & head_known & (job_offset != {SEQ_W{1'b0}}) &
      (!job_present | load_done_reg) &
      (cut_valid_reg | (job_offset > {5'd0, reference_lb}));

  // A cut at the newest entry is dropped when that entry retires in the same
  // cycle. Kept, it would outlive its entry and retire the new segment's
  // symbols while their windows still read them.
  wire cut_retiring = retire & (head_reg == last_seq);

  always @(posedge clk) begin
    if (!rst_n) begin
      cut_valid_reg <= 1'b0;
      cut_seq_reg   <= {SEQ_W{1'b0}};
    end else if (job_advance & job_seg) begin
      cut_valid_reg <= 1'b1;
      cut_seq_reg   <= job_reg;
    end else if (cut_behind & !cut_retiring) begin
      cut_valid_reg <= 1'b1;
      cut_seq_reg   <= last_seq;
    end else if (retire && ((head_reg == cut_seq_reg) || cut_behind)) begin
      cut_valid_reg <= 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // Sequencing
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      head_reg         <= {SEQ_W{1'b0}};
      tail_reg         <= {SEQ_W{1'b0}};
      level_reg        <= {SEQ_W{1'b0}};
      job_reg          <= {SEQ_W{1'b0}};
      job_ant_reg      <= 2'd0;
      arrival_seq_reg  <= {SEQ_W{1'b0}};
      // Nothing is complete yet: one entry before the first, on the last antenna
      complete_seq_reg <= {SEQ_W{1'b1}};
      complete_ant_reg <= 2'd3;
      open_reg         <= 1'b0;
      open_seq_reg     <= {SEQ_W{1'b0}};
      open_ant_reg     <= 2'd0;
      fill_count       <= {FILL_W{1'b0}};
      last_id_reg      <= 16'd0;
      any_arrival_reg  <= 1'b0;
      overflow         <= 1'b0;
      tfit_hist_free   <= 1'b0;
    end else begin
      tfit_hist_free <= 1'b0;

      // arrivals
      if (notice) begin
        last_id_reg     <= arrival_id;
        any_arrival_reg <= 1'b1;
      end

      // open frame and completed frames, in arrival order
      if (ls_tfit_open) begin
        open_reg     <= 1'b1;
        open_seq_reg <= arrival_store ? tail_reg : arrival_seq_reg;
        open_ant_reg <= ls_tfit_ant;
        fill_count   <= {FILL_W{1'b0}};
      end else if (ls_tfit_pilot) begin
        fill_count <= fill_count + {{(FILL_W - 1) {1'b0}}, 1'b1};
      end
      if (ls_tfit_valid) begin
        open_reg         <= 1'b0;
        complete_seq_reg <= arrival_store ? tail_reg : arrival_seq_reg;
        complete_ant_reg <= ls_tfit_ant;
      end
      if (arrival_new & !arrival_merge & queue_full) overflow <= 1'b1;
      if (arrival_store) begin
        tail_reg        <= tail_reg + {{(SEQ_W - 1) {1'b0}}, 1'b1};
        arrival_seq_reg <= tail_reg;
      end

      // job progress
      if (job_ready & job_done & !(job_run & run_more)) begin
        if (job_last) begin
          job_reg     <= job_reg + {{(SEQ_W - 1) {1'b0}}, 1'b1};
          job_ant_reg <= 2'd0;
        end else begin
          job_ant_reg <= next_ant;
        end
      end else if (job_present && job_settled && !record_only && (job_ant_reg < first_ant)) begin
        job_ant_reg <= first_ant;
      end

      // retirement
      if (retire) begin
        head_reg       <= head_next;
        tfit_hist_free <= head_has_slot;
      end

      if (arrival_store & !retire) level_reg <= level_reg + {{(SEQ_W - 1) {1'b0}}, 1'b1};
      else if (retire & !arrival_store) level_reg <= level_reg - {{(SEQ_W - 1) {1'b0}}, 1'b1};
    end
  end

  assign queue_level = level;
  assign busy        = job_ready | retire | tfit_hist_free | seal_reg |
      (job_present & !load_done_reg) | fill_wait_reg | (load_pipe_reg != 3'd0) |
      ((level != {SEQ_W{1'b0}}) & !head_known) |
      (job_present && job_settled && !record_only && (job_ant_reg < first_ant));

  /* verilator lint_off UNUSEDSIGNAL */
  // Only the window fields of a filled word go into the ring, only LB of the
  // newest descriptor is read here, and a small build has fewer antennas
  wire unused_fields = ^{
    entry_rdata[BIT_UNION+UNION_W-1:BIT_UNION+ENTRY_SLOT_W], newest_desc, job_mask_field
  };
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
