// ============================================================================
// mrx_map_run.v : cluster scan, RE reads and the mapping pipeline
// ============================================================================

`include "mrx_defs.vh"

module mrx_map_run #(
    parameter integer NUM_LAYER    = 2,
    parameter integer FFT_LOG2_MAX = 12,
    parameter integer SEQ_ADDR_W   = FFT_LOG2_MAX,
    parameter integer SEQ_W        = 24 * NUM_LAYER
) (
    input  wire                    clk,
    input  wire                    rst_n,
    // front frame
    input  wire                    front_take,
    input  wire                    front_valid,
    input  wire                    front_decided,
    input  wire                    front_map,
    input  wire                    front_emit,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the fields of the scan and the pattern are used here
    input  wire [ `MRX_DESC_W-1:0] front_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [             1:0] front_fft_slot,
    input  wire                    front_marker,
    input  wire [             1:0] front_row,
    input  wire [            63:0] front_pattern,
    input  wire                    front_starting,
    input  wire                    count_valid,
    input  wire [  FFT_LOG2_MAX:0] count_reads,
    output wire                    load_run,
    output wire                    run_count_take,
    // cluster table
    input  wire [          1023:0] cluster_both,
    // FFT output slot reads
    output reg                     map_fft_done,
    output reg  [  FFT_LOG2_MAX:0] map_fft_left,
    output wire                    map_fft_rd_en,
    output wire [             1:0] map_fft_rd_slot,
    output wire [FFT_LOG2_MAX-1:0] map_fft_rd_addr,
    input  wire [            31:0] fft_map_rd_data,
    // pilot sequence reads
    input  wire                    seq_invalidate,
    output wire                    seq_rd_en,
    output wire [  SEQ_ADDR_W-1:0] seq_rd_addr,
    input  wire [       SEQ_W-1:0] seq_rd_data,
    // last pipeline stage
    output wire                    f_valid,
    output wire                    f_token,
    output wire                    f_start,
    output wire [             1:0] f_kind,
    output wire [             2:0] f_seq,
    output wire [            31:0] f_data,
    output wire                    busy
);

  localparam integer M = FFT_LOG2_MAX;

  localparam [1:0] TOKEN_START = 2'd1;
  localparam [1:0] TOKEN_END = 2'd2;
  localparam [1:0] TOKEN_MARKER = 2'd3;

  localparam [1:0] R_IDLE = 2'd0;
  localparam [1:0] R_WAIT = 2'd1;
  localparam [1:0] R_READ = 2'd2;
  localparam [1:0] R_END = 2'd3;

  wire [ 3:0] desc_log2 = front_desc[`MRX_DESC_FFT_LOG2];
  wire [ 5:0] desc_size = front_desc[`MRX_DESC_CLUSTER_SIZE];
  wire        desc_preamble = (front_desc[`MRX_DESC_KIND] == `MRX_KIND_PREAMBLE);

  // --------------------------------------------------------------------------
  // Cluster scan
  // --------------------------------------------------------------------------
  reg  [ 1:0] run_state_reg;
  reg         run_map_reg;
  reg         run_scan_reg;
  reg         run_tag_reg;
  reg  [ 5:0] run_size_reg;
  reg  [11:0] run_first_sc_reg;
  reg  [ 9:0] run_num_clusters_reg;
  reg         run_bank_reg;

  reg         front_scan_reg;
  reg         front_tag_reg;

  wire        finder_valid;
  wire [11:0] finder_sc;
  wire        finder_tag;
  wire [ 2:0] finder_level;
  wire        finder_scanning;
  wire        finder_final_word;
  wire        finder_scan_tag;
  wire        finder_idle;
  wire        run_needs_scan = (run_state_reg != R_IDLE) & run_map_reg & ~run_scan_reg;
  // The scan of a frame starts in the cycle of its start decision
  wire        front_needs_scan = front_valid & ~front_scan_reg & ((front_decided & front_map) | front_starting);
  wire        scan_run = finder_idle & run_needs_scan;
  wire        scan_front = finder_idle & ~run_needs_scan & front_needs_scan;
  wire        finder_start = scan_run | scan_front;
  wire        issue_head;
  wire        pop_cluster;

  mrx_map_finder u_finder (
      .clk               (clk),
      .rst_n             (rst_n),
      .start             (finder_start),
      .start_bank        (scan_run ? run_bank_reg : front_desc[`MRX_DESC_BANK]),
      .start_num_clusters(scan_run ? run_num_clusters_reg : front_desc[`MRX_DESC_NUM_CLUSTERS]),
      .start_cluster_size(scan_run ? run_size_reg : desc_size),
      .start_first_sc    (scan_run ? run_first_sc_reg : front_desc[`MRX_DESC_FIRST_SC]),
      .cluster_both      (cluster_both),
      .m_valid           (finder_valid),
      .m_ready           (pop_cluster),
      .m_first_sc        (finder_sc),
      .m_tag             (finder_tag),
      .level             (finder_level),
      .scanning          (finder_scanning),
      .final_word        (finder_final_word),
      .tag               (finder_scan_tag),
      .idle              (finder_idle)
  );

  always @(posedge clk) begin
    if (front_take) front_scan_reg <= 1'b0;
    else if (scan_front) front_scan_reg <= 1'b1;
    if (scan_front) front_tag_reg <= ~finder_scan_tag;
  end

  // --------------------------------------------------------------------------
  // Run stage
  // --------------------------------------------------------------------------
  // A frame's reads start once its queued clusters hold at least 32 reads,
  // its scan has reached the last word or its scan has ended. The longest
  // search, 15 empty words, then ends before the queue runs dry, and on the
  // last word a cluster is found every cycle, so a frame is read without a gap
  // and map_fft_left is exact.
  function [2:0] start_level;
    input [5:0] size;
    begin
      if (size >= 6'd32) start_level = 3'd1;
      else if (size >= 6'd16) start_level = 3'd2;
      else if (size >= 6'd11) start_level = 3'd3;
      else start_level = 3'd4;
    end
  endfunction

  reg  [ 3:0] run_log2;
  reg         run_preamble;
  reg         run_pre_layer;
  reg  [ 1:0] run_slot_reg;
  reg  [ 1:0] run_row_reg;
  reg  [63:0] run_pattern_reg;
  reg         run_count_valid_reg;
  reg  [ M:0] run_reads_reg;
  reg  [ M:0] left_reg;
  reg         start_pending_reg;
  reg         done_next;

  wire        in_idle = (run_state_reg == R_IDLE);
  wire        in_wait = (run_state_reg == R_WAIT);
  wire        in_read = (run_state_reg == R_READ);
  wire        in_end = (run_state_reg == R_END);
  wire        run_scan_ours = finder_scan_tag == run_tag_reg;
  wire        run_scan_ended = run_scan_reg & ~(finder_scanning & run_scan_ours);
  wire        run_scan_final = finder_final_word & run_scan_ours & (finder_level != 3'd0);
  wire        clusters_ready = run_scan_ended | run_scan_final |
      (finder_level >= start_level(run_size_reg));
  wire        count_known = run_count_valid_reg | run_count_take;
  wire [ M:0] reads_known = run_count_valid_reg ? run_reads_reg : count_reads;
  wire        no_reads = (reads_known == {(M + 1) {1'b0}});
  wire        single_read = (reads_known == {{M{1'b0}}, 1'b1});

  // The START beat of a frame loaded behind another rides on its first read
  // when that RE is not a pilot, so the frame follows one cycle after the END
  // token. A pilot or a frame without reads gets a START token first.
  wire        start_on_read = ~run_preamble & ~run_pattern_reg[1] & ~no_reads;
  wire        go_ready = in_wait & count_known & run_scan_reg & clusters_ready;
  wire        read_go = go_ready & (~start_pending_reg | start_on_read);
  wire        first_issue = read_go & ~no_reads;
  wire        reading = in_read | first_issue;
  wire        last_issue = (in_read & (left_reg == {{M{1'b0}}, 1'b1})) | (first_issue & single_read);
  wire        start_token_late = in_wait & start_pending_reg & ~read_go;

  // A mapped frame is also taken in the END cycle of the frame before
  wire        load_early = in_end & front_valid & front_decided & front_map;

  assign load_run = (in_idle & front_valid & front_decided) | load_early;
  assign run_count_take = (run_state_reg != R_IDLE) & run_map_reg & ~run_count_valid_reg & count_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      run_state_reg <= R_IDLE;
      run_map_reg <= 1'b0;
      run_scan_reg <= 1'b0;
      run_count_valid_reg <= 1'b0;
      start_pending_reg <= 1'b0;
    end else begin
      case (run_state_reg)
        R_IDLE:  if (load_run && front_map) run_state_reg <= R_WAIT;
        R_WAIT:  if (read_go) run_state_reg <= (no_reads | single_read) ? R_END : R_READ;
        R_READ:  if (left_reg == {{M{1'b0}}, 1'b1}) run_state_reg <= R_END;
        default: run_state_reg <= load_early ? R_WAIT : R_IDLE;
      endcase

      if (load_early) start_pending_reg <= 1'b1;
      else if (start_token_late | first_issue) start_pending_reg <= 1'b0;

      if (load_run) begin
        run_map_reg         <= front_map;
        run_scan_reg        <= front_scan_reg | scan_front;
        run_count_valid_reg <= front_map & count_valid;
      end else begin
        if (scan_run) run_scan_reg <= 1'b1;
        if (run_count_take) run_count_valid_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (load_run) begin
      run_log2             <= desc_log2;
      run_preamble         <= desc_preamble;
      run_pre_layer        <= front_desc[`MRX_DESC_PRE_LAYER];
      run_slot_reg         <= front_fft_slot;
      run_row_reg          <= front_row;
      run_pattern_reg      <= front_pattern;
      run_size_reg         <= desc_size;
      run_first_sc_reg     <= front_desc[`MRX_DESC_FIRST_SC];
      run_num_clusters_reg <= front_desc[`MRX_DESC_NUM_CLUSTERS];
      run_bank_reg         <= front_desc[`MRX_DESC_BANK];
      run_tag_reg          <= scan_front ? ~finder_scan_tag : front_tag_reg;
    end else if (scan_run) begin
      run_tag_reg <= ~finder_scan_tag;
    end
    if (load_run | run_count_take) run_reads_reg <= count_reads;
    if (first_issue) left_reg <= reads_known - {{M{1'b0}}, 1'b1};
    else if (in_read) left_reg <= left_reg - {{M{1'b0}}, 1'b1};
  end

  // A slot is released with the last read, or at once when nothing is read
  always @(*) begin
    done_next = 1'b0;
    if (load_run && !front_map && !front_marker) done_next = 1'b1;
    if (read_go && no_reads) done_next = 1'b1;
    if (last_issue) done_next = 1'b1;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      map_fft_done <= 1'b0;
      map_fft_left <= {(M + 1) {1'b0}};
    end else begin
      map_fft_done <= done_next;
      map_fft_left <= in_read ? left_reg : first_issue ? reads_known : {(M + 1) {1'b0}};
    end
  end

  // --------------------------------------------------------------------------
  // RE issue
  // --------------------------------------------------------------------------
  reg cur_valid_reg;
  reg [11:0] cur_sc_reg;
  reg [4:0] cur_pos_reg;

  wire head_ours = finder_valid & (finder_tag == run_tag_reg);
  wire issue_cur = reading & cur_valid_reg;
  wire cluster_end = (cur_pos_reg == run_size_reg[4:0] - 5'd1);
  wire issue = issue_head | issue_cur;

  assign issue_head  = reading & ~cur_valid_reg & head_ours;
  assign pop_cluster = issue_head | (issue_cur & cluster_end & head_ours);

  wire [11:0] issue_sc = issue_head ? finder_sc : cur_sc_reg;
  wire [ 4:0] issue_pos = issue_head ? 5'd0 : cur_pos_reg;
  wire [ 1:0] issue_type = run_preamble ? {1'b1, run_pre_layer} : run_pattern_reg[2*issue_pos+:2];
  /* verilator lint_off UNUSEDSIGNAL */
  // Subcarriers of the small build fit in FFT_LOG2_MAX bits, so bit 11 is unused there
  wire [11:0] issue_bin = issue_sc ^ (12'd1 << (run_log2 - 4'd1));
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (!rst_n) begin
      cur_valid_reg <= 1'b0;
    end else begin
      if (issue_head) cur_valid_reg <= 1'b1;
      else if (issue_cur & cluster_end) cur_valid_reg <= head_ours;
    end
  end

  always @(posedge clk) begin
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

  always @(posedge clk) begin
    if (!rst_n) seq_last_valid_reg <= 1'b0;
    else if (seq_invalidate) seq_last_valid_reg <= 1'b0;
    else if (issue) seq_last_valid_reg <= 1'b1;
  end

  always @(posedge clk) begin
    if (issue) seq_last_addr_reg <= issue_seq_addr;
  end

  // --------------------------------------------------------------------------
  // Pipeline: A read, B and C wait, D data and sequence word
  // --------------------------------------------------------------------------
  reg a_valid_reg;
  reg a_token_reg;
  reg a_start_reg;
  reg b_start_reg;
  reg c_start_reg;
  reg d_start_reg;
  reg a_seq_read_reg;
  reg [SEQ_ADDR_W-1:0] a_seq_addr_reg;
  reg b_seq_read_reg;
  reg c_seq_read_reg;
  reg d_seq_read_reg;
  reg [SEQ_W-1:0] seq_hold_reg;
  wire [SEQ_W-1:0] seq_word;
  wire d_layer;
  reg [1:0] a_kind_reg;
  reg [M-1:0] a_bin_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [11:0] a_sc_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg b_valid_reg;
  reg b_token_reg;
  reg [1:0] b_kind_reg;
  reg [2:0] b_sc_low_reg;
  reg c_valid_reg;
  reg c_token_reg;
  reg [1:0] c_kind_reg;
  reg [2:0] c_sc_low_reg;
  reg d_valid_reg;
  reg d_token_reg;
  reg [1:0] d_kind_reg;
  reg [2:0] d_sc_low_reg;

  // START and MARKER tokens enter when a frame reaches the run stage, END after its last RE
  wire inject_start = (in_idle & load_run & front_map) | start_token_late;
  wire inject_marker = load_run & front_emit;
  wire inject_end = in_end;
  wire inject = inject_start | inject_marker | inject_end;
  wire [1:0] inject_kind = inject_start ? TOKEN_START : inject_marker ? TOKEN_MARKER : TOKEN_END;

  always @(posedge clk) begin
    if (!rst_n) begin
      a_valid_reg <= 1'b0;
      b_valid_reg <= 1'b0;
      c_valid_reg <= 1'b0;
      d_valid_reg <= 1'b0;
    end else begin
      a_valid_reg <= issue | inject;
      b_valid_reg <= a_valid_reg;
      c_valid_reg <= b_valid_reg;
      d_valid_reg <= c_valid_reg;
    end
  end

  always @(posedge clk) begin
    a_token_reg    <= inject;
    a_start_reg    <= first_issue & start_pending_reg;
    a_kind_reg     <= inject ? inject_kind : issue_type;
    a_seq_read_reg <= issue & seq_fresh;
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

  // Sequence words arrive in stage D, three cycles after the read
  assign seq_word        = d_seq_read_reg ? seq_rd_data : seq_hold_reg;
  assign d_layer         = (NUM_LAYER > 1) & d_kind_reg[0];

  always @(posedge clk) begin
    b_token_reg <= a_token_reg;
    b_start_reg <= a_start_reg;
    c_start_reg <= b_start_reg;
    d_start_reg <= c_start_reg;
    b_kind_reg <= a_kind_reg;
    b_sc_low_reg <= a_sc_reg[2:0];
    c_token_reg <= b_token_reg;
    c_kind_reg <= b_kind_reg;
    c_sc_low_reg <= b_sc_low_reg;
    b_seq_read_reg <= a_valid_reg & ~a_token_reg & a_seq_read_reg;
    c_seq_read_reg <= b_seq_read_reg;
    d_seq_read_reg <= c_seq_read_reg;
    if (d_seq_read_reg) seq_hold_reg <= seq_rd_data;
    d_token_reg  <= c_token_reg;
    d_kind_reg   <= c_kind_reg;
    d_sc_low_reg <= c_sc_low_reg;
  end

  // REs pass unrotated, and stage D is the last stage: mrx_map_output
  // registers the slot data and the sequence value with the link beat
  assign f_data  = fft_map_rd_data;
  assign f_valid = d_valid_reg;
  assign f_token = d_token_reg;
  assign f_start = d_valid_reg & ~d_token_reg & d_start_reg;
  assign f_kind  = d_kind_reg;
  assign f_seq   = seq_word[24*d_layer+3*d_sc_low_reg+:3];

  wire pipe_busy = a_valid_reg | b_valid_reg | c_valid_reg | d_valid_reg;

  assign busy = ~in_idle | finder_scanning | pipe_busy;

endmodule
