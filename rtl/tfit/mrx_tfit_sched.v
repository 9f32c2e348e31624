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
    output wire [ 14*SLOT_W-1:0] job_window_slot,
    output wire [           27:0] job_window_row,
    output reg  [`MRX_DESC_W-1:0] job_desc,
    // status
    output wire [            5:0] queue_level,
    output reg                    overflow,
    output wire                   busy
);

  localparam integer DEPTH = 32;
  localparam integer ENTRY_SLOT_W = SLOT_W * NUM_ANT;
  localparam integer COUNT_W = 32;

  // --------------------------------------------------------------------------
  // Queue state
  // --------------------------------------------------------------------------
  reg [5:0] head_reg;
  reg [5:0] tail_reg;
  reg [5:0] job_reg;
  reg [1:0] job_ant_reg;
  reg [5:0] arrival_seq_reg;
  reg [5:0] complete_seq_reg;
  reg [1:0] complete_ant_reg;
  reg open_reg;
  reg [5:0] open_seq_reg;
  reg [1:0] open_ant_reg;
  reg [15:0] last_id_reg;
  reg any_arrival_reg;

  reg [DEPTH-1:0] seg_last_reg;
  reg [DEPTH-1:0] fit_reg;
  reg [DEPTH-1:0] windowed_reg;
  reg [DEPTH-1:0] has_slot_reg;
  reg [DEPTH-1:0] run_reg;
  reg [COUNT_W-1:0] run_count0_reg[0:DEPTH-1];
  reg [COUNT_W-1:0] run_count1_reg[0:DEPTH-1];
  reg [ENTRY_SLOT_W-1:0] slot_reg[0:DEPTH-1];
  reg [1:0] row_reg[0:DEPTH-1];
  reg [3:0] lb_reg[0:DEPTH-1];
  reg [2:0] la_reg[0:DEPTH-1];
  reg [NUM_ANT-1:0] mask_reg[0:DEPTH-1];

  wire [5:0] level = tail_reg - head_reg;
  wire [5:0] job_offset = job_reg - head_reg;
  wire job_present = (job_reg != tail_reg);
  wire [4:0] job_index = job_reg[4:0];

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
  wire queue_full = (level == DEPTH[5:0]);
  wire arrival_bank = ls_tfit_desc[`MRX_DESC_BANK];
  wire [4:0] last_index = tail_reg[4:0] - 5'd1;

  // A DROP marker joins the run of markers at the tail unless the job has
  // reached that run, so a stall of any length takes one queue entry per run.
  wire [5:0] pending_count = tail_reg - job_reg;
  wire arrival_merge = arrival_new & arrival_drop & run_reg[last_index] & (pending_count >= 6'd2);
  wire arrival_store = arrival_new & !arrival_merge & !queue_full;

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
  // Descriptor store
  // --------------------------------------------------------------------------
  localparam [1:0] DESC_READY = 2'd3;

  reg [1:0] desc_wait_reg;
  wire [`MRX_DESC_W-1:0] stored_desc;

  mrx_ram_1r1w #(
      .DATA_W(`MRX_DESC_W),
      .DEPTH (DEPTH),
      .ADDR_W(5)
  ) u_desc_ram (
      .clk      (clk),
      .wr_enable(arrival_store),
      .wr_addr  (tail_reg[4:0]),
      .wr_data  (ls_tfit_desc),
      .rd_enable(1'b1),
      .rd_addr  (job_index),
      .rd_data  (stored_desc)
  );

  // --------------------------------------------------------------------------
  // Window of the job symbol
  // --------------------------------------------------------------------------
  wire    [        3:0] lb_full = lb_reg[job_index];
  wire    [        2:0] la_full = la_reg[job_index];
  wire    [NUM_ANT-1:0] job_mask = mask_reg[job_index];
  wire    [        3:0] job_mask_wide = {{(4 - NUM_ANT) {1'b0}}, job_mask};

  // Lookahead clipped by a known segment end
  reg     [        2:0] la_clip;
  reg                   la_known;
  reg signed [3:0] ahead;
  always @(*) begin
    la_clip  = la_full;
    la_known = 1'b0;
    for (ahead = 6; ahead >= 0; ahead = ahead - 1) begin
      if ((ahead[2:0] <= la_full) && ({3'd0, ahead[2:0]} < pending_count) &&
          seg_last_reg[job_index+{2'd0, ahead[2:0]}]) begin
        la_clip  = ahead[2:0];
        la_known = 1'b1;
      end
    end
    if ({3'd0, la_full} < pending_count) la_known = 1'b1;
  end

  // Lookback clipped by the segment start or the queue head
  reg     [3:0] lb_clip;
  reg           lb_open;
  integer       behind;
  always @(*) begin
    lb_clip = 4'd0;
    lb_open = 1'b1;
    for (behind = 1; behind <= 13; behind = behind + 1) begin
      if (lb_open && (behind <= lb_full) && (behind <= job_offset) &&
          !seg_last_reg[job_index-behind[4:0]])
        lb_clip = behind[3:0];
      else lb_open = 1'b0;
    end
  end

  // Window terms, oldest first
  genvar term;
  generate
    for (term = 0; term < 14; term = term + 1) begin : g_window
      wire [4:0] term_index = job_index - {1'b0, lb_clip} + term[4:0];
      wire [ENTRY_SLOT_W-1:0] term_slots = slot_reg[term_index];
      assign job_window_slot[term*SLOT_W+:SLOT_W] = term_slots[job_ant_reg*SLOT_W+:SLOT_W];
      assign job_window_row[term*2+:2]  = row_reg[term_index];
    end
  endgenerate

  // Antenna order
  reg [1:0] first_ant;
  reg [1:0] last_ant;
  reg [1:0] next_ant;
  integer ant;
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
  wire [5:0] end_seq = job_reg + {3'd0, la_clip};
  wire [5:0] end_after = complete_seq_reg - end_seq;
  wire       end_arrived = ((end_after != 6'd0) && !end_after[5]) ||
      ((end_after == 6'd0) && (job_ant_reg <= complete_ant_reg));
  wire       end_open = open_reg & (open_seq_reg == end_seq) & (open_ant_reg == job_ant_reg);

  wire record_only = !fit_reg[job_index];

  // Marker runs give one record per marker, the markers of bank 0 first
  wire job_run = run_reg[job_index];
  wire [COUNT_W-1:0] job_count0 = run_count0_reg[job_index];
  wire [COUNT_W-1:0] job_count1 = run_count1_reg[job_index];
  wire emit_bank = (job_count0 == {COUNT_W{1'b0}});
  wire run_more = emit_bank ? (job_count1 > {{(COUNT_W - 1) {1'b0}}, 1'b1}) :
      ((job_count0 > {{(COUNT_W - 1) {1'b0}}, 1'b1}) | (job_count1 != {COUNT_W{1'b0}}));

  always @(*) begin
    job_desc = stored_desc;
    if (job_run) job_desc[`MRX_DESC_BANK] = emit_bank;
  end

  wire       job_ready = job_present & (desc_wait_reg == DESC_READY) &
      (record_only | (la_known & (end_arrived | end_open) & job_mask_wide[job_ant_reg]));

  wire run_emitted = job_ready & job_done & job_run;

  assign job_valid = job_ready;
  assign job_partial = !record_only & !end_arrived;
  assign job_record_only = record_only;
  assign job_ant = job_ant_reg;
  assign job_first = record_only | (job_ant_reg == first_ant);
  assign job_last = record_only | (job_ant_reg == last_ant);
  assign job_lb = windowed_reg[job_index] ? lb_clip : 4'd0;
  assign job_la = windowed_reg[job_index] ? la_clip : 3'd0;

  // --------------------------------------------------------------------------
  // Retirement of the head symbol
  // --------------------------------------------------------------------------
  wire [DEPTH-1:0] seg_last_rotated = (seg_last_reg >> head_reg[4:0]) |
      (seg_last_reg << (DEPTH[5:0] - {1'b0, head_reg[4:0]}));
  wire [DEPTH-1:0] before_job = (job_offset >= DEPTH[5:0]) ? {DEPTH{1'b1}} :
      ((32'd1 << job_offset[4:0]) - 32'd1);
  wire closed_before_job = |(seg_last_rotated & before_job);
  wire [4:0] reference_index = job_present ? job_index : (tail_reg[4:0] - 5'd1);
  wire [3:0] reference_lb = lb_reg[reference_index];
  // The head waits for its first END notice even when no window needs it.
  // An entry made at START can finish its job early, and mrx_map writes the
  // slot's pilot count only when that frame ends.
  wire [5:0] head_after = complete_seq_reg - head_reg;
  wire head_ended = (head_after != 6'h3F);
  // A job leaves the queue when its reads start, so nothing retires while
  // reads are in flight
  wire retire = !retire_hold & head_ended & (job_offset != 6'd0) &
      (closed_before_job | (job_offset > {2'd0, reference_lb}));

  // --------------------------------------------------------------------------
  // Sequencing
  // --------------------------------------------------------------------------
  wire [4:0] tail_index = tail_reg[4:0];
  wire [4:0] previous_index = last_index;

  always @(posedge clk) begin
    if (!rst_n) begin
      head_reg        <= 6'd0;
      tail_reg        <= 6'd0;
      job_reg         <= 6'd0;
      job_ant_reg     <= 2'd0;
      arrival_seq_reg <= 6'd0;
      // Nothing is complete yet: one entry before the first, on the last antenna
      complete_seq_reg <= 6'h3F;
      complete_ant_reg <= 2'd3;
      open_reg        <= 1'b0;
      open_seq_reg    <= 6'd0;
      open_ant_reg    <= 2'd0;
      fill_count      <= {FILL_W{1'b0}};
      last_id_reg     <= 16'd0;
      any_arrival_reg <= 1'b0;
      seg_last_reg    <= {DEPTH{1'b0}};
      fit_reg         <= {DEPTH{1'b0}};
      windowed_reg    <= {DEPTH{1'b0}};
      has_slot_reg    <= {DEPTH{1'b0}};
      run_reg         <= {DEPTH{1'b0}};
      overflow        <= 1'b0;
      tfit_hist_free  <= 1'b0;
      desc_wait_reg   <= DESC_READY;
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
        tail_reg                 <= tail_reg + 6'd1;
        arrival_seq_reg          <= tail_reg;
        seg_last_reg[tail_index] <= arrival_end;
        fit_reg[tail_index]      <= arrival_data;
        windowed_reg[tail_index] <= arrival_windowed;
        has_slot_reg[tail_index] <= !arrival_drop;
        run_reg[tail_index]      <= arrival_drop;
        if (level != 6'd0 && arrival_cut) seg_last_reg[previous_index] <= 1'b1;
      end

      // job progress
      if (job_ready & job_done & !(job_run & run_more)) begin
        if (job_last) begin
          job_reg     <= job_reg + 6'd1;
          job_ant_reg <= 2'd0;
        end else begin
          job_ant_reg <= next_ant;
        end
      end else if (job_present && !record_only && (job_ant_reg < first_ant)) begin
        job_ant_reg <= first_ant;
      end

      // descriptor read settles three cycles after the job symbol changes
      if ((job_ready & job_done & job_last & !(job_run & run_more)) ||
          (arrival_store && (tail_reg == job_reg)))
        desc_wait_reg <= 2'd0;
      else if (desc_wait_reg != DESC_READY) desc_wait_reg <= desc_wait_reg + 2'd1;

      // retirement
      if (retire) begin
        head_reg       <= head_reg + 6'd1;
        tfit_hist_free <= has_slot_reg[head_reg[4:0]];
      end
    end
  end

  // Marker counts, written at the tail and read down at the job
  always @(posedge clk) begin
    if (arrival_store) begin
      run_count0_reg[tail_index] <= {{(COUNT_W - 1) {1'b0}}, arrival_drop & !arrival_bank};
      run_count1_reg[tail_index] <= {{(COUNT_W - 1) {1'b0}}, arrival_drop & arrival_bank};
    end
    if (arrival_merge & !arrival_bank)
      run_count0_reg[last_index] <= run_count0_reg[last_index] + {{(COUNT_W - 1) {1'b0}}, 1'b1};
    if (arrival_merge & arrival_bank)
      run_count1_reg[last_index] <= run_count1_reg[last_index] + {{(COUNT_W - 1) {1'b0}}, 1'b1};
    if (run_emitted & !emit_bank)
      run_count0_reg[job_index] <= job_count0 - {{(COUNT_W - 1) {1'b0}}, 1'b1};
    if (run_emitted & emit_bank)
      run_count1_reg[job_index] <= job_count1 - {{(COUNT_W - 1) {1'b0}}, 1'b1};
  end

  // Per-entry fields
  always @(posedge clk) begin
    if (arrival_store) begin
      row_reg[tail_index]  <= arrival_row;
      lb_reg[tail_index]   <= ls_tfit_desc[`MRX_DESC_LB];
      la_reg[tail_index]   <= ls_tfit_desc[`MRX_DESC_LA];
      mask_reg[tail_index] <= ls_tfit_desc[65+NUM_ANT-1:65];
    end
  end

  integer entry;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (entry = 0; entry < DEPTH; entry = entry + 1) slot_reg[entry] <= {ENTRY_SLOT_W{1'b0}};
    end else if (notice && !ls_tfit_desc[`MRX_DESC_DROP] && !(arrival_new & !arrival_store)) begin
      if (arrival_new) slot_reg[tail_index][ls_tfit_ant*SLOT_W+:SLOT_W] <= ls_tfit_slot;
      else slot_reg[previous_index][ls_tfit_ant*SLOT_W+:SLOT_W] <= ls_tfit_slot;
    end
  end

  assign queue_level = level;
  assign busy        = job_ready | retire | tfit_hist_free | (desc_wait_reg != DESC_READY) |
      (job_present && !record_only && (job_ant_reg < first_ant));

endmodule
