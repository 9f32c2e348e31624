// ============================================================================
// mrx_map.v : RE mapper, data RE buffer and symbol admission
// ============================================================================

`include "mrx_defs.vh"

module mrx_map #(
    parameter integer NUM_ANT      = 4,
    parameter integer NUM_LAYER    = 2,
    parameter integer FFT_LOG2_MAX = 12,
    parameter integer SLOT_W       = FFT_LOG2_MAX - 3,
    parameter integer SLOT_LIMIT   = 15
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    scan_enable,
    /* verilator lint_off UNUSEDSIGNAL */
    // No control word is defined for this unit
    input  wire [       16*32-1:0] cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [       16*32-1:0] sts,
    output wire [            31:0] events,
    output wire [             0:0] gate_en,
    // table bus
    input  wire                    tbl_req_valid,
    input  wire                    tbl_req_write,
    input  wire                    tbl_req_bank,
    input  wire [             5:0] tbl_req_id,
    input  wire [            13:0] tbl_req_addr,
    input  wire [            31:0] tbl_req_wdata,
    output wire                    tbl_rsp_valid,
    output wire [            31:0] tbl_rsp_rdata,
    // FFT output slots
    input  wire                    fft_map_valid,
    output wire                    map_fft_ready,
    input  wire [             1:0] fft_map_slot,
    input  wire [             1:0] fft_map_ant,
    input  wire [ `MRX_DESC_W-1:0] fft_map_desc,
    input  wire                    fft_map_marker,
    /* verilator lint_off UNUSEDSIGNAL */
    // The frame exponent is not needed by the mapper
    input  wire [             4:0] fft_map_exp,
    /* verilator lint_on UNUSEDSIGNAL */
    output reg                     map_fft_done,
    output reg  [  FFT_LOG2_MAX:0] map_fft_left,
    output wire                    map_fft_rd_en,
    output wire [             1:0] map_fft_rd_slot,
    output wire [FFT_LOG2_MAX-1:0] map_fft_rd_addr,
    input  wire [            31:0] fft_map_rd_data,
    // layout check
    input  wire                    chk_bank,
    input  wire [             5:0] chk_cluster_size,
    output wire                    map_chk_ok,
    // data RE buffer read port
    input  wire                    eq_rebuf_rd_en,
    input  wire [FFT_LOG2_MAX+2:0] eq_rebuf_rd_addr,
    input  wire [FFT_LOG2_MAX+3:0] eq_rebuf_rd_ptr,
    output wire [  32*NUM_ANT-1:0] map_rebuf_rd_data,
    // link to mrx_ls
    output wire                    map_ls_valid,
    output wire [             1:0] map_ls_type,
    output wire [             1:0] map_ls_ant,
    output wire [ `MRX_DESC_W-1:0] map_ls_desc,
    output wire                    map_ls_first,
    output wire [      SLOT_W-1:0] map_ls_slot,
    output wire [FFT_LOG2_MAX+1:0] map_ls_base,
    output wire [             5:0] map_ls_stride,
    output wire                    map_ls_layer,
    output wire [             2:0] map_ls_seq,
    output wire [            31:0] map_ls_data,
    input  wire                    ls_map_hist_free
);

  // --------------------------------------------------------------------------
  // Widths and encodings
  // --------------------------------------------------------------------------
  localparam integer M = FFT_LOG2_MAX;
  localparam integer RE_PTR_W = M + 4;
  localparam integer HIST_PTR_W = M + 2;
  localparam integer HIST_USED_W = M + 3;
  localparam integer SLOT_COUNT_W = M + 1;
  localparam integer SEQ_ADDR_W = 1 + 2 + M - 3;
  localparam integer SEQ_W = 24 * NUM_LAYER;
  localparam integer NUM_SLOTS = SLOT_LIMIT;
  localparam [3:0] LAST_SLOT = SLOT_LIMIT[3:0] - 4'd1;
  localparam integer STAGE_LEVEL_W = 4;
  localparam [2:0] START_LEVEL = 3'd4;

  localparam [1:0] TOKEN_START = 2'd1;
  localparam [1:0] TOKEN_END = 2'd2;
  localparam [1:0] TOKEN_MARKER = 2'd3;

  localparam [1:0] R_IDLE = 2'd0;
  localparam [1:0] R_WAIT = 2'd1;
  localparam [1:0] R_READ = 2'd2;
  localparam [1:0] R_END = 2'd3;

  // --------------------------------------------------------------------------
  // Clock gate
  // --------------------------------------------------------------------------
  wire gated_clk;
  wire gate_enable;

  mrx_clock_gate u_gate (
      .clk        (clk),
      .enable     (gate_enable),
      .test_enable(scan_enable),
      .gated_clk  (gated_clk)
  );

  assign gate_en[0] = gate_enable;

  // --------------------------------------------------------------------------
  // Front frame capture
  // --------------------------------------------------------------------------
  // The front holds the next frame, decided and scanned while the run stage
  // still reads the frame before it.
  reg front_valid_reg;
  reg count_pending_reg;
  wire take = fft_map_valid & map_fft_ready;
  wire load_run;

  assign map_fft_ready = rst_n & ~front_valid_reg & ~count_pending_reg;

  // --------------------------------------------------------------------------
  // Tables and layout check
  // --------------------------------------------------------------------------
  wire tables_busy;
  wire [1023:0] cluster_both;
  wire [511:0] pattern_both;
  wire seq_rd_en;
  wire [SEQ_ADDR_W-1:0] seq_rd_addr;
  wire [SEQ_W-1:0] seq_rd_data;

  mrx_map_tables #(
      .NUM_LAYER   (NUM_LAYER),
      .FFT_LOG2_MAX(FFT_LOG2_MAX),
      .SEQ_ADDR_W  (SEQ_ADDR_W)
  ) u_tables (
      .clk          (gated_clk),
      .rst_n        (rst_n),
      .tbl_req_valid(tbl_req_valid),
      .tbl_req_write(tbl_req_write),
      .tbl_req_bank (tbl_req_bank),
      .tbl_req_id   (tbl_req_id),
      .tbl_req_addr (tbl_req_addr),
      .tbl_req_wdata(tbl_req_wdata),
      .tbl_rsp_valid(tbl_rsp_valid),
      .tbl_rsp_rdata(tbl_rsp_rdata),
      .busy         (tables_busy),
      .cluster_both (cluster_both),
      .pattern_both (pattern_both),
      .seq_rd_en    (seq_rd_en),
      .seq_rd_addr  (seq_rd_addr),
      .seq_rd_data  (seq_rd_data)
  );

  // The check runs on clk because mrx_ctl asks while the unit may be idle
  mrx_map_check #(
      .NUM_LAYER(NUM_LAYER)
  ) u_check (
      .clk             (clk),
      .rst_n           (rst_n),
      .pattern_both    (pattern_both),
      .chk_bank        (chk_bank),
      .chk_cluster_size(chk_cluster_size),
      .chk_ok          (map_chk_ok)
  );

  // --------------------------------------------------------------------------
  // Descriptor fields
  // --------------------------------------------------------------------------
  reg  [`MRX_DESC_W-1:0] desc_reg;

  wire [            3:0] desc_log2 = desc_reg[`MRX_DESC_FFT_LOG2];
  wire [            1:0] desc_kind = desc_reg[`MRX_DESC_KIND];
  wire [            5:0] desc_size = desc_reg[`MRX_DESC_CLUSTER_SIZE];
  wire [           15:0] desc_id = {desc_reg[`MRX_DESC_FRAME], desc_reg[`MRX_DESC_SYMBOL]};
  wire                   desc_preamble = (desc_kind == `MRX_KIND_PREAMBLE);
  wire                   desc_data = (desc_kind == `MRX_KIND_DATA);
  wire [            M:0] fft_size = {{M{1'b0}}, 1'b1} << desc_log2;

  wire [            1:0] next_kind = fft_map_desc[`MRX_DESC_KIND];
  wire [            3:0] angle_shift = 4'd12 - fft_map_desc[`MRX_DESC_FFT_LOG2];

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

  wire [1:0] next_row = pattern_row(
      fft_map_desc[`MRX_DESC_BURST_SYM], fft_map_desc[`MRX_DESC_PERIOD]
  );
  wire [255:0] next_patterns = fft_map_desc[`MRX_DESC_BANK] ? pattern_both[511:256] : pattern_both[255:0];

  reg [1:0] slot_reg;
  reg [1:0] ant_reg;
  reg marker_reg;
  reg first_reg;
  reg same_admitted_reg;
  reg [1:0] row_reg;
  reg [63:0] row_pattern_reg;
  reg rotate_reg;
  reg [3:0] angle_shift_reg;
  reg [RE_PTR_W-1:0] rebuf_used_reg;
  reg [RE_PTR_W-1:0] rebuf_wr_ptr_reg;
  reg admitted_valid_reg;
  reg [15:0] admitted_id_reg;

  always @(posedge gated_clk) begin
    if (take) begin
      desc_reg <= fft_map_desc;
      slot_reg <= fft_map_slot;
      ant_reg <= fft_map_ant;
      marker_reg <= fft_map_marker;
      first_reg <= (fft_map_ant == lowest_antenna(fft_map_desc[`MRX_DESC_ANT_MASK]));
      same_admitted_reg <= admitted_valid_reg &&
          (admitted_id_reg == {fft_map_desc[`MRX_DESC_FRAME], fft_map_desc[`MRX_DESC_SYMBOL]});
      row_reg <= next_row;
      row_pattern_reg <= next_patterns[next_row*64+:64];
      rotate_reg <= (fft_map_desc[`MRX_DESC_STEP_ACC] != 4'd0);
      angle_shift_reg <= angle_shift;
    end
  end

  // --------------------------------------------------------------------------
  // Admission state
  // --------------------------------------------------------------------------
  reg [3:0] slots_used_reg;
  reg [3:0] next_slot_reg;
  reg [3:0] oldest_slot_reg;
  reg [HIST_USED_W-1:0] hist_used_reg;
  reg [HIST_PTR_W-1:0] hist_head_reg;
  reg [SLOT_COUNT_W-1:0] slot_count_reg[0:NUM_SLOTS-1];
  reg [RE_PTR_W-1:0] sym_rebuf_base_reg;
  reg [HIST_PTR_W-1:0] sym_hist_base_reg;
  reg [3:0] sym_slot_reg;
  reg close_pending_reg;
  reg [31:0] frames_count_reg;
  reg [31:0] drops_count_reg;

  wire [5:0] row_pilots = row_pilot_count(row_pattern_reg, desc_size);
  wire [5:0] stride = desc_preamble ? desc_size : row_pilots;
  wire [SLOT_COUNT_W-1:0] pilot_bound = desc_preamble ? fft_size : {2'b00, fft_size[M:2]};
  wire [M+4:0] rebuf_need = {4'd0, fft_size} + {1'b0, rebuf_used_reg};
  wire [M+4:0] rebuf_capacity = {{4{1'b0}}, 1'b1, {M{1'b0}}} << 3;
  wire [  HIST_USED_W:0] hist_need = {1'b0, hist_used_reg} +
      {{(HIST_USED_W - SLOT_COUNT_W + 1) {1'b0}}, pilot_bound};
  wire [HIST_USED_W:0] hist_capacity = {{(HIST_USED_W - M) {1'b0}}, 1'b1, {M{1'b0}}} << 2;
  wire rebuf_ok = !desc_data || (rebuf_need <= rebuf_capacity);
  wire hist_ok = (slots_used_reg < NUM_SLOTS[3:0]) && (hist_need <= hist_capacity);

  // A first frame waits until the first frame before it has closed its counts
  reg front_decided_reg;
  wire in_decide = front_valid_reg & ~front_decided_reg;
  wire mappable = ~marker_reg & (desc_data | desc_preamble);
  wire decide_wait = in_decide & mappable & first_reg & close_pending_reg;
  wire decide = in_decide & ~decide_wait;
  wire admit = decide & mappable & first_reg & rebuf_ok & hist_ok;
  wire drop = decide & mappable & first_reg & ~(rebuf_ok & hist_ok);
  wire follow = decide & mappable & ~first_reg & same_admitted_reg;
  wire emit_marker = decide & (marker_reg | drop);
  wire start_frame = admit | follow;

  wire close_valid;
  wire [3:0] close_slot;
  wire [M:0] close_pilots;
  wire [M:0] close_data;
  wire release_slot = ls_map_hist_free & (slots_used_reg != 4'd0);
  wire [SLOT_COUNT_W-1:0] released_count = slot_count_reg[oldest_slot_reg];
  wire [SLOT_COUNT_W-1:0] close_bound = slot_count_reg[close_slot];
  wire [HIST_USED_W-1:0] hist_added = admit ? {{(HIST_USED_W - SLOT_COUNT_W) {1'b0}}, pilot_bound} :
      close_valid ? {{(HIST_USED_W - SLOT_COUNT_W) {1'b0}}, close_pilots} -
      {{(HIST_USED_W - SLOT_COUNT_W) {1'b0}}, close_bound} : {HIST_USED_W{1'b0}};
  wire [HIST_USED_W-1:0] hist_removed = release_slot ?
      {{(HIST_USED_W - SLOT_COUNT_W) {1'b0}}, released_count} : {HIST_USED_W{1'b0}};

  // Follows every pointer update, so a decision never sees a count older than a cycle
  wire [RE_PTR_W-1:0] rebuf_wr_ptr_next = close_valid ?
      rebuf_wr_ptr_reg + {3'd0, close_data} : rebuf_wr_ptr_reg;

  always @(posedge gated_clk) begin
    rebuf_used_reg <= rebuf_wr_ptr_next - eq_rebuf_rd_ptr;
  end

  integer slot;
  always @(posedge gated_clk) begin
    if (!rst_n) begin
      rebuf_wr_ptr_reg   <= {RE_PTR_W{1'b0}};
      slots_used_reg     <= 4'd0;
      next_slot_reg      <= 4'd0;
      oldest_slot_reg    <= 4'd0;
      hist_used_reg      <= {HIST_USED_W{1'b0}};
      hist_head_reg      <= {HIST_PTR_W{1'b0}};
      admitted_valid_reg <= 1'b0;
      close_pending_reg  <= 1'b0;
      frames_count_reg   <= 32'd0;
      drops_count_reg    <= 32'd0;
      for (slot = 0; slot < NUM_SLOTS; slot = slot + 1)
      slot_count_reg[slot] <= {SLOT_COUNT_W{1'b0}};
    end else begin
      hist_used_reg  <= hist_used_reg + hist_added - hist_removed;
      slots_used_reg <= slots_used_reg + {3'd0, admit} - {3'd0, release_slot};
      if (release_slot)
        oldest_slot_reg <= (oldest_slot_reg == LAST_SLOT) ? 4'd0 : oldest_slot_reg + 4'd1;

      if (admit) begin
        next_slot_reg                 <= (next_slot_reg == LAST_SLOT) ? 4'd0 : next_slot_reg + 4'd1;
        slot_count_reg[next_slot_reg] <= pilot_bound;
        admitted_valid_reg            <= 1'b1;
        close_pending_reg             <= 1'b1;
      end

      if (drop) begin
        admitted_valid_reg <= 1'b0;
        drops_count_reg    <= drops_count_reg + 32'd1;
      end

      if (close_valid) begin
        close_pending_reg          <= 1'b0;
        slot_count_reg[close_slot] <= close_pilots;
        hist_head_reg              <= hist_head_reg + {1'b0, close_pilots};
        rebuf_wr_ptr_reg           <= rebuf_wr_ptr_next;
      end

      if (map_fft_done) frames_count_reg <= frames_count_reg + 32'd1;
    end
  end

  always @(posedge gated_clk) begin
    if (admit) begin
      sym_rebuf_base_reg <= rebuf_wr_ptr_reg;
      sym_hist_base_reg  <= hist_head_reg;
      sym_slot_reg       <= next_slot_reg;
      admitted_id_reg    <= desc_id;
    end
  end

  // --------------------------------------------------------------------------
  // Front decision
  // --------------------------------------------------------------------------
  reg front_map_reg;
  reg front_emit_reg;
  reg front_scan_reg;
  reg front_tag_reg;

  always @(posedge gated_clk) begin
    if (!rst_n) begin
      front_valid_reg   <= 1'b0;
      front_decided_reg <= 1'b0;
    end else begin
      if (take) begin
        front_valid_reg   <= 1'b1;
        front_decided_reg <= 1'b0;
      end else if (load_run) begin
        front_valid_reg <= 1'b0;
      end
      if (decide) front_decided_reg <= 1'b1;
    end
  end

  always @(posedge gated_clk) begin
    if (decide) begin
      front_map_reg  <= start_frame;
      front_emit_reg <= emit_marker;
    end
  end

  // --------------------------------------------------------------------------
  // RE count of the front frame
  // --------------------------------------------------------------------------
  wire       count_valid;
  wire [M:0] count_reads;
  wire       count_needed = ~fft_map_marker &
      ((next_kind == `MRX_KIND_DATA) | (next_kind == `MRX_KIND_PREAMBLE));
  wire       run_count_take;

  mrx_map_counter #(
      .FFT_LOG2_MAX(FFT_LOG2_MAX)
  ) u_counter (
      .clk               (gated_clk),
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
  always @(posedge gated_clk) begin
    if (!rst_n) count_pending_reg <= 1'b0;
    else if (take) count_pending_reg <= count_needed;
    else if (run_count_take | (load_run & (~front_map_reg | count_valid))) count_pending_reg <= 1'b0;
  end

  // --------------------------------------------------------------------------
  // Cluster scan
  // --------------------------------------------------------------------------
  reg  [1:0] run_state_reg;
  reg        run_map_reg;
  reg        run_scan_reg;
  reg        run_tag_reg;
  reg  [5:0] run_size_reg;
  reg [11:0] run_first_sc_reg;
  reg  [9:0] run_num_clusters_reg;
  reg        run_bank_reg;

  wire        finder_valid;
  wire [11:0] finder_sc;
  wire        finder_tag;
  wire [ 2:0] finder_level;
  wire        finder_scanning;
  wire        finder_scan_tag;
  wire        finder_idle;
  wire        run_needs_scan = (run_state_reg != R_IDLE) & run_map_reg & ~run_scan_reg;
  wire        front_needs_scan = front_valid_reg & front_decided_reg & front_map_reg & ~front_scan_reg;
  wire        scan_run = finder_idle & run_needs_scan;
  wire        scan_front = finder_idle & ~run_needs_scan & front_needs_scan;
  wire        finder_start = scan_run | scan_front;
  wire        issue_head;
  wire        pop_cluster;

  mrx_map_finder u_finder (
      .clk               (gated_clk),
      .rst_n             (rst_n),
      .start             (finder_start),
      .start_bank        (scan_run ? run_bank_reg : desc_reg[`MRX_DESC_BANK]),
      .start_num_clusters(scan_run ? run_num_clusters_reg : desc_reg[`MRX_DESC_NUM_CLUSTERS]),
      .start_cluster_size(scan_run ? run_size_reg : desc_size),
      .start_first_sc    (scan_run ? run_first_sc_reg : desc_reg[`MRX_DESC_FIRST_SC]),
      .cluster_both      (cluster_both),
      .m_valid           (finder_valid),
      .m_ready           (pop_cluster),
      .m_first_sc        (finder_sc),
      .m_tag             (finder_tag),
      .level             (finder_level),
      .scanning          (finder_scanning),
      .tag               (finder_scan_tag),
      .idle              (finder_idle)
  );

  always @(posedge gated_clk) begin
    if (take) front_scan_reg <= 1'b0;
    else if (scan_front) front_scan_reg <= 1'b1;
    if (scan_front) front_tag_reg <= ~finder_scan_tag;
  end

  // --------------------------------------------------------------------------
  // Run stage
  // --------------------------------------------------------------------------
  // A frame's reads start only when four of its clusters wait or its scan has
  // ended. The queue then stays ahead of the reads, so a frame is read without
  // a gap and map_fft_left is exact.
  reg        [     3:0] run_log2;
  reg        [     3:0] run_step;
  reg                   run_preamble;
  reg                   run_pre_layer;
  reg        [     1:0] run_slot_reg;
  reg        [     1:0] run_row_reg;
  reg        [    63:0] run_pattern_reg;
  reg                   run_rotate_reg;
  reg        [     3:0] run_angle_shift_reg;
  reg                   run_count_valid_reg;
  reg        [     M:0] run_reads_reg;
  reg        [     M:0] left_reg;
  reg                   done_next;

  wire                  in_idle = (run_state_reg == R_IDLE);
  wire                  in_wait = (run_state_reg == R_WAIT);
  wire                  in_read = (run_state_reg == R_READ);
  wire                  in_end = (run_state_reg == R_END);
  wire                  run_scan_ended = run_scan_reg & ~(finder_scanning & (finder_scan_tag == run_tag_reg));
  wire                  clusters_ready = run_scan_ended | (finder_level >= START_LEVEL);
  wire                  read_go = in_wait & run_count_valid_reg & run_scan_reg & clusters_ready;
  wire                  no_reads = (run_reads_reg == {(M + 1) {1'b0}});

  assign load_run = in_idle & front_valid_reg & front_decided_reg;
  assign run_count_take = (run_state_reg != R_IDLE) & run_map_reg & ~run_count_valid_reg & count_valid;

  always @(posedge gated_clk) begin
    if (!rst_n) begin
      run_state_reg <= R_IDLE;
      run_map_reg   <= 1'b0;
      run_scan_reg  <= 1'b0;
      run_count_valid_reg <= 1'b0;
    end else begin
      case (run_state_reg)
        R_IDLE: if (load_run && front_map_reg) run_state_reg <= R_WAIT;
        R_WAIT: if (read_go) run_state_reg <= no_reads ? R_END : R_READ;
        R_READ: if (left_reg == {{M{1'b0}}, 1'b1}) run_state_reg <= R_END;
        default: run_state_reg <= R_IDLE;
      endcase

      if (load_run) begin
        run_map_reg         <= front_map_reg;
        run_scan_reg        <= front_scan_reg | scan_front;
        run_count_valid_reg <= front_map_reg & count_valid;
      end else begin
        if (scan_run) run_scan_reg <= 1'b1;
        if (run_count_take) run_count_valid_reg <= 1'b1;
      end
    end
  end

  always @(posedge gated_clk) begin
    if (load_run) begin
      run_log2             <= desc_log2;
      run_step             <= desc_reg[`MRX_DESC_STEP_ACC];
      run_preamble         <= desc_preamble;
      run_pre_layer        <= desc_reg[`MRX_DESC_PRE_LAYER];
      run_slot_reg         <= slot_reg;
      run_row_reg          <= row_reg;
      run_pattern_reg      <= row_pattern_reg;
      run_rotate_reg       <= rotate_reg;
      run_angle_shift_reg  <= angle_shift_reg;
      run_size_reg         <= desc_size;
      run_first_sc_reg     <= desc_reg[`MRX_DESC_FIRST_SC];
      run_num_clusters_reg <= desc_reg[`MRX_DESC_NUM_CLUSTERS];
      run_bank_reg         <= desc_reg[`MRX_DESC_BANK];
      run_tag_reg          <= scan_front ? ~finder_scan_tag : front_tag_reg;
    end else if (scan_run) begin
      run_tag_reg <= ~finder_scan_tag;
    end
    if (load_run | run_count_take) run_reads_reg <= count_reads;
    if (read_go) left_reg <= run_reads_reg;
    else if (in_read) left_reg <= left_reg - {{M{1'b0}}, 1'b1};
  end

  // A slot is released with the last read, or at once when nothing is read
  always @(*) begin
    done_next = 1'b0;
    if (load_run && !front_map_reg && !marker_reg) done_next = 1'b1;
    if (read_go && no_reads) done_next = 1'b1;
    if (in_read && left_reg == {{M{1'b0}}, 1'b1}) done_next = 1'b1;
  end

  always @(posedge gated_clk) begin
    if (!rst_n) begin
      map_fft_done <= 1'b0;
      map_fft_left <= {(M + 1) {1'b0}};
    end else begin
      map_fft_done <= done_next;
      map_fft_left <= in_read ? left_reg : {(M + 1) {1'b0}};
    end
  end

  // --------------------------------------------------------------------------
  // RE issue
  // --------------------------------------------------------------------------
  reg cur_valid_reg;
  reg [11:0] cur_sc_reg;
  reg [4:0] cur_pos_reg;

  wire head_ours = finder_valid & (finder_tag == run_tag_reg);
  wire issue_cur = in_read & cur_valid_reg;
  wire cluster_end = (cur_pos_reg == run_size_reg[4:0] - 5'd1);
  wire issue = issue_head | issue_cur;

  assign issue_head  = in_read & ~cur_valid_reg & head_ours;
  assign pop_cluster = issue_head | (issue_cur & cluster_end & head_ours);

  wire [11:0] issue_sc = issue_head ? finder_sc : cur_sc_reg;
  wire [4:0] issue_pos = issue_head ? 5'd0 : cur_pos_reg;
  wire [1:0] issue_type = run_preamble ? {1'b1, run_pre_layer} :
      run_pattern_reg[2*issue_pos+:2];
  /* verilator lint_off UNUSEDSIGNAL */
  // Subcarriers of the small build fit in FFT_LOG2_MAX bits, so bit 11 is unused there
  wire [11:0] issue_bin = issue_sc ^ (12'd1 << (run_log2 - 4'd1));
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge gated_clk) begin
    if (!rst_n) begin
      cur_valid_reg <= 1'b0;
    end else begin
      if (issue_head) cur_valid_reg <= 1'b1;
      else if (issue_cur & cluster_end) cur_valid_reg <= head_ours;
    end
  end

  always @(posedge gated_clk) begin
    if (issue_head) begin
      cur_sc_reg  <= finder_sc + 12'd1;
      cur_pos_reg <= 5'd1;
    end else if (issue_cur & cluster_end) begin
      cur_sc_reg  <= finder_sc;
      cur_pos_reg <= 5'd0;
    end else if (issue_cur) begin
      cur_sc_reg  <= cur_sc_reg + 12'd1;
      cur_pos_reg <= cur_pos_reg + 5'd1;
    end
  end

  // Pilot sequence words are read only when the word changes
  wire [SEQ_ADDR_W-1:0] issue_seq_addr = {run_bank_reg, run_row_reg, issue_sc[M-1:3]};
  reg seq_last_valid_reg;
  reg [SEQ_ADDR_W-1:0] seq_last_addr_reg;
  wire seq_fresh = ~seq_last_valid_reg | (issue_seq_addr != seq_last_addr_reg);
  wire seq_write_request = tbl_req_valid & tbl_req_write & (tbl_req_id == `MRX_TBL_PILOT_SEQ);

  always @(posedge gated_clk) begin
    if (!rst_n) seq_last_valid_reg <= 1'b0;
    else if (seq_write_request) seq_last_valid_reg <= 1'b0;
    else if (issue) seq_last_valid_reg <= 1'b1;
  end

  always @(posedge gated_clk) begin
    if (issue) seq_last_addr_reg <= issue_seq_addr;
  end

  // --------------------------------------------------------------------------
  // Pipeline: A read, B angle, C data, D products, E sums, F rounded
  // --------------------------------------------------------------------------
  reg          a_valid_reg;
  reg          a_token_reg;
  reg          a_seq_read_reg;
  reg [SEQ_ADDR_W-1:0] a_seq_addr_reg;
  reg          a_rotate_reg;
  reg          b_rotate_reg;
  reg          b_seq_read_reg;
  reg          c_rotate_reg;
  reg          c_seq_read_reg;
  reg [SEQ_W-1:0] seq_hold_reg;
  wire [SEQ_W-1:0] seq_word;
  wire c_layer;
  reg  [  1:0] a_kind_reg;
  reg  [M-1:0] a_bin_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [ 11:0] a_sc_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg          b_valid_reg;
  reg          b_token_reg;
  reg  [  1:0] b_kind_reg;
  reg  [  2:0] b_sc_low_reg;
  reg  [ 11:0] b_angle_reg;
  reg          c_valid_reg;
  reg          c_token_reg;
  reg  [  1:0] c_kind_reg;
  reg  [  2:0] c_sc_low_reg;
  reg          d_valid_reg;
  reg          d_token_reg;
  reg  [  1:0] d_kind_reg;
  reg  [  2:0] d_seq_reg;
  reg          e_valid_reg;
  reg          e_token_reg;
  reg  [  1:0] e_kind_reg;
  reg  [  2:0] e_seq_reg;
  reg          f_valid_reg;
  reg          f_token_reg;
  reg  [  1:0] f_kind_reg;
  reg  [  2:0] f_seq_reg;
  wire [ 31:0] f_data;

  // START and MARKER tokens enter when a frame reaches the run stage, END after its last RE
  wire         inject_start = load_run & front_map_reg;
  wire         inject_marker = load_run & front_emit_reg;
  wire         inject_end = in_end;
  wire         inject = inject_start | inject_marker | inject_end;
  wire [  1:0] inject_kind = inject_start ? TOKEN_START : inject_marker ? TOKEN_MARKER : TOKEN_END;

  always @(posedge gated_clk) begin
    if (!rst_n) begin
      a_valid_reg <= 1'b0;
      b_valid_reg <= 1'b0;
      c_valid_reg <= 1'b0;
      d_valid_reg <= 1'b0;
      e_valid_reg <= 1'b0;
      f_valid_reg <= 1'b0;
    end else begin
      a_valid_reg <= issue | inject;
      b_valid_reg <= a_valid_reg;
      c_valid_reg <= b_valid_reg;
      d_valid_reg <= c_valid_reg;
      e_valid_reg <= d_valid_reg;
      f_valid_reg <= e_valid_reg;
    end
  end

  always @(posedge gated_clk) begin
    a_token_reg    <= inject;
    a_kind_reg     <= inject ? inject_kind : issue_type;
    a_seq_read_reg <= issue & seq_fresh;
    a_rotate_reg   <= run_rotate_reg;
    if (issue) begin
      a_sc_reg       <= issue_sc;
      a_bin_reg      <= issue_bin[M-1:0];
      a_seq_addr_reg <= issue_seq_addr;
    end
  end

  assign map_fft_rd_en   = a_valid_reg & ~a_token_reg;
  assign map_fft_rd_slot = run_slot_reg;
  assign map_fft_rd_addr = a_bin_reg;
  assign seq_rd_en       = a_valid_reg & ~a_token_reg & a_seq_read_reg;
  assign seq_rd_addr     = a_seq_addr_reg;

  // Only the angle modulo one turn is kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [16:0] ramp_product = $signed({{(13 - M) {1'b0}}, a_bin_reg}) * $signed(run_step);
  wire        [16:0] ramp_negated = -ramp_product;
  wire        [16:0] ramp_scaled = ramp_negated << run_angle_shift_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  assign seq_word = c_seq_read_reg ? seq_rd_data : seq_hold_reg;
  assign c_layer  = (NUM_LAYER > 1) & c_kind_reg[0];

  always @(posedge gated_clk) begin
    b_token_reg  <= a_token_reg;
    b_kind_reg   <= a_kind_reg;
    b_sc_low_reg <= a_sc_reg[2:0];
    b_angle_reg  <= ramp_scaled[11:0];
    c_token_reg  <= b_token_reg;
    c_kind_reg   <= b_kind_reg;
    c_sc_low_reg <= b_sc_low_reg;
    b_rotate_reg <= a_rotate_reg;
    c_rotate_reg <= b_rotate_reg;
    b_seq_read_reg <= a_valid_reg & ~a_token_reg & a_seq_read_reg;
    c_seq_read_reg <= b_seq_read_reg;
    if (c_seq_read_reg) seq_hold_reg <= seq_rd_data;
    d_token_reg  <= c_token_reg;
    d_kind_reg   <= c_kind_reg;
    d_seq_reg    <= seq_word[24*c_layer+3*c_sc_low_reg+:3];
    e_token_reg  <= d_token_reg;
    e_kind_reg   <= d_kind_reg;
    e_seq_reg    <= d_seq_reg;
    f_token_reg  <= e_token_reg;
    f_kind_reg   <= e_kind_reg;
    f_seq_reg    <= e_seq_reg;
  end

  mrx_map_rotate u_rotate (
      .clk        (gated_clk),
      .bypass     (~c_rotate_reg),
      .angle_index(b_angle_reg),
      .data_in    (fft_map_rd_data),
      .data_out   (f_data)
  );

  // --------------------------------------------------------------------------
  // Output stage and data RE buffer
  // --------------------------------------------------------------------------
  reg  [`MRX_DESC_W-1:0] marker_desc;
  wire [            3:0] ls_slot;
  wire                   push_valid;
  wire [            1:0] push_ant;
  wire [          M+1:0] push_addr;
  wire [           63:0] push_data;
  wire                   drop_event;
  wire                   output_busy;

  always @(*) begin
    marker_desc = desc_reg;
    marker_desc[`MRX_DESC_DROP] = 1'b1;
  end

  mrx_map_output #(
      .NUM_ANT     (NUM_ANT),
      .FFT_LOG2_MAX(FFT_LOG2_MAX)
  ) u_output (
      .clk           (gated_clk),
      .rst_n         (rst_n),
      .ctx_push      (start_frame | emit_marker),
      .ctx_desc      (emit_marker ? marker_desc : desc_reg),
      .ctx_ant       (ant_reg),
      .ctx_first     (first_reg),
      .ctx_drop      (drop),
      .ctx_slot      (admit ? next_slot_reg : sym_slot_reg),
      .ctx_hist_base (admit ? hist_head_reg : sym_hist_base_reg),
      .ctx_stride    (stride),
      .ctx_rebuf_base(admit ? rebuf_wr_ptr_reg : sym_rebuf_base_reg),
      .f_valid       (f_valid_reg),
      .f_token       (f_token_reg),
      .f_kind        (f_kind_reg),
      .f_seq         (f_seq_reg),
      .f_data        (f_data),
      .push_valid    (push_valid),
      .push_ant      (push_ant),
      .push_addr     (push_addr),
      .push_data     (push_data),
      .map_ls_valid  (map_ls_valid),
      .map_ls_type   (map_ls_type),
      .map_ls_ant    (map_ls_ant),
      .map_ls_desc   (map_ls_desc),
      .map_ls_first  (map_ls_first),
      .map_ls_slot   (ls_slot),
      .map_ls_base   (map_ls_base),
      .map_ls_stride (map_ls_stride),
      .map_ls_layer  (map_ls_layer),
      .map_ls_seq    (map_ls_seq),
      .map_ls_data   (map_ls_data),
      .close_valid   (close_valid),
      .close_slot    (close_slot),
      .close_pilots  (close_pilots),
      .close_data    (close_data),
      .drop_event    (drop_event),
      .busy          (output_busy)
  );

  assign map_ls_slot = {{(SLOT_W - 4) {1'b0}}, ls_slot};

  // The staging queue takes at most one word in two cycles against reads at
  // most every other cycle, so it never fills and the issue never waits for it.
  wire rebuf_busy;
  /* verilator lint_off UNUSEDSIGNAL */
  // Observed by the bound checker only
  wire stage_ready;
  wire [STAGE_LEVEL_W-1:0] stage_level;
  /* verilator lint_on UNUSEDSIGNAL */

  mrx_map_rebuf #(
      .NUM_ANT     (NUM_ANT),
      .FFT_LOG2_MAX(FFT_LOG2_MAX),
      .LEVEL_W     (STAGE_LEVEL_W)
  ) u_rebuf (
      .clk     (gated_clk),
      .rst_n   (rst_n),
      .wr_valid(push_valid),
      .wr_ant  (push_ant),
      .wr_addr (push_addr),
      .wr_data (push_data),
      .wr_level(stage_level),
      .wr_ready(stage_ready),
      .rd_en   (eq_rebuf_rd_en),
      .rd_addr (eq_rebuf_rd_addr),
      .rd_data (map_rebuf_rd_data),
      .busy    (rebuf_busy)
  );

  // --------------------------------------------------------------------------
  // Gate enable, events and status
  // --------------------------------------------------------------------------
  wire pipe_busy = a_valid_reg | b_valid_reg | c_valid_reg | d_valid_reg | e_valid_reg | f_valid_reg;
  wire table_request = tbl_req_valid & ((tbl_req_id == `MRX_TBL_CLUSTER) |
      (tbl_req_id == `MRX_TBL_PATTERN) | (tbl_req_id == `MRX_TBL_PILOT_SEQ));

  assign gate_enable = ~rst_n | fft_map_valid | front_valid_reg | count_pending_reg | ~in_idle |
      finder_scanning | map_fft_done | pipe_busy | output_busy |
      table_request | tables_busy | eq_rebuf_rd_en | rebuf_busy | ls_map_hist_free;

  assign events = {{(31 - `MRX_EVT_MAP_DROP) {1'b0}}, drop_event, {`MRX_EVT_MAP_DROP{1'b0}}};

  assign sts[0*32+:32] = {{(32 - RE_PTR_W) {1'b0}}, rebuf_wr_ptr_reg};
  assign sts[1*32+:32] = {20'd0, next_slot_reg, 4'd0, slots_used_reg};
  assign sts[2*32+:32] = {{(32 - HIST_USED_W) {1'b0}}, hist_used_reg};
  assign sts[3*32+:32] = frames_count_reg;
  assign sts[4*32+:32] = drops_count_reg;
  assign sts[16*32-1:5*32] = {(11 * 32) {1'b0}};

endmodule
