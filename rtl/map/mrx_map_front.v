// ============================================================================
// mrx_map_front.v : frame capture, symbol admission and space accounting
// ============================================================================

`include "mrx_defs.vh"

module mrx_map_front #(
    parameter integer FFT_LOG2_MAX = 12,
    parameter integer SLOT_W       = FFT_LOG2_MAX - 3,
    parameter integer SLOT_LIMIT   = 1 << SLOT_W
) (
    input  wire                    clk,
    input  wire                    rst_n,
    // FFT entries
    input  wire                    fft_map_valid,
    output wire                    map_fft_ready,
    input  wire [             1:0] fft_map_slot,
    input  wire [             1:0] fft_map_ant,
    input  wire [ `MRX_DESC_W-1:0] fft_map_desc,
    input  wire                    fft_map_marker,
    input  wire [          1023:0] cluster_both,
    input  wire [           511:0] pattern_both,
    // front frame towards the run stage
    input  wire                    load_run,
    input  wire                    run_count_take,
    output reg                     front_valid,
    output reg                     front_decided,
    output reg                     front_map,
    output reg                     front_emit,
    output reg  [ `MRX_DESC_W-1:0] front_desc,
    output reg  [             1:0] front_fft_slot,
    output reg                     front_marker,
    output reg  [             1:0] front_row,
    output reg  [            63:0] front_pattern,
    output wire                    front_starting,
    output wire                    count_valid,
    output wire [  FFT_LOG2_MAX:0] count_reads,
    // context of a decided frame
    output wire                    ctx_push,
    output reg  [ `MRX_DESC_W-1:0] ctx_desc,
    output wire [             1:0] ctx_ant,
    output wire                    ctx_first,
    output wire                    ctx_drop,
    output wire [      SLOT_W-1:0] ctx_slot,
    output wire [FFT_LOG2_MAX+1:0] ctx_hist_base,
    output wire [             5:0] ctx_stride,
    output wire [FFT_LOG2_MAX+3:0] ctx_rebuf_base,
    // frame close, releases and reader progress
    input  wire                    close_valid,
    input  wire [      SLOT_W-1:0] close_slot,
    input  wire [  FFT_LOG2_MAX:0] close_pilots,
    input  wire [  FFT_LOG2_MAX:0] close_data,
    input  wire                    ls_map_hist_free,
    input  wire [FFT_LOG2_MAX+3:0] eq_rebuf_rd_ptr,
    // status
    output reg  [FFT_LOG2_MAX+3:0] rebuf_wr_ptr,
    output reg  [        SLOT_W:0] slots_used,
    output reg  [      SLOT_W-1:0] next_slot,
    output reg  [FFT_LOG2_MAX+2:0] hist_used,
    output wire                    busy
);

  // --------------------------------------------------------------------------
  // Widths
  // --------------------------------------------------------------------------
  localparam integer M = FFT_LOG2_MAX;
  localparam integer RE_PTR_W = M + 4;
  localparam integer HIST_PTR_W = M + 2;
  localparam integer HIST_USED_W = M + 3;
  localparam integer COUNT_W = M + 1;
  localparam integer NUM_SLOTS = 1 << SLOT_W;
  localparam [SLOT_W:0] SLOTS_ALLOWED = SLOT_LIMIT[SLOT_W:0];

  // --------------------------------------------------------------------------
  // Descriptor helpers
  // --------------------------------------------------------------------------
  function [1:0] lowest_antenna;
    input [3:0] mask;
    begin
      if (mask[0]) lowest_antenna = 2'd0;
      else if (mask[1]) lowest_antenna = 2'd1;
      else if (mask[2]) lowest_antenna = 2'd2;
      else if (mask[3]) lowest_antenna = 2'd3;
      else lowest_antenna = 2'd0;
    end
  endfunction

  // Base-4 digits each weigh 1 modulo 3
  function [1:0] mod_three;
    input [7:0] value;
    reg [3:0] digits;
    begin
      digits = {2'd0, value[1:0]} + {2'd0, value[3:2]} + {2'd0, value[5:4]} + {2'd0, value[7:6]};
      case (digits)
        4'd0, 4'd3, 4'd6, 4'd9, 4'd12: mod_three = 2'd0;
        4'd1, 4'd4, 4'd7, 4'd10: mod_three = 2'd1;
        default: mod_three = 2'd2;
      endcase
    end
  endfunction

  function [1:0] pattern_row;
    input [7:0] burst_sym;
    input [1:0] period;
    begin
      case (period)
        2'd0: pattern_row = 2'd0;
        2'd1: pattern_row = {1'b0, burst_sym[0]};
        2'd2: pattern_row = mod_three(burst_sym);
        default: pattern_row = burst_sym[1:0];
      endcase
    end
  endfunction

  // Pilots of one row inside a cluster
  function [5:0] row_pilot_count;
    input [63:0] row_pattern;
    input [5:0] size;
    integer position;
    begin
      row_pilot_count = 6'd0;
      for (position = 0; position < 32; position = position + 1)
      if ((position < size) && row_pattern[2*position+1]) row_pilot_count = row_pilot_count + 6'd1;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Frame capture
  // --------------------------------------------------------------------------
  reg count_pending_reg;
  reg [1:0] ant_reg;
  reg first_reg;
  reg same_admitted_reg;
  reg admitted_valid_reg;
  reg [15:0] admitted_id_reg;

  wire take = fft_map_valid & map_fft_ready;
  wire [1:0] next_kind = fft_map_desc[`MRX_DESC_KIND];
  wire [1:0] next_row = pattern_row(
      fft_map_desc[`MRX_DESC_BURST_SYM], fft_map_desc[`MRX_DESC_PERIOD]
  );
  wire [255:0] next_patterns = fft_map_desc[`MRX_DESC_BANK] ? pattern_both[511:256] : pattern_both[255:0];

  assign map_fft_ready = rst_n & ~front_valid & ~count_pending_reg;

  always @(posedge clk) begin
    if (take) begin
      front_desc <= fft_map_desc;
      front_fft_slot <= fft_map_slot;
      front_marker <= fft_map_marker;
      front_row <= next_row;
      front_pattern <= next_patterns[next_row*64+:64];
      ant_reg <= fft_map_ant;
      first_reg <= (fft_map_ant == lowest_antenna(fft_map_desc[`MRX_DESC_ANT_MASK]));
      same_admitted_reg <= admitted_valid_reg &&
          (admitted_id_reg == {fft_map_desc[`MRX_DESC_FRAME], fft_map_desc[`MRX_DESC_SYMBOL]});
    end
  end

  wire [3:0] desc_log2 = front_desc[`MRX_DESC_FFT_LOG2];
  wire [1:0] desc_kind = front_desc[`MRX_DESC_KIND];
  wire [5:0] desc_size = front_desc[`MRX_DESC_CLUSTER_SIZE];
  wire [15:0] desc_id = {front_desc[`MRX_DESC_FRAME], front_desc[`MRX_DESC_SYMBOL]};
  wire desc_preamble = (desc_kind == `MRX_KIND_PREAMBLE);
  wire desc_data = (desc_kind == `MRX_KIND_DATA);
  wire [M:0] fft_size = {{M{1'b0}}, 1'b1} << desc_log2;

  // --------------------------------------------------------------------------
  // Space rules
  // --------------------------------------------------------------------------
  reg [RE_PTR_W-1:0] rebuf_used_reg;
  reg [HIST_PTR_W-1:0] hist_head_reg;
  reg [COUNT_W-1:0] open_bound_reg;
  reg close_pending_reg;

  wire [5:0] row_pilots = row_pilot_count(front_pattern, desc_size);
  wire [5:0] stride = desc_preamble ? desc_size : row_pilots;
  wire [COUNT_W-1:0] pilot_bound = desc_preamble ? fft_size : {2'b00, fft_size[M:2]};
  wire [M+4:0] rebuf_need = {4'd0, fft_size} + {1'b0, rebuf_used_reg};
  wire [M+4:0] rebuf_capacity = {{4{1'b0}}, 1'b1, {M{1'b0}}} << 3;
  wire [HIST_USED_W:0] hist_need = {1'b0, hist_used} + {{(HIST_USED_W - COUNT_W + 1) {1'b0}}, pilot_bound};
  wire [HIST_USED_W:0] hist_capacity = {{(HIST_USED_W - M) {1'b0}}, 1'b1, {M{1'b0}}} << 2;
  wire rebuf_ok = !desc_data || (rebuf_need <= rebuf_capacity);
  wire hist_ok = (slots_used < SLOTS_ALLOWED) && (hist_need <= hist_capacity);

  // --------------------------------------------------------------------------
  // Decision
  // --------------------------------------------------------------------------
  // A first frame waits until the first frame before it has closed its counts
  wire in_decide = front_valid & ~front_decided;
  wire mappable = ~front_marker & (desc_data | desc_preamble);
  wire decide_wait = in_decide & mappable & first_reg & close_pending_reg;
  wire decide = in_decide & ~decide_wait;
  wire admit = decide & mappable & first_reg & rebuf_ok & hist_ok;
  wire drop = decide & mappable & first_reg & ~(rebuf_ok & hist_ok);
  wire follow = decide & mappable & ~first_reg & same_admitted_reg;
  wire emit_marker = decide & (front_marker | drop);
  wire start_frame = admit | follow;

  always @(posedge clk) begin
    if (!rst_n) begin
      front_valid   <= 1'b0;
      front_decided <= 1'b0;
    end else begin
      if (take) begin
        front_valid   <= 1'b1;
        front_decided <= 1'b0;
      end else if (load_run) begin
        front_valid <= 1'b0;
      end
      if (decide) front_decided <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (decide) begin
      front_map  <= start_frame;
      front_emit <= emit_marker;
    end
  end

  // --------------------------------------------------------------------------
  // RE count of the front frame
  // --------------------------------------------------------------------------
  wire count_needed = ~fft_map_marker &
      ((next_kind == `MRX_KIND_DATA) | (next_kind == `MRX_KIND_PREAMBLE));

  mrx_map_counter #(
      .FFT_LOG2_MAX(FFT_LOG2_MAX)
  ) u_counter (
      .clk               (clk),
      .rst_n             (rst_n),
      .start             (take),
      .start_bank        (fft_map_desc[`MRX_DESC_BANK]),
      .start_num_clusters(fft_map_desc[`MRX_DESC_NUM_CLUSTERS]),
      .start_cluster_size(fft_map_desc[`MRX_DESC_CLUSTER_SIZE]),
      .cluster_both      (cluster_both),
      .count_valid       (count_valid),
      .count_reads       (count_reads)
  );

  // The count belongs to the frame taken last until the run stage has it
  always @(posedge clk) begin
    if (!rst_n) count_pending_reg <= 1'b0;
    else if (take) count_pending_reg <= count_needed;
    else if (run_count_take | (load_run & (~front_map | count_valid))) count_pending_reg <= 1'b0;
  end

  // --------------------------------------------------------------------------
  // Slot counts
  // --------------------------------------------------------------------------
  // Closed pilot counts are kept per slot number and read back when the slot
  // is released. Releases are applied one at a time, late by the RAM read, so
  // the rules above see the space a little longer than it is held. The RAM
  // writes a cycle after close_valid, which holds the gate open.
  reg [SLOT_W-1:0] oldest_slot_reg;
  reg [SLOT_W:0] release_pending_reg;
  reg [2:0] release_stage_reg;
  reg count_write_reg;
  wire [COUNT_W-1:0] released_count;

  wire release_issue = (release_pending_reg != {(SLOT_W + 1) {1'b0}}) & (release_stage_reg == 3'd0);
  wire release_apply = release_stage_reg[2];

  mrx_ram_1r1w #(
      .DATA_W(COUNT_W),
      .DEPTH (NUM_SLOTS),
      .ADDR_W(SLOT_W)
  ) u_slot_counts (
      .clk      (clk),
      .wr_enable(close_valid),
      .wr_addr  (close_slot),
      .wr_data  (close_pilots),
      .rd_enable(release_issue),
      .rd_addr  (oldest_slot_reg),
      .rd_data  (released_count)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      release_stage_reg <= 3'd0;
      count_write_reg   <= 1'b0;
    end else begin
      release_stage_reg <= {release_stage_reg[1:0], release_issue};
      count_write_reg   <= close_valid;
    end
  end

  // --------------------------------------------------------------------------
  // Admission state
  // --------------------------------------------------------------------------
  wire [HIST_USED_W-1:0] hist_added = admit ? {{(HIST_USED_W - COUNT_W) {1'b0}}, pilot_bound} :
      close_valid ? {{(HIST_USED_W - COUNT_W) {1'b0}}, close_pilots} -
      {{(HIST_USED_W - COUNT_W) {1'b0}}, open_bound_reg} : {HIST_USED_W{1'b0}};
  wire [HIST_USED_W-1:0] hist_removed = release_apply ?
      {{(HIST_USED_W - COUNT_W) {1'b0}}, released_count} : {HIST_USED_W{1'b0}};
  wire [SLOT_W:0] release_added = {{SLOT_W{1'b0}}, ls_map_hist_free};
  wire [SLOT_W:0] release_taken = {{SLOT_W{1'b0}}, release_apply};

  // Follows every pointer update, so a decision never sees a count older than a cycle
  wire [RE_PTR_W-1:0] rebuf_wr_ptr_next = close_valid ?
      rebuf_wr_ptr + {3'd0, close_data} : rebuf_wr_ptr;

  always @(posedge clk) begin
    rebuf_used_reg <= rebuf_wr_ptr_next - eq_rebuf_rd_ptr;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rebuf_wr_ptr        <= {RE_PTR_W{1'b0}};
      slots_used          <= {(SLOT_W + 1) {1'b0}};
      next_slot           <= {SLOT_W{1'b0}};
      oldest_slot_reg     <= {SLOT_W{1'b0}};
      release_pending_reg <= {(SLOT_W + 1) {1'b0}};
      hist_used           <= {HIST_USED_W{1'b0}};
      hist_head_reg       <= {HIST_PTR_W{1'b0}};
      admitted_valid_reg  <= 1'b0;
      close_pending_reg   <= 1'b0;
    end else begin
      hist_used           <= hist_used + hist_added - hist_removed;
      slots_used          <= slots_used + {{SLOT_W{1'b0}}, admit} - release_taken;
      release_pending_reg <= release_pending_reg + release_added - release_taken;
      if (release_apply) oldest_slot_reg <= oldest_slot_reg + {{(SLOT_W - 1) {1'b0}}, 1'b1};

      if (admit) begin
        next_slot          <= next_slot + {{(SLOT_W - 1) {1'b0}}, 1'b1};
        admitted_valid_reg <= 1'b1;
        close_pending_reg  <= 1'b1;
      end

      if (drop) admitted_valid_reg <= 1'b0;

      if (close_valid) begin
        close_pending_reg <= 1'b0;
        hist_head_reg     <= hist_head_reg + {1'b0, close_pilots};
        rebuf_wr_ptr      <= rebuf_wr_ptr_next;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Symbol context
  // --------------------------------------------------------------------------
  reg [RE_PTR_W-1:0] sym_rebuf_base_reg;
  reg [HIST_PTR_W-1:0] sym_hist_base_reg;
  reg [SLOT_W-1:0] sym_slot_reg;

  always @(posedge clk) begin
    if (admit) begin
      sym_rebuf_base_reg <= rebuf_wr_ptr;
      sym_hist_base_reg  <= hist_head_reg;
      sym_slot_reg       <= next_slot;
      admitted_id_reg    <= desc_id;
      open_bound_reg     <= pilot_bound;
    end
  end

  always @(*) begin
    ctx_desc = front_desc;
    if (emit_marker) ctx_desc[`MRX_DESC_DROP] = 1'b1;
  end

  assign front_starting = start_frame;
  assign ctx_push = start_frame | emit_marker;
  assign ctx_ant = ant_reg;
  assign ctx_first = first_reg;
  assign ctx_drop = drop;
  assign ctx_slot = admit ? next_slot : sym_slot_reg;
  assign ctx_hist_base = admit ? hist_head_reg : sym_hist_base_reg;
  assign ctx_stride = stride;
  assign ctx_rebuf_base = admit ? rebuf_wr_ptr : sym_rebuf_base_reg;

  assign busy = front_valid | count_pending_reg | (release_pending_reg != {(SLOT_W + 1) {1'b0}}) |
      (release_stage_reg != 3'd0) | count_write_reg;

endmodule
