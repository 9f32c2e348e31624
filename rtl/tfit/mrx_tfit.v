// ============================================================================
// mrx_tfit.v : time line fit, noise estimate and stream buffer
// ============================================================================

`include "mrx_defs.vh"

module mrx_tfit #(
    parameter integer NUM_ANT      = 4,
    // Kept for the common unit shell, the time fit is the same for every layer
    /* verilator lint_off UNUSEDPARAM */
    parameter integer NUM_LAYER    = 2,
    /* verilator lint_on UNUSEDPARAM */
    parameter integer FFT_LOG2_MAX = 12,
    parameter integer SLOT_W       = FFT_LOG2_MAX - 3
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         scan_enable,
    output wire [     `MRX_COUNT_W-1:0] sts_fitted,
    output wire [     `MRX_COUNT_W-1:0] sts_slot_waits,
    output wire                         sts_queue_overflow,
    output wire [`MRX_TFIT_QUEUE_W-1:0] sts_queue_level,
    output wire [  `MRX_NUM_EVENTS-1:0] events,
    output wire [                  0:0] gate_en,
    // table bus
    input  wire                         tbl_req_valid,
    input  wire                         tbl_req_write,
    input  wire                         tbl_req_bank,
    input  wire [                  5:0] tbl_req_id,
    input  wire [                 13:0] tbl_req_addr,
    input  wire [                 31:0] tbl_req_wdata,
    output wire                         tbl_rsp_valid,
    output wire [                 31:0] tbl_rsp_rdata,
    // pilot history
    input  wire                         ls_tfit_valid,
    input  wire                         ls_tfit_open,
    input  wire                         ls_tfit_pilot,
    input  wire [      `MRX_DESC_W-1:0] ls_tfit_desc,
    input  wire [                  1:0] ls_tfit_ant,
    input  wire [         SLOT_W-1:0] ls_tfit_slot,
    output wire                         tfit_hist_rd_en,
    output wire [                  1:0] tfit_hist_rd_ant,
    output wire [         SLOT_W-1:0] tfit_hist_rd_slot,
    output wire [                  8:0] tfit_hist_rd_cluster,
    input  wire [                127:0] ls_hist_rd_data,
    output wire                         tfit_hist_free,
    // fitted line to mrx_ls
    output wire                         tfit_ls_valid,
    output wire [                  1:0] tfit_ls_ant,
    output wire [                 31:0] tfit_ls_fit,
    output wire [                 31:0] tfit_ls_raw,
    output wire                         tfit_ls_last,
    output wire                         tfit_ls_empty,
    // antenna SNR to mrx_ctl
    output wire                         tfit_snr_valid,
    output wire [                  1:0] tfit_snr_ant,
    output wire [                 31:0] tfit_snr_signal,
    output wire [                 31:0] tfit_snr_resid,
    // stream buffer link to mrx_ffit
    output wire                         tfit_ffit_valid,
    input  wire                         ffit_tfit_ready,
    output wire [      `MRX_DESC_W-1:0] tfit_ffit_desc,
    output wire [                 24:0] tfit_ffit_info,
    output wire [                 19:0] tfit_ffit_done,
    output wire [                  1:0] tfit_ffit_final,
    output wire                         tfit_ffit_progress,
    input  wire                         ffit_tfit_rd_en,
    input  wire                         ffit_tfit_rd_slot,
    input  wire [     FFT_LOG2_MAX-2:0] ffit_tfit_rd_addr,
    output wire [       32*NUM_ANT-1:0] tfit_ffit_rd_data,
    input  wire                         ffit_tfit_crd_en,
    input  wire                         ffit_tfit_crd_slot,
    input  wire [     FFT_LOG2_MAX-4:0] ffit_tfit_crd_addr,
    output wire [                 40:0] tfit_ffit_crd_data,
    input  wire                         ffit_tfit_free,
    // history read flow control from mrx_ls
    input  wire                         ls_hist_rd_ready
);

  localparam integer CLUSTER_W = FFT_LOG2_MAX - 3;

  // Window, pattern and weight buses, packed per term, stream, row and lane
  localparam integer TERMS = 14;
  localparam integer STREAMS = 8;
  localparam integer ROWS = 4;
  localparam integer LANES = 4;
  localparam integer ROW_W = 2;
  localparam integer STREAM_W = 3;
  localparam integer COUNT_W = 3;
  localparam integer SCALE_W = 18;
  localparam integer WEIGHT_W = 24;
  localparam integer FILL_W = FFT_LOG2_MAX + 2;

  // --------------------------------------------------------------------------
  // Clock gate
  // --------------------------------------------------------------------------
  wire gated_clk;
  wire busy_sched;
  wire busy_engine;
  wire busy_datapath;
  wire busy_tables;
  wire busy_pattern;
  wire busy_stream;
  reg [1:0] read_tail_reg;
  wire      gate_enable;

  wire      gate_wake = ls_tfit_valid | ls_tfit_open | ls_tfit_pilot | tbl_req_valid |
      ffit_tfit_rd_en | ffit_tfit_crd_en | ffit_tfit_free | tfit_ffit_valid;
  wire      gate_busy = (read_tail_reg != 2'b00) | busy_sched | busy_engine | busy_datapath |
      busy_tables | busy_pattern | busy_stream;

  always @(posedge clk) begin
    if (!rst_n) read_tail_reg <= 2'b00;
    else read_tail_reg <= {read_tail_reg[0], ffit_tfit_rd_en | ffit_tfit_crd_en};
  end

  mrx_clock_gate_hold u_gate (
      .clk        (clk),
      .rst_n      (rst_n),
      .wake       (gate_wake),
      .pulse      (1'b0),
      .busy       (gate_busy),
      .test_enable(scan_enable),
      .gated_clk  (gated_clk),
      .enable     (gate_enable)
  );

  assign gate_en = gate_enable;

  // --------------------------------------------------------------------------
  // Pattern, allocation and tables
  // --------------------------------------------------------------------------
  wire                 pattern_bank;
  wire [          5:0] pattern_size;
  wire [          3:0] stream_count;
  wire [          7:0] stream_layer1;
  wire [     STREAMS*ROWS-1:0] stream_rows;
  wire [     ROWS*COUNT_W-1:0] row_count;
  wire [ROWS*LANES*STREAM_W-1:0] row_stream;
  wire                 alloc_bank;
  wire [CLUSTER_W-4:0] alloc_group;
  wire [          7:0] alloc_flags;

  mrx_tfit_pattern #(
      .FFT_LOG2_MAX(FFT_LOG2_MAX)
  ) u_pattern (
      .clk          (gated_clk),
      .rst_n        (rst_n),
      .tbl_req_valid(tbl_req_valid),
      .tbl_req_write(tbl_req_write),
      .tbl_req_bank (tbl_req_bank),
      .tbl_req_id   (tbl_req_id),
      .tbl_req_addr (tbl_req_addr),
      .tbl_req_wdata(tbl_req_wdata[1:0]),
      .bank         (pattern_bank),
      .cluster_size (pattern_size),
      .stream_count (stream_count),
      .stream_layer1(stream_layer1),
      .stream_rows  (stream_rows),
      .row_count    (row_count),
      .row_stream   (row_stream),
      .alloc_bank   (alloc_bank),
      .alloc_group  (alloc_group),
      .alloc_flags  (alloc_flags),
      .busy         (busy_pattern)
  );

  wire        weight_rd_en;
  wire [12:0] weight_rd_addr;
  wire        weight_rd_grant;
  wire [23:0] weight_a;
  wire [23:0] weight_b;
  wire        shape_rd_en;
  wire [ 8:0] shape_rd_addr;
  wire        shape_rd_grant;
  wire [ 7:0] shape_data;
  wire        scale_rd_en;
  wire [ 8:0] scale_rd_addr;
  wire        scale_rd_grant;
  wire [17:0] scale_data;
  wire        recip_spacing_bank;
  wire [ 5:0] recip_spacing_index;
  wire [19:0] recip_spacing;
  wire [ 5:0] recip_count_index;
  wire [19:0] recip_count;
  wire        run_bank;
  wire        run_cache_bank;
  wire        tail_slot;
  wire        tail_bank;

  mrx_tfit_tables u_tables (
      .clk                (gated_clk),
      .rst_n              (rst_n),
      .tbl_req_valid      (tbl_req_valid),
      .tbl_req_write      (tbl_req_write),
      .tbl_req_bank       (tbl_req_bank),
      .tbl_req_id         (tbl_req_id),
      .tbl_req_addr       (tbl_req_addr),
      .tbl_req_wdata      (tbl_req_wdata),
      .tbl_rsp_valid      (tbl_rsp_valid),
      .tbl_rsp_rdata      (tbl_rsp_rdata),
      .weight_rd_en       (weight_rd_en),
      .weight_rd_addr     (weight_rd_addr),
      .weight_rd_grant    (weight_rd_grant),
      .weight_a           (weight_a),
      .weight_b           (weight_b),
      .shape_rd_en        (shape_rd_en),
      .shape_rd_addr      (shape_rd_addr),
      .shape_rd_grant     (shape_rd_grant),
      .shape_data         (shape_data),
      .scale_rd_en        (scale_rd_en),
      .scale_rd_addr      (scale_rd_addr),
      .scale_rd_grant     (scale_rd_grant),
      .scale_data         (scale_data),
      .recip_spacing_bank (recip_spacing_bank),
      .recip_spacing_index(recip_spacing_index),
      .recip_spacing      (recip_spacing),
      .recip_count_bank   (tail_bank),
      .recip_count_index  (recip_count_index),
      .recip_count        (recip_count),
      .busy               (busy_tables)
  );

  // --------------------------------------------------------------------------
  // Symbol queue
  // --------------------------------------------------------------------------
  wire                   job_valid;
  wire                   job_partial;
  wire [     FILL_W-1:0] fill_count;
  wire                   job_done;
  wire                   job_record_only;
  wire [            1:0] job_ant;
  wire                   job_first;
  wire                   job_last;
  wire [            3:0] job_lb;
  wire [            2:0] job_la;
  wire [TERMS*SLOT_W-1:0] job_window_slot;
  wire [ TERMS*ROW_W-1:0] job_window_row;
  wire [`MRX_DESC_W-1:0] job_desc;
  wire [            8:0] queue_level;
  wire                   queue_overflow;
  wire                   reads_busy;

  mrx_tfit_sched #(
      .NUM_ANT(NUM_ANT),
      .FILL_W (FILL_W),
      .SLOT_W (SLOT_W)
  ) u_sched (
      .clk            (gated_clk),
      .rst_n          (rst_n),
      .ls_tfit_valid  (ls_tfit_valid),
      .ls_tfit_open   (ls_tfit_open),
      .ls_tfit_pilot  (ls_tfit_pilot),
      .ls_tfit_desc   (ls_tfit_desc),
      .ls_tfit_ant    (ls_tfit_ant),
      .ls_tfit_slot   (ls_tfit_slot),
      .tfit_hist_free (tfit_hist_free),
      .job_valid      (job_valid),
      .job_partial    (job_partial),
      .fill_count     (fill_count),
      .job_done       (job_done),
      .retire_hold    (reads_busy),
      .job_record_only(job_record_only),
      .job_ant        (job_ant),
      .job_first      (job_first),
      .job_last       (job_last),
      .job_lb         (job_lb),
      .job_la         (job_la),
      .job_window_slot(job_window_slot),
      .job_window_row (job_window_row),
      .job_desc       (job_desc),
      .queue_level    (queue_level),
      .overflow       (queue_overflow),
      .busy           (busy_sched)
  );

  // --------------------------------------------------------------------------
  // Job control and setup
  // --------------------------------------------------------------------------
  // Weights and streams of a cached window go stale on these writes
  wire cache_flush = busy_pattern | (tbl_req_valid & tbl_req_write &
      ((tbl_req_id == `MRX_TBL_PATTERN) | (tbl_req_id == `MRX_TBL_TFIT_WEIGHT) |
       (tbl_req_id == `MRX_TBL_TFIT_SHAPE) | (tbl_req_id == `MRX_TBL_TFIT_SCALE) |
       (tbl_req_id == `MRX_TBL_TFIT_RECIP)));

  wire         record_valid;
  wire         record_ready;
  wire [ 24:0] record_info;
  wire         slot_reset;
  wire         slot_reset_index;
  wire         job_slot;
  wire         run_start;
  wire         run_mode_fit;
  wire [  3:0] run_lb;
  wire [  3:0] run_terms;
  wire [  3:0] run_streams;
  wire [  7:0] run_present;
  wire [  7:0] run_residual;
  wire [  1:0] run_row;
  wire [       ROWS*COUNT_W-1:0] run_row_count;
  wire [ROWS*LANES*STREAM_W-1:0] run_row_stream;
  wire [        TERMS*ROW_W-1:0] run_window_row;
  wire [       TERMS*SLOT_W-1:0] run_window_slot;
  wire [      STREAMS*SCALE_W-1:0] run_scale;
  wire [  1:0] run_ant;
  wire         run_first_ant;
  wire         run_last_ant;
  wire [ 23:0] run_noise_floor;
  wire         run_ready;
  wire         symbol_complete;
  wire         cache_rd_en;
  wire [  4:0] cache_rd_addr;
  wire [LANES*2*WEIGHT_W-1:0] cache_rd_data;
  wire         walk_valid;
  wire         walk_ready;
  wire         walk_end;
  wire [  8:0] walk_cluster;
  wire         walk_has_second;
  wire [  8:0] walk_second;
  wire         run_pair;
  wire [ 31:0] fitted_count;
  wire [ 31:0] slot_wait_count;

  mrx_tfit_engine #(
      .FFT_LOG2_MAX(FFT_LOG2_MAX),
      .SLOT_W      (SLOT_W)
  ) u_engine (
      .clk                (gated_clk),
      .rst_n              (rst_n),
      .job_valid          (job_valid),
      .job_done           (job_done),
      .job_record_only    (job_record_only),
      .job_ant            (job_ant),
      .job_first          (job_first),
      .job_last           (job_last),
      .job_lb             (job_lb),
      .job_la             (job_la),
      .job_window_slot    (job_window_slot),
      .job_window_row     (job_window_row),
      .job_desc           (job_desc),
      .pattern_bank       (pattern_bank),
      .pattern_size       (pattern_size),
      .stream_count       (stream_count),
      .stream_layer1      (stream_layer1),
      .stream_rows        (stream_rows),
      .row_count          (row_count),
      .row_stream         (row_stream),
      .alloc_bank         (alloc_bank),
      .alloc_group        (alloc_group),
      .alloc_flags        (alloc_flags),
      .weight_rd_en       (weight_rd_en),
      .weight_rd_addr     (weight_rd_addr),
      .weight_rd_grant    (weight_rd_grant),
      .weight_a           (weight_a),
      .weight_b           (weight_b),
      .shape_rd_en        (shape_rd_en),
      .shape_rd_addr      (shape_rd_addr),
      .shape_rd_grant     (shape_rd_grant),
      .shape_data         (shape_data),
      .scale_rd_en        (scale_rd_en),
      .scale_rd_addr      (scale_rd_addr),
      .scale_rd_grant     (scale_rd_grant),
      .scale_data         (scale_data),
      .recip_spacing_bank (recip_spacing_bank),
      .recip_spacing_index(recip_spacing_index),
      .recip_spacing      (recip_spacing),
      .record_valid       (record_valid),
      .record_ready       (record_ready),
      .record_info        (record_info),
      .slot_free          (ffit_tfit_free),
      .slot_reset         (slot_reset),
      .slot_reset_index   (slot_reset_index),
      .job_slot           (job_slot),
      .run_start          (run_start),
      .run_mode_fit       (run_mode_fit),
      .run_lb             (run_lb),
      .run_terms          (run_terms),
      .run_streams        (run_streams),
      .run_present        (run_present),
      .run_residual       (run_residual),
      .run_row            (run_row),
      .run_row_count      (run_row_count),
      .run_row_stream     (run_row_stream),
      .run_window_row     (run_window_row),
      .run_window_slot    (run_window_slot),
      .run_scale          (run_scale),
      .run_ant            (run_ant),
      .run_first_ant      (run_first_ant),
      .run_last_ant       (run_last_ant),
      .run_noise_floor    (run_noise_floor),
      .run_bank           (run_bank),
      .run_cache_bank     (run_cache_bank),
      .run_pair           (run_pair),
      .run_ready          (run_ready),
      .symbol_complete    (symbol_complete),
      .cache_flush        (cache_flush),
      .cache_rd_en        (cache_rd_en),
      .cache_rd_addr      (cache_rd_addr),
      .cache_rd_data      (cache_rd_data),
      .walk_valid         (walk_valid),
      .walk_ready         (walk_ready),
      .walk_end           (walk_end),
      .walk_cluster       (walk_cluster),
      .walk_has_second    (walk_has_second),
      .walk_second        (walk_second),
      .fitted_count       (fitted_count),
      .slot_wait_count    (slot_wait_count),
      .busy               (busy_engine)
  );

  // Cluster walk queue
  wire        walk_out_valid;
  wire        walk_out_ready;
  wire [19:0] walk_out_data;
  wire [ 2:0] walk_level;

  mrx_fifo #(
      .DATA_W (20),
      .DEPTH  (4),
      .LEVEL_W(3)
  ) u_walk_fifo (
      .clk    (gated_clk),
      .rst_n  (rst_n),
      .s_valid(walk_valid),
      .s_ready(walk_ready),
      .s_data ({walk_end, walk_has_second, walk_second, walk_cluster}),
      .m_valid(walk_out_valid),
      .m_ready(walk_out_ready),
      .m_data (walk_out_data),
      .level  (walk_level)
  );

  // Record queue
  // tfit_ffit_valid opens the gate of mrx_ffit, so it is taken straight
  // from the queue's m_valid, which leaves from a flop.
  wire [2:0] record_level;

  mrx_fifo #(
      .DATA_W (`MRX_DESC_W + 25),
      .DEPTH  (4),
      .LEVEL_W(3)
  ) u_record_fifo (
      .clk    (gated_clk),
      .rst_n  (rst_n),
      .s_valid(record_valid),
      .s_ready(record_ready),
      .s_data ({record_info, job_desc}),
      .m_valid(tfit_ffit_valid),
      .m_ready(ffit_tfit_ready),
      .m_data ({tfit_ffit_info, tfit_ffit_desc}),
      .level  (record_level)
  );

  // --------------------------------------------------------------------------
  // Fit datapath
  // --------------------------------------------------------------------------
  wire                    stream_wr_en;
  wire [             1:0] stream_wr_ant;
  wire [FFT_LOG2_MAX-1:0] stream_wr_addr;
  wire [            31:0] stream_wr_data;
  wire                    cluster_wr_en;
  wire [FFT_LOG2_MAX-3:0] cluster_wr_addr;
  wire [            40:0] cluster_wr_data;
  wire                    stream_close;

  mrx_tfit_datapath #(
      .FFT_LOG2_MAX(FFT_LOG2_MAX),
      .SLOT_W      (SLOT_W)
  ) u_datapath (
      .clk                 (gated_clk),
      .rst_n               (rst_n),
      .run_start           (run_start),
      .run_mode_fit        (run_mode_fit),
      .run_lb              (run_lb),
      .run_terms           (run_terms),
      .run_streams         (run_streams),
      .run_present         (run_present),
      .run_residual        (run_residual),
      .run_row             (run_row),
      .run_row_count       (run_row_count),
      .run_row_stream      (run_row_stream),
      .run_window_row      (run_window_row),
      .run_window_slot     (run_window_slot),
      .run_scale           (run_scale),
      .run_ant             (run_ant),
      .run_first_ant       (run_first_ant),
      .run_last_ant        (run_last_ant),
      .run_noise_floor     (run_noise_floor),
      .run_slot            (job_slot),
      .run_cache_bank      (run_cache_bank),
      .run_pair            (run_pair),
      .run_bank            (run_bank),
      .run_partial         (job_partial),
      .run_ready           (run_ready),
      .reads_busy          (reads_busy),
      .symbol_complete     (symbol_complete),
      .tail_slot           (tail_slot),
      .tail_bank           (tail_bank),
      .fill_count          (fill_count),
      .fill_pilot          (ls_tfit_pilot),
      .fill_end            (ls_tfit_valid),
      .walk_valid          (walk_out_valid),
      .walk_ready          (walk_out_ready),
      .walk_end            (walk_out_data[19]),
      .walk_has_second     (walk_out_data[18]),
      .walk_second         (walk_out_data[17:9]),
      .walk_cluster        (walk_out_data[8:0]),
      .cache_rd_en         (cache_rd_en),
      .cache_rd_addr       (cache_rd_addr),
      .cache_rd_data       (cache_rd_data),
      .tfit_hist_rd_en     (tfit_hist_rd_en),
      .tfit_hist_rd_ant    (tfit_hist_rd_ant),
      .tfit_hist_rd_slot   (tfit_hist_rd_slot),
      .tfit_hist_rd_cluster(tfit_hist_rd_cluster),
      .ls_hist_rd_data     (ls_hist_rd_data),
      .ls_hist_rd_ready    (ls_hist_rd_ready),
      .recip_count_index   (recip_count_index),
      .recip_count         (recip_count),
      .stream_wr_en        (stream_wr_en),
      .stream_wr_ant       (stream_wr_ant),
      .stream_wr_addr      (stream_wr_addr),
      .stream_wr_data      (stream_wr_data),
      .cluster_wr_en       (cluster_wr_en),
      .cluster_wr_addr     (cluster_wr_addr),
      .cluster_wr_data     (cluster_wr_data),
      .stream_close        (stream_close),
      .tfit_ls_valid       (tfit_ls_valid),
      .tfit_ls_ant         (tfit_ls_ant),
      .tfit_ls_fit         (tfit_ls_fit),
      .tfit_ls_raw         (tfit_ls_raw),
      .tfit_ls_last        (tfit_ls_last),
      .tfit_ls_empty       (tfit_ls_empty),
      .tfit_snr_valid      (tfit_snr_valid),
      .tfit_snr_ant        (tfit_snr_ant),
      .tfit_snr_signal     (tfit_snr_signal),
      .tfit_snr_resid      (tfit_snr_resid),
      .busy                (busy_datapath)
  );

  // --------------------------------------------------------------------------
  // Stream buffer
  // --------------------------------------------------------------------------
  mrx_tfit_stream #(
      .NUM_ANT     (NUM_ANT),
      .FFT_LOG2_MAX(FFT_LOG2_MAX)
  ) u_stream (
      .clk               (gated_clk),
      .rst_n             (rst_n),
      .stream_wr_en      (stream_wr_en),
      .stream_wr_ant     (stream_wr_ant),
      .stream_wr_addr    (stream_wr_addr),
      .stream_wr_data    (stream_wr_data),
      .cluster_wr_en     (cluster_wr_en),
      .cluster_wr_addr   (cluster_wr_addr),
      .cluster_wr_data   (cluster_wr_data),
      .stream_close      (stream_close),
      .symbol_complete   (symbol_complete),
      .tail_slot         (tail_slot),
      .slot_reset        (slot_reset),
      .slot_reset_index  (slot_reset_index),
      .ffit_tfit_rd_en   (ffit_tfit_rd_en),
      .ffit_tfit_rd_slot (ffit_tfit_rd_slot),
      .ffit_tfit_rd_addr (ffit_tfit_rd_addr),
      .tfit_ffit_rd_data (tfit_ffit_rd_data),
      .ffit_tfit_crd_en  (ffit_tfit_crd_en),
      .ffit_tfit_crd_slot(ffit_tfit_crd_slot),
      .ffit_tfit_crd_addr(ffit_tfit_crd_addr),
      .tfit_ffit_crd_data(tfit_ffit_crd_data),
      .tfit_ffit_done    (tfit_ffit_done),
      .tfit_ffit_final   (tfit_ffit_final),
      .tfit_ffit_progress(tfit_ffit_progress),
      .busy              (busy_stream)
  );

  // --------------------------------------------------------------------------
  // Status
  // --------------------------------------------------------------------------
  assign sts_fitted         = fitted_count;
  assign sts_slot_waits     = slot_wait_count;
  assign sts_queue_overflow = queue_overflow;
  assign sts_queue_level    = queue_level;
  assign events = {`MRX_NUM_EVENTS{1'b0}};

  /* verilator lint_off UNUSEDSIGNAL */
  // The queue levels are not needed
  wire unused_inputs = ^{walk_level, record_level};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
