// ============================================================================
// mrx_tfit_datapath.v : window terms, line fit, residual and noise
// ============================================================================

`include "mrx_defs.vh"

module mrx_tfit_datapath #(
    parameter integer FFT_LOG2_MAX = 12,
    // Window and pattern buses, packed per term, stream, row and lane
    parameter integer TERMS        = 14,
    parameter integer STREAMS      = 8,
    parameter integer ROWS         = 4,
    parameter integer LANES        = 4,
    parameter integer SLOT_W       = FFT_LOG2_MAX - 3,
    parameter integer ROW_W        = 2,
    parameter integer STREAM_W     = 3,
    parameter integer COUNT_W      = 3,
    parameter integer SCALE_W      = 18,
    parameter integer PILOT_W      = 32,
    parameter integer WEIGHT_W     = 24,
    parameter integer FILL_W       = FFT_LOG2_MAX + 2
) (
    input  wire                           clk,
    input  wire                           rst_n,
    // run parameters
    input  wire                           run_start,
    input  wire                           run_mode_fit,
    input  wire [                    3:0] run_lb,
    input  wire [                    3:0] run_terms,
    input  wire [                    3:0] run_streams,
    input  wire [                    7:0] run_present,
    input  wire [                    7:0] run_residual,
    input  wire [                    1:0] run_row,
    input  wire [       ROWS*COUNT_W-1:0] run_row_count,
    input  wire [ROWS*LANES*STREAM_W-1:0] run_row_stream,
    input  wire [        TERMS*ROW_W-1:0] run_window_row,
    input  wire [       TERMS*SLOT_W-1:0] run_window_slot,
    input  wire [    STREAMS*SCALE_W-1:0] run_scale,
    input  wire [                    1:0] run_ant,
    input  wire                           run_first_ant,
    input  wire                           run_last_ant,
    input  wire [                   23:0] run_noise_floor,
    input  wire                           run_slot,
    input  wire                           run_cache_bank,
    input  wire                           run_pair,
    input  wire                           run_bank,
    input  wire                           run_partial,
    output wire                           run_ready,
    output wire                           reads_busy,
    output reg                            symbol_complete,
    output wire                           tail_slot,
    output wire                           tail_bank,
    // progress of the open history frame
    input  wire [             FILL_W-1:0] fill_count,
    input  wire                           fill_pilot,
    input  wire                           fill_end,
    // cluster walk
    input  wire                           walk_valid,
    output wire                           walk_ready,
    input  wire                           walk_end,
    input  wire [                    8:0] walk_cluster,
    input  wire                           walk_has_second,
    input  wire [                    8:0] walk_second,
    // weight cache
    output wire                           cache_rd_en,
    output wire [                    4:0] cache_rd_addr,
    input  wire [   LANES*2*WEIGHT_W-1:0] cache_rd_data,
    // history
    output wire                           tfit_hist_rd_en,
    output wire [                    1:0] tfit_hist_rd_ant,
    output wire [             SLOT_W-1:0] tfit_hist_rd_slot,
    output wire [                    8:0] tfit_hist_rd_cluster,
    input  wire [      LANES*PILOT_W-1:0] ls_hist_rd_data,
    input  wire                           ls_hist_rd_ready,
    // count reciprocal
    output wire [                    5:0] recip_count_index,
    input  wire [                   19:0] recip_count,
    // stream buffer and cluster words
    output wire                           stream_wr_en,
    output wire [                    1:0] stream_wr_ant,
    output wire [       FFT_LOG2_MAX-1:0] stream_wr_addr,
    output wire [                   31:0] stream_wr_data,
    output wire                           cluster_wr_en,
    output wire [       FFT_LOG2_MAX-3:0] cluster_wr_addr,
    output wire [                   40:0] cluster_wr_data,
    output wire                           stream_close,
    // fitted line to mrx_ls
    output wire                           tfit_ls_valid,
    output wire [                    1:0] tfit_ls_ant,
    output wire [                   31:0] tfit_ls_fit,
    output wire [                   31:0] tfit_ls_raw,
    output wire                           tfit_ls_last,
    output wire                           tfit_ls_empty,
    output wire                           tfit_snr_valid,
    output wire [                    1:0] tfit_snr_ant,
    output wire [                   31:0] tfit_snr_signal,
    output wire [                   31:0] tfit_snr_resid,
    output wire                           busy
);

  localparam integer CLUSTER_W = FFT_LOG2_MAX - 3;
  localparam integer BASE_W = FFT_LOG2_MAX - 1;

  // Lane products and window sums
  localparam integer PRODUCT_W = 40;
  localparam integer SQUARE_W = 35;
  localparam integer TIME_W = 22;
  localparam integer CENTER_W = 17;
  localparam integer ACC_W = 44;
  localparam integer WSUM_W = 28;
  localparam integer SQ_W = 37;
  localparam integer TP_W = 26;
  localparam integer P_W = 21;
  // The request register and the four cycles of mrx_ls
  localparam integer HIST_DELAY = 5;
  localparam integer ACC_DELAY = HIST_DELAY + 4;
  localparam [3:0] START_GAP = 4'd11;

  // --------------------------------------------------------------------------
  // Job parameters, held from run_start
  // --------------------------------------------------------------------------
  // Antenna jobs of one symbol overlap in the pipeline, so everything below is
  // taken at run_start and the antenna travels with the tags. A new symbol
  // starts only after the previous one has drained.
  reg job_mode_fit_reg;
  reg [3:0] job_lb_reg;
  reg [3:0] job_terms_reg;
  reg [3:0] job_streams_reg;
  reg [7:0] job_present_reg;
  reg [7:0] job_residual_reg;
  reg [1:0] job_row_reg;
  reg [ROWS*COUNT_W-1:0] job_row_count_reg;
  reg [ROWS*LANES*STREAM_W-1:0] job_row_stream_reg;
  reg [TERMS*ROW_W-1:0] job_window_row_reg;
  reg [TERMS*SLOT_W-1:0] job_window_slot_reg;
  reg [STREAMS*SCALE_W-1:0] job_scale_reg;
  reg [1:0] job_ant_reg;
  reg job_first_ant_reg;
  reg job_last_ant_reg;
  reg [23:0] job_noise_floor_reg;
  reg job_slot_reg;
  reg job_cache_bank_reg;
  reg job_bank_reg;
  reg job_pair_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      job_mode_fit_reg    <= 1'b0;
      job_lb_reg          <= 4'd0;
      job_terms_reg       <= 4'd0;
      job_streams_reg     <= 4'd0;
      job_present_reg     <= 8'd0;
      job_residual_reg    <= 8'd0;
      job_row_reg         <= 2'd0;
      job_row_count_reg   <= {(ROWS * COUNT_W) {1'b0}};
      job_row_stream_reg  <= {(ROWS * LANES * STREAM_W) {1'b0}};
      job_window_row_reg  <= {(TERMS * ROW_W) {1'b0}};
      job_window_slot_reg <= {(TERMS * SLOT_W) {1'b0}};
      job_scale_reg       <= {(STREAMS * SCALE_W) {1'b0}};
      job_ant_reg         <= 2'd0;
      job_first_ant_reg   <= 1'b0;
      job_last_ant_reg    <= 1'b0;
      job_noise_floor_reg <= 24'd0;
      job_slot_reg        <= 1'b0;
      job_cache_bank_reg  <= 1'b0;
      job_bank_reg        <= 1'b0;
      job_pair_reg        <= 1'b0;
    end else if (run_start) begin
      job_mode_fit_reg    <= run_mode_fit;
      job_lb_reg          <= run_lb;
      job_terms_reg       <= run_terms;
      job_streams_reg     <= run_streams;
      job_present_reg     <= run_present;
      job_residual_reg    <= run_residual;
      job_row_reg         <= run_row;
      job_row_count_reg   <= run_row_count;
      job_row_stream_reg  <= run_row_stream;
      job_window_row_reg  <= run_window_row;
      job_window_slot_reg <= run_window_slot;
      job_scale_reg       <= run_scale;
      job_ant_reg         <= run_ant;
      job_first_ant_reg   <= run_first_ant;
      job_last_ant_reg    <= run_last_ant;
      job_noise_floor_reg <= run_noise_floor;
      job_slot_reg        <= run_slot;
      job_cache_bank_reg  <= run_cache_bank;
      job_bank_reg        <= run_bank;
      job_pair_reg        <= run_pair;
    end
  end

  assign tail_slot = job_slot_reg;
  assign tail_bank = job_bank_reg;

  // --------------------------------------------------------------------------
  // Reader
  // --------------------------------------------------------------------------
  localparam [1:0] READ_IDLE = 2'd0, READ_CLUSTER = 2'd1, READ_DONE = 2'd2;

  reg [1:0] read_state_reg;
  reg [3:0] read_term_reg;
  reg [3:0] read_count_reg;
  reg [8:0] read_cluster_reg;
  reg [8:0] read_second_reg;
  reg read_has_second_reg;
  reg [CLUSTER_W-1:0] read_ordinal_reg;
  reg [BASE_W-1:0] read_base_reg;

  // Open frame of the window's last symbol
  reg job_wait_reg;
  reg [FILL_W-1:0] job_stride_reg;
  reg [FILL_W-1:0] read_pilot_reg;
  wire [3:0] end_term = (run_terms != 4'd0) ? run_terms - 4'd1 : 4'd0;
  wire [ROW_W-1:0] end_row = run_window_row[end_term*ROW_W+:ROW_W];
  wire [COUNT_W-1:0] end_stride = run_row_count[end_row*COUNT_W+:COUNT_W];
  wire [FILL_W-1:0]  group_end = read_pilot_reg + (read_has_second_reg ? {job_stride_reg[FILL_W-2:0], 1'b0} :
      job_stride_reg);
  // Only the read of the last window term waits, the older terms are complete.
  // The history also holds reads while it writes back queued words. A pilot
  // count or END notice releases the read in its own cycle, because the
  // request register already puts the read in the cycle after the notice.
  wire [FILL_W-1:0] fill_now = fill_count + {{(FILL_W - 1) {1'b0}}, fill_pilot};
  wire               fill_hold = job_wait_reg & !fill_end & (read_state_reg == READ_CLUSTER) &
      (read_term_reg == job_terms_reg - 4'd1) & (fill_now < group_end);
  wire               read_hold = fill_hold | ((read_state_reg == READ_CLUSTER) &
      (read_term_reg < job_terms_reg) & !ls_hist_rd_ready);

  always @(posedge clk) begin
    if (!rst_n) begin
      job_wait_reg   <= 1'b0;
      job_stride_reg <= {FILL_W{1'b0}};
    end else if (run_start) begin
      job_wait_reg   <= run_partial & !fill_end;
      job_stride_reg <= {{(FILL_W - COUNT_W) {1'b0}}, end_stride};
    end else if (fill_end) begin
      job_wait_reg <= 1'b0;
    end
  end

  wire [3:0] stream_span = job_pair_reg ? {job_streams_reg[2:0], 1'b0} : job_streams_reg;
  wire reading = (read_state_reg == READ_CLUSTER) & !read_hold;
  wire read_last = reading & (read_term_reg == read_count_reg - 4'd1);
  wire term_read = reading & (read_term_reg < job_terms_reg);

  // A single cluster in pair mode also takes the slots of a pair, so the
  // finisher has let go of the previous pair before its snapshot
  wire [3:0] slot_count = (job_terms_reg > stream_span) ? job_terms_reg :
      (stream_span != 4'd0) ? stream_span : 4'd1;

  // Split pair
  // A pair whose second cluster has no pilots of the open frame yet is read
  // as two single clusters, so the first one is fitted as soon as its own
  // pilots are in and does not wait a cluster's map pass for its partner.
  reg split_pending_reg;
  reg [8:0] split_cluster_reg;
  wire [FILL_W-1:0] group_start = read_last ? group_end : read_pilot_reg;
  wire [FILL_W-1:0] pair_end = group_start + {job_stride_reg[FILL_W-2:0], 1'b0};
  wire split = walk_has_second & job_wait_reg & !fill_end & (fill_now < pair_end);
  wire take_second = walk_has_second & !split;

  // The next cluster is taken on the last slot of the current one
  // In pair mode a walk entry carries two clusters
  wire chain = read_last & walk_valid & !walk_end & !split_pending_reg;
  wire [3:0] group_streams = read_has_second_reg ? stream_span : job_streams_reg;

  assign walk_ready = ((read_state_reg == READ_IDLE) & walk_valid) | chain;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_state_reg      <= READ_DONE;
      read_term_reg       <= 4'd0;
      read_count_reg      <= 4'd1;
      read_cluster_reg    <= 9'd0;
      read_second_reg     <= 9'd0;
      read_has_second_reg <= 1'b0;
      read_ordinal_reg    <= {CLUSTER_W{1'b0}};
      read_base_reg       <= {BASE_W{1'b0}};
      read_pilot_reg      <= {FILL_W{1'b0}};
      split_pending_reg   <= 1'b0;
      split_cluster_reg   <= 9'd0;
    end else if (run_start) begin
      read_state_reg    <= READ_IDLE;
      read_ordinal_reg  <= {CLUSTER_W{1'b0}};
      read_base_reg     <= {BASE_W{1'b0}};
      read_pilot_reg    <= {FILL_W{1'b0}};
      split_pending_reg <= 1'b0;
    end else begin
      case (read_state_reg)
        READ_IDLE: begin
          if (walk_valid) begin
            if (walk_end) read_state_reg <= READ_DONE;
            else begin
              read_state_reg      <= READ_CLUSTER;
              read_term_reg       <= 4'd0;
              read_count_reg      <= slot_count;
              read_cluster_reg    <= walk_cluster;
              read_second_reg     <= walk_second;
              read_has_second_reg <= take_second;
              split_pending_reg   <= split;
              split_cluster_reg   <= walk_second;
            end
          end
        end
        READ_CLUSTER: begin
          if (!read_hold) read_term_reg <= read_term_reg + 4'd1;
          if (read_last) begin
            read_ordinal_reg <= read_ordinal_reg +
                {{(CLUSTER_W - 2) {1'b0}}, read_has_second_reg, !read_has_second_reg};
            read_base_reg <= read_base_reg + {{(BASE_W - 4) {1'b0}}, group_streams};
            read_pilot_reg <= group_end;
            if (split_pending_reg) begin
              read_term_reg       <= 4'd0;
              read_count_reg      <= slot_count;
              read_cluster_reg    <= split_cluster_reg;
              read_has_second_reg <= 1'b0;
              split_pending_reg   <= 1'b0;
            end else if (chain) begin
              read_term_reg       <= 4'd0;
              read_count_reg      <= slot_count;
              read_cluster_reg    <= walk_cluster;
              read_second_reg     <= walk_second;
              read_has_second_reg <= take_second;
              split_pending_reg   <= split;
              split_cluster_reg   <= walk_second;
            end else begin
              read_state_reg <= READ_IDLE;
            end
          end
        end
        default: ;
      endcase
    end
  end

  // Jobs start at least START_GAP + 1 cycles apart, so one antenna's partial
  // noise sum of a cluster is written before the next antenna reads it. A
  // held read restarts the count, because the job after it reads at full pace.
  reg [3:0] start_gap_reg;
  reg       tail_pending_reg;

  always @(posedge clk) begin
    if (!rst_n) start_gap_reg <= 4'd15;
    else if (run_start | read_hold) start_gap_reg <= 4'd0;
    else if (start_gap_reg != 4'd15) start_gap_reg <= start_gap_reg + 4'd1;
  end

  assign run_ready = (read_state_reg == READ_DONE) & (start_gap_reg >= START_GAP) &
      !(run_first_ant & tail_pending_reg);

  // History request
  // ls_hist_rd_ready grants the cycle after it, so the read decided now
  // leaves from these registers in the next cycle.
  reg              request_reg;
  reg [       1:0] request_ant_reg;
  reg [SLOT_W-1:0] request_slot_reg;
  reg [       8:0] request_cluster_reg;

  always @(posedge clk) begin
    if (!rst_n) request_reg <= 1'b0;
    else request_reg <= term_read;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      request_ant_reg     <= 2'd0;
      request_slot_reg    <= {SLOT_W{1'b0}};
      request_cluster_reg <= 9'd0;
    end else if (term_read) begin
      request_ant_reg     <= job_ant_reg;
      request_slot_reg    <= job_window_slot_reg[read_term_reg*SLOT_W+:SLOT_W];
      request_cluster_reg <= {{(9 - CLUSTER_W) {1'b0}}, read_ordinal_reg};
    end
  end

  assign tfit_hist_rd_en = request_reg;
  assign tfit_hist_rd_ant = request_ant_reg;
  assign tfit_hist_rd_slot = request_slot_reg;
  assign tfit_hist_rd_cluster = request_cluster_reg;

  // --------------------------------------------------------------------------
  // Term tags, aligned with the history data
  // --------------------------------------------------------------------------
  localparam integer CORE_W = 1 + 1 + 1 + 1 + 4 + 9 + CLUSTER_W + BASE_W;
  localparam integer TAG_W = CORE_W + 16;

  reg [TAG_W-1:0] tag_reg[1:ACC_DELAY];
  // Another group of the job follows, so its beats follow this group's
  wire more_groups = split_pending_reg | (walk_valid & !walk_end);
  wire end_now = (read_state_reg == READ_IDLE) & walk_valid & walk_end;
  wire [TAG_W-1:0] tag_now = {
    end_now,
    job_ant_reg,
    job_first_ant_reg,
    job_last_ant_reg,
    read_has_second_reg,
    read_second_reg,
    more_groups,
    reading,
    term_read,
    read_term_reg == 4'd0,
    read_last,
    read_term_reg,
    read_cluster_reg,
    read_ordinal_reg,
    read_base_reg
  };
  integer delay;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (delay = 1; delay <= ACC_DELAY; delay = delay + 1) tag_reg[delay] <= {TAG_W{1'b0}};
    end else begin
      tag_reg[1] <= tag_now;
      for (delay = 2; delay <= ACC_DELAY; delay = delay + 1) tag_reg[delay] <= tag_reg[delay-1];
    end
  end

  // Fields of a tag
  `define TAG_END(t) t[TAG_W-1]
  `define TAG_ANT(t) t[TAG_W-2-:2]
  `define TAG_FIRST_ANT(t) t[TAG_W-4]
  `define TAG_LAST_ANT(t) t[TAG_W-5]
  `define TAG_SECOND(t) t[TAG_W-6]
  `define TAG_CLUSTER2(t) t[TAG_W-7-:9]
  `define TAG_MORE(t) t[TAG_W-16]
  `define TAG_SLOT(t) t[CORE_W-1]
  `define TAG_TERM_VALID(t) t[CORE_W-2]
  `define TAG_FIRST(t) t[CORE_W-3]
  `define TAG_LAST(t) t[CORE_W-4]
  `define TAG_TERM(t) t[CORE_W-5-:4]
  `define TAG_CLUSTER(t) t[CLUSTER_W+BASE_W+8-:9]
  `define TAG_ORDINAL(t) t[CLUSTER_W+BASE_W-1-:CLUSTER_W]
  `define TAG_BASE(t) t[BASE_W-1:0]

  // The weight cache answers in three cycles, so it is read three stages before the history data
  assign cache_rd_en   = `TAG_TERM_VALID(tag_reg[HIST_DELAY-3]);
  assign cache_rd_addr = {job_cache_bank_reg, `TAG_TERM(tag_reg[HIST_DELAY-3])};

  // History data of the last reads is still in flight
  reg reads_in_flight;
  integer flight;

  always @(*) begin
    reads_in_flight = 1'b0;
    for (flight = 1; flight <= HIST_DELAY; flight = flight + 1)
    reads_in_flight = reads_in_flight | `TAG_SLOT(tag_reg[flight]);
  end

  assign reads_busy = (read_state_reg != READ_DONE) | reads_in_flight;

  // --------------------------------------------------------------------------
  // Lanes
  // --------------------------------------------------------------------------
  wire [          TAG_W-1:0] tag_data = tag_reg[HIST_DELAY];
  wire [          LANES-1:0] lane_valid_bus;
  wire [ LANES*STREAM_W-1:0] lane_stream_bus;
  wire [LANES*PRODUCT_W-1:0] lane_prod_a_i_bus;
  wire [LANES*PRODUCT_W-1:0] lane_prod_a_q_bus;
  wire [LANES*PRODUCT_W-1:0] lane_prod_b_i_bus;
  wire [LANES*PRODUCT_W-1:0] lane_prod_b_q_bus;
  wire [ LANES*WEIGHT_W-1:0] lane_wa_bus;
  wire [ LANES*WEIGHT_W-1:0] lane_wb_bus;
  wire [ LANES*SQUARE_W-1:0] lane_square_bus;
  wire [   LANES*TIME_W-1:0] lane_time_i_bus;
  wire [   LANES*TIME_W-1:0] lane_time_q_bus;
  wire [ LANES*CENTER_W-1:0] lane_center_i_bus;
  wire [ LANES*CENTER_W-1:0] lane_center_q_bus;
  wire [  LANES*PILOT_W-1:0] lane_reference_bus;
  wire [  LANES*PILOT_W-1:0] lane_pilot_bus;

  mrx_tfit_lanes #(
      .LANES    (LANES),
      .TERMS    (TERMS),
      .ROWS     (ROWS),
      .PILOT_W  (PILOT_W),
      .WEIGHT_W (WEIGHT_W),
      .PRODUCT_W(PRODUCT_W),
      .SQUARE_W (SQUARE_W),
      .TIME_W   (TIME_W),
      .CENTER_W (CENTER_W)
  ) u_lanes (
      .clk            (clk),
      .rst_n          (rst_n),
      .term_slot      (`TAG_SLOT(tag_data)),
      .term_valid     (`TAG_TERM_VALID(tag_data)),
      .term_first     (`TAG_FIRST(tag_data)),
      .term_second    (`TAG_SECOND(tag_data)),
      .term           (`TAG_TERM(tag_data)),
      .job_pair       (job_pair_reg),
      .job_lb         (job_lb_reg),
      .job_streams    (job_streams_reg[2:0]),
      .job_row_count  (job_row_count_reg),
      .job_row_stream (job_row_stream_reg),
      .job_window_row (job_window_row_reg),
      .ls_hist_rd_data(ls_hist_rd_data),
      .cache_rd_data  (cache_rd_data),
      .lane_valid     (lane_valid_bus),
      .lane_stream    (lane_stream_bus),
      .lane_prod_a_i  (lane_prod_a_i_bus),
      .lane_prod_a_q  (lane_prod_a_q_bus),
      .lane_prod_b_i  (lane_prod_b_i_bus),
      .lane_prod_b_q  (lane_prod_b_q_bus),
      .lane_wa        (lane_wa_bus),
      .lane_wb        (lane_wb_bus),
      .lane_square    (lane_square_bus),
      .lane_time_i    (lane_time_i_bus),
      .lane_time_q    (lane_time_q_bus),
      .lane_center_i  (lane_center_i_bus),
      .lane_center_q  (lane_center_q_bus),
      .lane_reference (lane_reference_bus),
      .lane_pilot     (lane_pilot_bus)
  );



  // Sums of the cluster, held for the finisher from its last term
  wire [        TAG_W-1:0] tag_acc = tag_reg[ACC_DELAY];
  wire                     snapshot = `TAG_SLOT(tag_acc) & `TAG_LAST(tag_acc);
  wire [              2:0] fs;
  wire [        ACC_W-1:0] finish_a_i;
  wire [        ACC_W-1:0] finish_a_q;
  wire [        ACC_W-1:0] finish_b_i;
  wire [        ACC_W-1:0] finish_b_q;
  wire [       WSUM_W-1:0] finish_wa;
  wire [       WSUM_W-1:0] finish_wb;
  wire [         SQ_W-1:0] finish_sq;
  wire [         TP_W-1:0] finish_tp_i;
  wire [         TP_W-1:0] finish_tp_q;
  wire [          P_W-1:0] finish_p_i;
  wire [          P_W-1:0] finish_p_q;
  wire [      PILOT_W-1:0] finish_reference;
  wire [LANES*PILOT_W-1:0] snap_raw_bus;

  mrx_tfit_sums #(
      .LANES    (LANES),
      .STREAMS  (STREAMS),
      .PILOT_W  (PILOT_W),
      .WEIGHT_W (WEIGHT_W),
      .PRODUCT_W(PRODUCT_W),
      .SQUARE_W (SQUARE_W),
      .TIME_W   (TIME_W),
      .CENTER_W (CENTER_W),
      .ACC_W    (ACC_W),
      .WSUM_W   (WSUM_W),
      .SQ_W     (SQ_W),
      .TP_W     (TP_W),
      .P_W      (P_W)
  ) u_sums (
      .clk             (clk),
      .term_first      (`TAG_FIRST(tag_acc)),
      .term_slot       (`TAG_SLOT(tag_acc)),
      .term_valid      (`TAG_TERM_VALID(tag_acc)),
      .term            (`TAG_TERM(tag_acc)),
      .snapshot        (snapshot),
      .job_lb          (job_lb_reg),
      .lane_valid      (lane_valid_bus),
      .lane_stream     (lane_stream_bus),
      .lane_prod_a_i   (lane_prod_a_i_bus),
      .lane_prod_a_q   (lane_prod_a_q_bus),
      .lane_prod_b_i   (lane_prod_b_i_bus),
      .lane_prod_b_q   (lane_prod_b_q_bus),
      .lane_wa         (lane_wa_bus),
      .lane_wb         (lane_wb_bus),
      .lane_square     (lane_square_bus),
      .lane_time_i     (lane_time_i_bus),
      .lane_time_q     (lane_time_q_bus),
      .lane_center_i   (lane_center_i_bus),
      .lane_center_q   (lane_center_q_bus),
      .lane_reference  (lane_reference_bus),
      .lane_pilot      (lane_pilot_bus),
      .finish_stream   (fs),
      .finish_a_i      (finish_a_i),
      .finish_a_q      (finish_a_q),
      .finish_b_i      (finish_b_i),
      .finish_b_q      (finish_b_q),
      .finish_wa       (finish_wa),
      .finish_wb       (finish_wb),
      .finish_sq       (finish_sq),
      .finish_tp_i     (finish_tp_i),
      .finish_tp_q     (finish_tp_q),
      .finish_p_i      (finish_p_i),
      .finish_p_q      (finish_p_q),
      .finish_reference(finish_reference),
      .snap_raw        (snap_raw_bus)
  );

  // --------------------------------------------------------------------------
  // Finisher, residual and beats to mrx_ls
  // --------------------------------------------------------------------------
  wire finish_busy;

  mrx_tfit_finish #(
      .FFT_LOG2_MAX(FFT_LOG2_MAX),
      .STREAMS     (STREAMS),
      .ROWS        (ROWS),
      .LANES       (LANES),
      .STREAM_W    (STREAM_W),
      .COUNT_W     (COUNT_W),
      .SCALE_W     (SCALE_W),
      .PILOT_W     (PILOT_W),
      .ACC_W       (ACC_W),
      .WSUM_W      (WSUM_W),
      .SQ_W        (SQ_W),
      .TP_W        (TP_W),
      .P_W         (P_W)
  ) u_finish (
      .clk              (clk),
      .rst_n            (rst_n),
      .snapshot         (snapshot),
      .tag_cluster      (`TAG_CLUSTER(tag_acc)),
      .tag_ordinal      (`TAG_ORDINAL(tag_acc)),
      .tag_base         (`TAG_BASE(tag_acc)),
      .tag_ant          (`TAG_ANT(tag_acc)),
      .tag_first_ant    (`TAG_FIRST_ANT(tag_acc)),
      .tag_last_ant     (`TAG_LAST_ANT(tag_acc)),
      .tag_second       (`TAG_SECOND(tag_acc)),
      .tag_cluster2     (`TAG_CLUSTER2(tag_acc)),
      .tag_end          (`TAG_END(tag_acc)),
      .tag_more         (`TAG_MORE(tag_acc)),
      .job_mode_fit     (job_mode_fit_reg),
      .job_pair         (job_pair_reg),
      .job_streams      (job_streams_reg),
      .job_present      (job_present_reg),
      .job_residual     (job_residual_reg),
      .job_row          (job_row_reg),
      .job_row_count    (job_row_count_reg),
      .job_row_stream   (job_row_stream_reg),
      .job_scale        (job_scale_reg),
      .job_noise_floor  (job_noise_floor_reg),
      .job_slot         (job_slot_reg),
      .finish_stream    (fs),
      .finish_a_i       (finish_a_i),
      .finish_a_q       (finish_a_q),
      .finish_b_i       (finish_b_i),
      .finish_b_q       (finish_b_q),
      .finish_wa        (finish_wa),
      .finish_wb        (finish_wb),
      .finish_sq        (finish_sq),
      .finish_tp_i      (finish_tp_i),
      .finish_tp_q      (finish_tp_q),
      .finish_p_i       (finish_p_i),
      .finish_p_q       (finish_p_q),
      .finish_reference (finish_reference),
      .snap_raw         (snap_raw_bus),
      .recip_count_index(recip_count_index),
      .recip_count      (recip_count),
      .stream_wr_en     (stream_wr_en),
      .stream_wr_ant    (stream_wr_ant),
      .stream_wr_addr   (stream_wr_addr),
      .stream_wr_data   (stream_wr_data),
      .cluster_wr_en    (cluster_wr_en),
      .cluster_wr_addr  (cluster_wr_addr),
      .cluster_wr_data  (cluster_wr_data),
      .stream_close     (stream_close),
      .tfit_ls_valid    (tfit_ls_valid),
      .tfit_ls_ant      (tfit_ls_ant),
      .tfit_ls_fit      (tfit_ls_fit),
      .tfit_ls_raw      (tfit_ls_raw),
      .tfit_ls_last     (tfit_ls_last),
      .tfit_ls_empty    (tfit_ls_empty),
      .tfit_snr_valid   (tfit_snr_valid),
      .tfit_snr_ant     (tfit_snr_ant),
      .tfit_snr_signal  (tfit_snr_signal),
      .tfit_snr_resid   (tfit_snr_resid),
      .busy             (finish_busy)
  );

  // --------------------------------------------------------------------------
  // Symbol completion
  // --------------------------------------------------------------------------
  reg     tags_active;
  integer stage;
  always @(*) begin
    tags_active = 1'b0;
    for (stage = 1; stage <= ACC_DELAY; stage = stage + 1)
    tags_active = tags_active | `TAG_SLOT(tag_reg[stage]) | `TAG_END(tag_reg[stage]);
  end

  wire tail_idle = (read_state_reg == READ_DONE) & !tags_active & !finish_busy;

  always @(posedge clk) begin
    if (!rst_n) begin
      tail_pending_reg <= 1'b0;
      symbol_complete  <= 1'b0;
    end else begin
      symbol_complete <= tail_pending_reg & tail_idle & !symbol_complete;
      if (run_start & run_last_ant) tail_pending_reg <= 1'b1;
      else if (symbol_complete) tail_pending_reg <= 1'b0;
    end
  end

  // A reader that holds the last term for pilots, with nothing else in
  // flight, changes no state until a pilot count or an END notice arrives,
  // and both open the gate. The gate is therefore let close while it waits.
  wire parked = fill_hold & !tags_active & !finish_busy & (start_gap_reg == 4'd0) & !symbol_complete;

  assign busy = (!tail_idle | tail_pending_reg | symbol_complete) & !parked;

  `undef TAG_END
  `undef TAG_ANT
  `undef TAG_FIRST_ANT
  `undef TAG_LAST_ANT
  `undef TAG_SECOND
  `undef TAG_CLUSTER2
  `undef TAG_MORE
  `undef TAG_SLOT
  `undef TAG_TERM_VALID
  `undef TAG_FIRST
  `undef TAG_LAST
  `undef TAG_TERM
  `undef TAG_CLUSTER
  `undef TAG_ORDINAL
  `undef TAG_BASE

endmodule
