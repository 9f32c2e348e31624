// ============================================================================
// mrx_map.v : RE mapper, data RE buffer and symbol admission
// ============================================================================

`include "mrx_defs.vh"

module mrx_map #(
    parameter integer NUM_ANT      = 4,
    parameter integer NUM_LAYER    = 2,
    parameter integer FFT_LOG2_MAX = 12,
    parameter integer SLOT_W       = FFT_LOG2_MAX - 3,
    parameter integer SLOT_LIMIT   = 1 << SLOT_W
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    scan_enable,
    output wire [FFT_LOG2_MAX+3:0] sts_rebuf_wr_ptr,
    output wire [        SLOT_W:0] sts_slots_used,
    output wire [      SLOT_W-1:0] sts_next_slot,
    output wire [FFT_LOG2_MAX+2:0] sts_pilots_used,
    output wire [`MRX_COUNT_W-1:0] sts_frames,
    output wire [`MRX_COUNT_W-1:0] sts_drops,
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
    output wire                    map_fft_done,
    output wire [  FFT_LOG2_MAX:0] map_fft_left,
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
  // Widths
  // --------------------------------------------------------------------------
  localparam integer M = FFT_LOG2_MAX;
  localparam integer RE_PTR_W = M + 4;
  localparam integer HIST_USED_W = M + 3;
  localparam integer SEQ_ADDR_W = 1 + 2 + M - 3;
  localparam integer SEQ_W = 24 * NUM_LAYER;
  localparam integer STAGE_LEVEL_W = 4;

  // --------------------------------------------------------------------------
  // Clock gate
  // --------------------------------------------------------------------------
  wire gated_clk;
  wire gate_enable;
  wire gate_wake;
  wire gate_busy;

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

  assign gate_en[0] = gate_enable;

  // --------------------------------------------------------------------------
  // Tables and layout check
  // --------------------------------------------------------------------------
  wire                  tables_busy;
  wire [        1023:0] cluster_both;
  wire [         511:0] pattern_both;
  wire                  seq_rd_en;
  wire [SEQ_ADDR_W-1:0] seq_rd_addr;
  wire [     SEQ_W-1:0] seq_rd_data;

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
  // Front: capture and admission
  // --------------------------------------------------------------------------
  wire                   load_run;
  wire                   run_count_take;
  wire                   front_valid;
  wire                   front_decided;
  wire                   front_map;
  wire                   front_emit;
  wire [`MRX_DESC_W-1:0] front_desc;
  wire [            1:0] front_fft_slot;
  wire                   front_marker;
  wire [            1:0] front_row;
  wire [           63:0] front_pattern;
  wire                   front_starting;
  wire                   count_valid;
  wire [            M:0] count_reads;
  wire                   ctx_push;
  wire [`MRX_DESC_W-1:0] ctx_desc;
  wire [            1:0] ctx_ant;
  wire                   ctx_first;
  wire                   ctx_drop;
  wire [     SLOT_W-1:0] ctx_slot;
  wire [          M+1:0] ctx_hist_base;
  wire [            5:0] ctx_stride;
  wire [   RE_PTR_W-1:0] ctx_rebuf_base;
  wire                   close_valid;
  wire [     SLOT_W-1:0] close_slot;
  wire [            M:0] close_pilots;
  wire [            M:0] close_data;
  wire [   RE_PTR_W-1:0] rebuf_wr_ptr;
  wire [       SLOT_W:0] slots_used;
  wire [     SLOT_W-1:0] next_slot;
  wire [HIST_USED_W-1:0] hist_used;
  wire                   front_busy;

  mrx_map_front #(
      .FFT_LOG2_MAX(FFT_LOG2_MAX),
      .SLOT_W      (SLOT_W),
      .SLOT_LIMIT  (SLOT_LIMIT)
  ) u_front (
      .clk             (gated_clk),
      .rst_n           (rst_n),
      .fft_map_valid   (fft_map_valid),
      .map_fft_ready   (map_fft_ready),
      .fft_map_slot    (fft_map_slot),
      .fft_map_ant     (fft_map_ant),
      .fft_map_desc    (fft_map_desc),
      .fft_map_marker  (fft_map_marker),
      .cluster_both    (cluster_both),
      .pattern_both    (pattern_both),
      .load_run        (load_run),
      .run_count_take  (run_count_take),
      .front_valid     (front_valid),
      .front_decided   (front_decided),
      .front_map       (front_map),
      .front_emit      (front_emit),
      .front_desc      (front_desc),
      .front_fft_slot  (front_fft_slot),
      .front_marker    (front_marker),
      .front_row       (front_row),
      .front_pattern   (front_pattern),
      .front_starting  (front_starting),
      .count_valid     (count_valid),
      .count_reads     (count_reads),
      .ctx_push        (ctx_push),
      .ctx_desc        (ctx_desc),
      .ctx_ant         (ctx_ant),
      .ctx_first       (ctx_first),
      .ctx_drop        (ctx_drop),
      .ctx_slot        (ctx_slot),
      .ctx_hist_base   (ctx_hist_base),
      .ctx_stride      (ctx_stride),
      .ctx_rebuf_base  (ctx_rebuf_base),
      .close_valid     (close_valid),
      .close_slot      (close_slot),
      .close_pilots    (close_pilots),
      .close_data      (close_data),
      .ls_map_hist_free(ls_map_hist_free),
      .eq_rebuf_rd_ptr (eq_rebuf_rd_ptr),
      .rebuf_wr_ptr    (rebuf_wr_ptr),
      .slots_used      (slots_used),
      .next_slot       (next_slot),
      .hist_used       (hist_used),
      .busy            (front_busy)
  );

  // --------------------------------------------------------------------------
  // Run: scan, reads and pipeline
  // --------------------------------------------------------------------------
  wire        f_valid;
  wire        f_token;
  wire        f_start;
  wire [ 1:0] f_kind;
  wire [ 2:0] f_seq;
  wire [31:0] f_data;
  wire        run_busy;
  wire        seq_invalidate = tbl_req_valid & tbl_req_write & (tbl_req_id == `MRX_TBL_PILOT_SEQ);

  mrx_map_run #(
      .NUM_LAYER   (NUM_LAYER),
      .FFT_LOG2_MAX(FFT_LOG2_MAX),
      .SEQ_ADDR_W  (SEQ_ADDR_W),
      .SEQ_W       (SEQ_W)
  ) u_run (
      .clk            (gated_clk),
      .rst_n          (rst_n),
      .front_take     (fft_map_valid & map_fft_ready),
      .front_valid    (front_valid),
      .front_decided  (front_decided),
      .front_map      (front_map),
      .front_emit     (front_emit),
      .front_desc     (front_desc),
      .front_fft_slot (front_fft_slot),
      .front_marker   (front_marker),
      .front_row      (front_row),
      .front_pattern  (front_pattern),
      .front_starting (front_starting),
      .count_valid    (count_valid),
      .count_reads    (count_reads),
      .load_run       (load_run),
      .run_count_take (run_count_take),
      .cluster_both   (cluster_both),
      .map_fft_done   (map_fft_done),
      .map_fft_left   (map_fft_left),
      .map_fft_rd_en  (map_fft_rd_en),
      .map_fft_rd_slot(map_fft_rd_slot),
      .map_fft_rd_addr(map_fft_rd_addr),
      .fft_map_rd_data(fft_map_rd_data),
      .seq_invalidate (seq_invalidate),
      .seq_rd_en      (seq_rd_en),
      .seq_rd_addr    (seq_rd_addr),
      .seq_rd_data    (seq_rd_data),
      .f_valid        (f_valid),
      .f_token        (f_token),
      .f_start        (f_start),
      .f_kind         (f_kind),
      .f_seq          (f_seq),
      .f_data         (f_data),
      .busy           (run_busy)
  );

  // --------------------------------------------------------------------------
  // Output stage and data RE buffer
  // --------------------------------------------------------------------------
  wire         push_valid;
  wire [  1:0] push_ant;
  wire [M+1:0] push_addr;
  wire [ 63:0] push_data;
  wire         drop_event;
  wire         output_busy;

  mrx_map_output #(
      .NUM_ANT     (NUM_ANT),
      .FFT_LOG2_MAX(FFT_LOG2_MAX),
      .SLOT_W      (SLOT_W)
  ) u_output (
      .clk           (gated_clk),
      .rst_n         (rst_n),
      .ctx_push      (ctx_push),
      .ctx_desc      (ctx_desc),
      .ctx_ant       (ctx_ant),
      .ctx_first     (ctx_first),
      .ctx_drop      (ctx_drop),
      .ctx_slot      (ctx_slot),
      .ctx_hist_base (ctx_hist_base),
      .ctx_stride    (ctx_stride),
      .ctx_rebuf_base(ctx_rebuf_base),
      .f_valid       (f_valid),
      .f_token       (f_token),
      .f_start       (f_start),
      .f_kind        (f_kind),
      .f_seq         (f_seq),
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
      .map_ls_slot   (map_ls_slot),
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
  // Counters, gate enable, events and status
  // --------------------------------------------------------------------------
  reg [31:0] frames_count_reg;
  reg [31:0] drops_count_reg;

  always @(posedge gated_clk) begin
    if (!rst_n) begin
      frames_count_reg <= 32'd0;
      drops_count_reg  <= 32'd0;
    end else begin
      if (map_fft_done) frames_count_reg <= frames_count_reg + 32'd1;
      if (ctx_push & ctx_drop) drops_count_reg <= drops_count_reg + 32'd1;
    end
  end

  // Every table request wakes the gate, because decoding its id would put a
  // compare in front of it
  assign gate_wake = fft_map_valid | tbl_req_valid | eq_rebuf_rd_en | ls_map_hist_free | map_fft_done;
  assign gate_busy = front_busy | run_busy | output_busy | tables_busy | rebuf_busy;

  assign events = {{(31 - `MRX_EVT_MAP_DROP) {1'b0}}, drop_event, {`MRX_EVT_MAP_DROP{1'b0}}};

  assign sts_rebuf_wr_ptr = rebuf_wr_ptr;
  assign sts_slots_used = slots_used;
  assign sts_next_slot = next_slot;
  assign sts_pilots_used = hist_used;
  assign sts_frames = frames_count_reg;
  assign sts_drops = drops_count_reg;

endmodule
