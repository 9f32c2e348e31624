// ============================================================================
// mrx_tfit_datapath.v : window terms, line fit, residual and noise
// ============================================================================

`include "mrx_defs.vh"

module mrx_tfit_datapath #(
    parameter integer FFT_LOG2_MAX = 12
) (
    input  wire                    clk,
    input  wire                    rst_n,
    // run parameters
    input  wire                    run_start,
    input  wire                    run_mode_fit,
    input  wire [             3:0] run_lb,
    input  wire [             3:0] run_terms,
    input  wire [             3:0] run_streams,
    input  wire [             7:0] run_present,
    input  wire [             7:0] run_residual,
    input  wire [             1:0] run_row,
    input  wire [            11:0] run_row_count,
    input  wire [            47:0] run_row_stream,
    input  wire [            27:0] run_window_row,
    input  wire [            55:0] run_window_slot,
    input  wire [           143:0] run_scale,
    input  wire [             1:0] run_ant,
    input  wire                    run_first_ant,
    input  wire                    run_last_ant,
    input  wire [            23:0] run_noise_floor,
    input  wire                    run_slot,
    input  wire                    run_cache_bank,
    input  wire                    run_pair,
    input  wire                    run_bank,
    output wire                    run_ready,
    output wire                    reads_busy,
    output reg                     symbol_complete,
    output wire                    tail_slot,
    output wire                    tail_bank,
    // cluster walk
    input  wire                    walk_valid,
    output wire                    walk_ready,
    input  wire                    walk_end,
    input  wire [             8:0] walk_cluster,
    input  wire                    walk_has_second,
    input  wire [             8:0] walk_second,
    // weight cache
    output wire                    cache_rd_en,
    output wire [             4:0] cache_rd_addr,
    input  wire [           191:0] cache_rd_data,
    // history
    output wire                    tfit_hist_rd_en,
    output wire [             1:0] tfit_hist_rd_ant,
    output wire [             3:0] tfit_hist_rd_slot,
    output wire [             8:0] tfit_hist_rd_cluster,
    input  wire [           127:0] ls_hist_rd_data,
    // count reciprocal
    output wire [             5:0] recip_count_index,
    input  wire [            19:0] recip_count,
    // stream buffer and cluster words
    output reg                     stream_wr_en,
    output reg  [             1:0] stream_wr_ant,
    output reg  [FFT_LOG2_MAX-1:0] stream_wr_addr,
    output reg  [            31:0] stream_wr_data,
    output reg                     cluster_wr_en,
    output wire [FFT_LOG2_MAX-3:0] cluster_wr_addr,
    output reg  [            40:0] cluster_wr_data,
    output reg                     progress_inc,
    // fitted line to mrx_ls
    output reg                     tfit_ls_valid,
    output reg  [             1:0] tfit_ls_ant,
    output reg  [            31:0] tfit_ls_fit,
    output reg  [            31:0] tfit_ls_raw,
    output reg                     tfit_ls_last,
    output reg                     tfit_ls_empty,
    output wire                    tfit_snr_valid,
    output wire [             1:0] tfit_snr_ant,
    output wire [            31:0] tfit_snr_signal,
    output wire [            31:0] tfit_snr_resid,
    output wire                    busy
);

  localparam integer CLUSTER_W = FFT_LOG2_MAX - 3;
  localparam integer BASE_W = FFT_LOG2_MAX - 1;
  localparam integer ACC_DELAY = 6;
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
  reg [11:0] job_row_count_reg;
  reg [47:0] job_row_stream_reg;
  reg [27:0] job_window_row_reg;
  reg [55:0] job_window_slot_reg;
  reg [143:0] job_scale_reg;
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
      job_row_count_reg   <= 12'd0;
      job_row_stream_reg  <= 48'd0;
      job_window_row_reg  <= 28'd0;
      job_window_slot_reg <= 56'd0;
      job_scale_reg       <= 144'd0;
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

  wire [3:0] stream_span = job_pair_reg ? {job_streams_reg[2:0], 1'b0} : job_streams_reg;
  wire [3:0] slot_count = (job_terms_reg > stream_span) ? job_terms_reg :
      (stream_span != 4'd0) ? stream_span : 4'd1;
  wire reading = (read_state_reg == READ_CLUSTER);
  wire read_last = reading & (read_term_reg == read_count_reg - 4'd1);
  wire term_read = reading & (read_term_reg < job_terms_reg);

  // The next cluster is taken on the last slot of the current one
  // In pair mode a walk entry carries two clusters
  wire chain = read_last & walk_valid & !walk_end;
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
    end else if (run_start) begin
      read_state_reg   <= READ_IDLE;
      read_ordinal_reg <= {CLUSTER_W{1'b0}};
      read_base_reg    <= {BASE_W{1'b0}};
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
              read_has_second_reg <= walk_has_second;
            end
          end
        end
        READ_CLUSTER: begin
          read_term_reg <= read_term_reg + 4'd1;
          if (read_last) begin
            read_ordinal_reg <= read_ordinal_reg +
                {{(CLUSTER_W - 2) {1'b0}}, read_has_second_reg, !read_has_second_reg};
            read_base_reg <= read_base_reg + {{(BASE_W - 4) {1'b0}}, group_streams};
            if (chain) begin
              read_term_reg       <= 4'd0;
              read_count_reg      <= slot_count;
              read_cluster_reg    <= walk_cluster;
              read_second_reg     <= walk_second;
              read_has_second_reg <= walk_has_second;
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
  // noise sum of a cluster is written before the next antenna reads it.
  reg [3:0] start_gap_reg;
  reg       tail_pending_reg;

  always @(posedge clk) begin
    if (!rst_n) start_gap_reg <= 4'd15;
    else if (run_start) start_gap_reg <= 4'd0;
    else if (start_gap_reg != 4'd15) start_gap_reg <= start_gap_reg + 4'd1;
  end

  assign run_ready = (read_state_reg == READ_DONE) & (start_gap_reg >= START_GAP) &
      !(run_first_ant & tail_pending_reg);

  assign tfit_hist_rd_en = term_read;
  assign tfit_hist_rd_ant = job_ant_reg;
  assign tfit_hist_rd_slot = job_window_slot_reg[read_term_reg*4+:4];
  assign tfit_hist_rd_cluster = {{(9 - CLUSTER_W) {1'b0}}, read_ordinal_reg};

  // --------------------------------------------------------------------------
  // Term tags, aligned with the history data
  // --------------------------------------------------------------------------
  localparam integer CORE_W = 1 + 1 + 1 + 1 + 4 + 9 + CLUSTER_W + BASE_W;
  localparam integer TAG_W = CORE_W + 15;

  reg [TAG_W-1:0] tag_reg[1:ACC_DELAY];
  wire end_now = (read_state_reg == READ_IDLE) & walk_valid & walk_end;
  wire [TAG_W-1:0] tag_now = {
    end_now,
    job_ant_reg,
    job_first_ant_reg,
    job_last_ant_reg,
    read_has_second_reg,
    read_second_reg,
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

  assign cache_rd_en   = tag_reg[1][CORE_W-2];
  assign cache_rd_addr = {job_cache_bank_reg, tag_reg[1][CORE_W-5-:4]};

  // Fields of a tag
  `define TAG_END(t) t[TAG_W-1]
  `define TAG_ANT(t) t[TAG_W-2-:2]
  `define TAG_FIRST_ANT(t) t[TAG_W-4]
  `define TAG_LAST_ANT(t) t[TAG_W-5]
  `define TAG_SECOND(t) t[TAG_W-6]
  `define TAG_CLUSTER2(t) t[TAG_W-7-:9]
  `define TAG_SLOT(t) t[CORE_W-1]
  `define TAG_TERM_VALID(t) t[CORE_W-2]
  `define TAG_FIRST(t) t[CORE_W-3]
  `define TAG_LAST(t) t[CORE_W-4]
  `define TAG_TERM(t) t[CORE_W-5-:4]
  `define TAG_CLUSTER(t) t[CLUSTER_W+BASE_W+8-:9]
  `define TAG_ORDINAL(t) t[CLUSTER_W+BASE_W-1-:CLUSTER_W]
  `define TAG_BASE(t) t[BASE_W-1:0]

  // History data of the last reads is still three cycles out
  assign reads_busy = (read_state_reg != READ_DONE) |
      `TAG_SLOT(tag_reg[1])
      |
      `TAG_SLOT(tag_reg[2])
      |
      `TAG_SLOT(tag_reg[3]);

  // --------------------------------------------------------------------------
  // Lanes
  // --------------------------------------------------------------------------
  // Every stream's pilots are taken relative to its first window pilot before
  // the residual sums, so the sum of squares does not cancel against the
  // cross terms at high SNR.
  wire    [TAG_W-1:0] tag_data = tag_reg[3];
  wire    [      3:0] data_term = `TAG_TERM(tag_data);
  wire    [      1:0] data_row = job_window_row_reg[data_term*2+:2];
  wire    [      2:0] data_row_count = job_row_count_reg[data_row*3+:3];

  reg     [      7:0] seen_reg;
  reg     [     31:0] reference_reg                                     [0:7];
  reg     [      7:0] seen_now;
  reg     [      7:0] seen_next;
  reg     [     31:0] lane_reference                                    [0:3];
  reg     [      3:0] lane_valid_now;
  reg     [      2:0] lane_stream_now                                   [0:3];
  reg     [      1:0] lane_pilot_now                                    [0:3];
  reg                 lane_half;
  reg                 lane_used;
  integer             lane;
  integer             stream;
  integer             reference_lane;
  integer             capture_lane;
  integer             snap_lane;
  integer             snap_stream;

  always @(*) begin
    seen_now  = `TAG_FIRST(tag_data) ? 8'd0 : seen_reg;
    seen_next = seen_now;
    for (lane = 0; lane < 4; lane = lane + 1) begin
      if (job_pair_reg) begin
        lane_pilot_now[lane] = (data_row_count == 3'd2) ? {1'b0, lane[0]} : 2'd0;
        lane_half = (data_row_count == 3'd2) ? lane[1] : lane[0];
        lane_used = ((data_row_count == 3'd2) || ((data_row_count == 3'd1) && (lane < 2))) &&
            (!lane_half ||
        `TAG_SECOND(tag_data)
        );
      end else begin
        lane_pilot_now[lane] = lane[1:0];
        lane_half = 1'b0;
        lane_used = (lane < data_row_count);
      end
      lane_stream_now[lane] = job_row_stream_reg[data_row*12+lane_pilot_now[lane]*3+:3] +
          (lane_half ? job_streams_reg[2:0] : 3'd0);
      lane_valid_now[lane] = `TAG_TERM_VALID(tag_data) && lane_used;
      lane_reference[lane] = reference_reg[lane_stream_now[lane]];
      if (lane_valid_now[lane] && !seen_now[lane_stream_now[lane]]) begin
        lane_reference[lane] = ls_hist_rd_data[lane*32+:32];
        seen_next[lane_stream_now[lane]] = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      seen_reg <= 8'd0;
    end else if (`TAG_SLOT(tag_data)) begin
      seen_reg <= seen_next;
    end
    for (reference_lane = 0; reference_lane < 4; reference_lane = reference_lane + 1) begin
      if (lane_valid_now[reference_lane] && !seen_now[lane_stream_now[reference_lane]])
        reference_reg[lane_stream_now[reference_lane]] <= ls_hist_rd_data[reference_lane*32+:32];
    end
  end

  reg        [31:0] lane_pilot_reg    [0:3];
  reg signed [16:0] lane_center_i_reg [0:3];
  reg signed [16:0] lane_center_q_reg [0:3];
  reg        [31:0] lane_reference_reg[0:3];
  reg        [ 3:0] lane_valid_reg;
  reg        [ 2:0] lane_stream_reg   [0:3];
  reg        [23:0] lane_wa_reg       [0:3];
  reg        [23:0] lane_wb_reg       [0:3];
  reg signed [ 4:0] lane_time_reg;

  always @(posedge clk) begin
    for (capture_lane = 0; capture_lane < 4; capture_lane = capture_lane + 1) begin
      lane_pilot_reg[capture_lane] <= ls_hist_rd_data[capture_lane*32+:32];
      lane_center_i_reg[capture_lane] <= $signed(
          {ls_hist_rd_data[capture_lane*32+15], ls_hist_rd_data[capture_lane*32+:16]}
      ) - $signed(
          {lane_reference[capture_lane][15], lane_reference[capture_lane][15:0]}
      );
      lane_center_q_reg[capture_lane] <= $signed(
          {ls_hist_rd_data[capture_lane*32+31], ls_hist_rd_data[capture_lane*32+16+:16]}
      ) - $signed(
          {lane_reference[capture_lane][31], lane_reference[capture_lane][31:16]}
      );
      lane_reference_reg[capture_lane] <= lane_reference[capture_lane];
      lane_valid_reg[capture_lane] <= lane_valid_now[capture_lane];
      lane_stream_reg[capture_lane] <= lane_stream_now[capture_lane];
      lane_wa_reg[capture_lane] <= cache_rd_data[lane_pilot_now[capture_lane]*48+:24];
      lane_wb_reg[capture_lane] <= cache_rd_data[lane_pilot_now[capture_lane]*48+24+:24];
    end
    lane_time_reg <= $signed({1'b0, data_term}) - $signed({1'b0, job_lb_reg});
  end

  // Products, two stages
  wire signed [39:0] prod_a_i        [0:3];
  wire signed [39:0] prod_a_q        [0:3];
  wire signed [39:0] prod_b_i        [0:3];
  wire signed [39:0] prod_b_q        [0:3];
  reg         [33:0] square_i_reg    [0:3];
  reg         [33:0] square_q_reg    [0:3];
  reg         [34:0] square_reg      [0:3];
  reg signed  [21:0] time_i_reg      [0:3];
  reg signed  [21:0] time_q_reg      [0:3];
  reg signed  [21:0] time_i_d_reg    [0:3];
  reg signed  [21:0] time_q_d_reg    [0:3];
  reg signed  [16:0] center_i_d1_reg [0:3];
  reg signed  [16:0] center_q_d1_reg [0:3];
  reg signed  [16:0] center_i_d2_reg [0:3];
  reg signed  [16:0] center_q_d2_reg [0:3];
  reg         [31:0] reference_d1_reg[0:3];
  reg         [31:0] reference_d2_reg[0:3];
  reg         [31:0] pilot_d1_reg    [0:3];
  reg         [31:0] pilot_d2_reg    [0:3];
  reg         [23:0] wa_d1_reg       [0:3];
  reg         [23:0] wa_d2_reg       [0:3];
  reg         [23:0] wb_d1_reg       [0:3];
  reg         [23:0] wb_d2_reg       [0:3];
  reg         [ 3:0] valid_d1_reg;
  reg         [ 3:0] valid_d2_reg;
  reg         [ 2:0] stream_d1_reg   [0:3];
  reg         [ 2:0] stream_d2_reg   [0:3];

  genvar g;
  generate
    for (g = 0; g < 4; g = g + 1) begin : g_lane
      wire signed [15:0] pilot_i = lane_pilot_reg[g][15:0];
      wire signed [15:0] pilot_q = lane_pilot_reg[g][31:16];

      mrx_mul_split #(
          .A_W(24),
          .B_W(16)
      ) u_mul_a_i (
          .clk    (clk),
          .enable (1'b1),
          .a      (lane_wa_reg[g]),
          .b      (pilot_i),
          .product(prod_a_i[g])
      );

      mrx_mul_split #(
          .A_W(24),
          .B_W(16)
      ) u_mul_a_q (
          .clk    (clk),
          .enable (1'b1),
          .a      (lane_wa_reg[g]),
          .b      (pilot_q),
          .product(prod_a_q[g])
      );

      mrx_mul_split #(
          .A_W(24),
          .B_W(16)
      ) u_mul_b_i (
          .clk    (clk),
          .enable (1'b1),
          .a      (lane_wb_reg[g]),
          .b      (pilot_i),
          .product(prod_b_i[g])
      );

      mrx_mul_split #(
          .A_W(24),
          .B_W(16)
      ) u_mul_b_q (
          .clk    (clk),
          .enable (1'b1),
          .a      (lane_wb_reg[g]),
          .b      (pilot_q),
          .product(prod_b_q[g])
      );

      always @(posedge clk) begin
        square_i_reg[g]     <= lane_center_i_reg[g] * lane_center_i_reg[g];
        square_q_reg[g]     <= lane_center_q_reg[g] * lane_center_q_reg[g];
        square_reg[g]       <= {1'b0, square_i_reg[g]} + {1'b0, square_q_reg[g]};
        time_i_reg[g]       <= lane_time_reg * lane_center_i_reg[g];
        time_q_reg[g]       <= lane_time_reg * lane_center_q_reg[g];
        time_i_d_reg[g]     <= time_i_reg[g];
        time_q_d_reg[g]     <= time_q_reg[g];
        center_i_d1_reg[g]  <= lane_center_i_reg[g];
        center_q_d1_reg[g]  <= lane_center_q_reg[g];
        center_i_d2_reg[g]  <= center_i_d1_reg[g];
        center_q_d2_reg[g]  <= center_q_d1_reg[g];
        reference_d1_reg[g] <= lane_reference_reg[g];
        reference_d2_reg[g] <= reference_d1_reg[g];
        pilot_d1_reg[g]     <= lane_pilot_reg[g];
        pilot_d2_reg[g]     <= pilot_d1_reg[g];
        wa_d1_reg[g]        <= lane_wa_reg[g];
        wa_d2_reg[g]        <= wa_d1_reg[g];
        wb_d1_reg[g]        <= lane_wb_reg[g];
        wb_d2_reg[g]        <= wb_d1_reg[g];
        stream_d1_reg[g]    <= lane_stream_reg[g];
        stream_d2_reg[g]    <= stream_d1_reg[g];
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_d1_reg <= 4'd0;
      valid_d2_reg <= 4'd0;
    end else begin
      valid_d1_reg <= lane_valid_reg;
      valid_d2_reg <= valid_d1_reg;
    end
  end

  // --------------------------------------------------------------------------
  // Per-stream sums
  // --------------------------------------------------------------------------
  localparam integer SUM_W = 44 * 4 + 28 * 2 + 37 + 26 * 2 + 21 * 2 + 32;

  // Sum record: A, B, weight sums, centred sums and the reference pilot
  `define SUM_A_I(v) v[SUM_W-1-:44]
  `define SUM_A_Q(v) v[SUM_W-45-:44]
  `define SUM_B_I(v) v[SUM_W-89-:44]
  `define SUM_B_Q(v) v[SUM_W-133-:44]
  `define SUM_WA(v) v[SUM_W-177-:28]
  `define SUM_WB(v) v[SUM_W-205-:28]
  `define SUM_SQ(v) v[SUM_W-233-:37]
  `define SUM_TP_I(v) v[SUM_W-270-:26]
  `define SUM_TP_Q(v) v[SUM_W-296-:26]
  `define SUM_P_I(v) v[SUM_W-322-:21]
  `define SUM_P_Q(v) v[SUM_W-343-:21]
  `define SUM_REF(v) v[31:0]

  wire [TAG_W-1:0] tag_acc = tag_reg[ACC_DELAY];

  reg  [SUM_W-1:0] sum_reg                      [0:7];
  reg  [SUM_W-1:0] sum_next                     [0:7];
  reg  [     31:0] raw_next                     [0:3];
  reg  [     31:0] raw_reg                      [0:3];

  reg  [SUM_W-1:0] sum_base;
  reg  [     43:0] add_a_i;
  reg  [     43:0] add_a_q;
  reg  [     43:0] add_b_i;
  reg  [     43:0] add_b_q;
  reg  [     27:0] add_wa;
  reg  [     27:0] add_wb;
  reg  [     36:0] add_sq;
  reg  [     25:0] add_tp_i;
  reg  [     25:0] add_tp_q;
  reg  [     20:0] add_p_i;
  reg  [     20:0] add_p_q;
  reg  [     31:0] add_reference;

  always @(*) begin
    for (stream = 0; stream < 8; stream = stream + 1) begin
      sum_base      = `TAG_FIRST(tag_acc) ? {SUM_W{1'b0}} : sum_reg[stream];
      add_a_i       = 44'd0;
      add_a_q       = 44'd0;
      add_b_i       = 44'd0;
      add_b_q       = 44'd0;
      add_wa        = 28'd0;
      add_wb        = 28'd0;
      add_sq        = 37'd0;
      add_tp_i      = 26'd0;
      add_tp_q      = 26'd0;
      add_p_i       = 21'd0;
      add_p_q       = 21'd0;
      add_reference = `SUM_REF(sum_base);
      for (lane = 0; lane < 4; lane = lane + 1) begin
        if (valid_d2_reg[lane] && (stream_d2_reg[lane] == stream[2:0])) begin
          add_a_i       = {{4{prod_a_i[lane][39]}}, prod_a_i[lane]};
          add_a_q       = {{4{prod_a_q[lane][39]}}, prod_a_q[lane]};
          add_b_i       = {{4{prod_b_i[lane][39]}}, prod_b_i[lane]};
          add_b_q       = {{4{prod_b_q[lane][39]}}, prod_b_q[lane]};
          add_wa        = {{4{wa_d2_reg[lane][23]}}, wa_d2_reg[lane]};
          add_wb        = {{4{wb_d2_reg[lane][23]}}, wb_d2_reg[lane]};
          add_sq        = {2'd0, square_reg[lane]};
          add_tp_i      = {{4{time_i_d_reg[lane][21]}}, time_i_d_reg[lane]};
          add_tp_q      = {{4{time_q_d_reg[lane][21]}}, time_q_d_reg[lane]};
          add_p_i       = {{4{center_i_d2_reg[lane][16]}}, center_i_d2_reg[lane]};
          add_p_q       = {{4{center_q_d2_reg[lane][16]}}, center_q_d2_reg[lane]};
          add_reference = reference_d2_reg[lane];
        end
      end
      sum_next[stream] = {
        `SUM_A_I(sum_base) + add_a_i,
        `SUM_A_Q(sum_base) + add_a_q,
        `SUM_B_I(sum_base) + add_b_i,
        `SUM_B_Q(sum_base) + add_b_q,
        `SUM_WA(sum_base) + add_wa,
        `SUM_WB(sum_base) + add_wb,
        `SUM_SQ(sum_base) + add_sq,
        `SUM_TP_I(sum_base) + add_tp_i,
        `SUM_TP_Q(sum_base) + add_tp_q,
        `SUM_P_I(sum_base) + add_p_i,
        `SUM_P_Q(sum_base) + add_p_q,
        add_reference
      };
    end
    for (lane = 0; lane < 4; lane = lane + 1) begin
      raw_next[lane] = raw_reg[lane];
      if (`TAG_TERM_VALID(tag_acc) && (`TAG_TERM(tag_acc) == job_lb_reg))
        raw_next[lane] = pilot_d2_reg[lane];
    end
  end

  // Snapshot handed to the finisher at the last term of a cluster
  reg  [    SUM_W-1:0] snap_sum                                           [0:7];
  reg  [         31:0] snap_raw                                           [0:3];
  reg  [          8:0] snap_cluster_reg;
  reg  [CLUSTER_W-1:0] snap_ordinal_reg;
  reg  [   BASE_W-1:0] snap_base_reg;
  reg  [          1:0] snap_ant_reg;
  reg                  snap_first_ant_reg;
  reg                  snap_last_ant_reg;
  reg                  snap_second_reg;
  reg  [          8:0] snap_cluster2_reg;
  wire                 snapshot = `TAG_SLOT(tag_acc) & `TAG_LAST(tag_acc);

  always @(posedge clk) begin
    for (snap_stream = 0; snap_stream < 8; snap_stream = snap_stream + 1) begin
      if (`TAG_SLOT(tag_acc)) sum_reg[snap_stream] <= sum_next[snap_stream];
      if (snapshot) snap_sum[snap_stream] <= sum_next[snap_stream];
    end
    for (snap_lane = 0; snap_lane < 4; snap_lane = snap_lane + 1) begin
      raw_reg[snap_lane] <= raw_next[snap_lane];
      if (snapshot) snap_raw[snap_lane] <= raw_next[snap_lane];
    end
    if (snapshot) begin
      snap_cluster_reg   <= `TAG_CLUSTER(tag_acc);
      snap_ordinal_reg   <= `TAG_ORDINAL(tag_acc);
      snap_base_reg      <= `TAG_BASE(tag_acc);
      snap_ant_reg       <= `TAG_ANT(tag_acc);
      snap_first_ant_reg <= `TAG_FIRST_ANT(tag_acc);
      snap_last_ant_reg  <= `TAG_LAST_ANT(tag_acc);
      snap_second_reg    <= `TAG_SECOND(tag_acc);
      snap_cluster2_reg  <= `TAG_CLUSTER2(tag_acc);
    end
  end

  // --------------------------------------------------------------------------
  // Finisher, one stream per clock
  // --------------------------------------------------------------------------
  reg        finish_active_reg;
  reg  [2:0] finish_stream_reg;
  wire [3:0] stream_total = (job_pair_reg & snap_second_reg) ? stream_span : job_streams_reg;
  wire [3:0] finish_count = (stream_total != 4'd0) ? stream_total : 4'd1;
  wire       finish_last = finish_active_reg & ({1'b0, finish_stream_reg} == finish_count - 4'd1);

  always @(posedge clk) begin
    if (!rst_n) begin
      finish_active_reg <= 1'b0;
      finish_stream_reg <= 3'd0;
    end else if (snapshot) begin
      finish_active_reg <= 1'b1;
      finish_stream_reg <= 3'd0;
    end else if (finish_active_reg) begin
      finish_stream_reg <= finish_stream_reg + 3'd1;
      if (finish_last) finish_active_reg <= 1'b0;
    end
  end

  // Round and saturate helpers
  function automatic signed [15:0] round_value(input signed [43:0] sum);
    reg signed [44:0] rounded;
    begin
      rounded = ($signed({sum[43], sum}) + 45'sd131072) >>> 18;
      if (rounded > 45'sd32767) round_value = 16'sh7fff;
      else if (rounded < -45'sd32768) round_value = 16'sh8000;
      else round_value = rounded[15:0];
    end
  endfunction


  // Stage F0
  // In pair mode streams NS and up belong to the second cluster
  wire [      2:0] fs = finish_stream_reg;
  wire [SUM_W-1:0] finish_sum = snap_sum[fs];
  wire             fs_half = job_pair_reg & ({1'b0, fs} >= job_streams_reg);
  wire [      2:0] fs_local = fs_half ? (fs - job_streams_reg[2:0]) : fs;
  wire [      2:0] own_row_count = job_row_count_reg[job_row_reg*3+:3];
  reg              in_row;
  reg  [      1:0] row_lane;
  always @(*) begin
    in_row   = 1'b0;
    row_lane = 2'd0;
    for (lane = 0; lane < 4; lane = lane + 1) begin
      if ((lane < own_row_count) &&
          (job_row_stream_reg[job_row_reg*12+lane*3+:3] == fs_local)) begin
        in_row = 1'b1;
        if (!job_pair_reg) row_lane = lane[1:0];
        else if (own_row_count == 3'd2) row_lane = {fs_half, lane[0]};
        else row_lane = {1'b0, fs_half};
      end
    end
  end

  reg f0_valid_reg;
  reg f0_write_reg;
  reg f0_beat_reg;
  reg f0_first_reg;
  reg f0_last_reg;
  reg f0_residual_reg;
  reg [2:0] f0_stream_reg;
  reg signed [15:0] f0_value_i_reg;
  reg signed [15:0] f0_value_q_reg;
  reg [SUM_W-1:0] f0_sum_reg;
  reg [31:0] f0_raw_reg;
  reg [17:0] f0_scale_reg;
  reg [8:0] f0_cluster_reg;
  reg [CLUSTER_W-1:0] f0_ordinal_reg;
  reg [BASE_W-1:0] f0_base_reg;
  reg [1:0] f0_ant_reg;
  reg f0_first_ant_reg;
  reg f0_last_ant_reg;

  wire present_now = job_present_reg[fs_local];
  wire                       stream_end = finish_last |
      (job_pair_reg & snap_second_reg & ({1'b0, fs} == job_streams_reg - 4'd1));

  always @(posedge clk) begin
    if (!rst_n) begin
      f0_valid_reg <= 1'b0;
      f0_write_reg <= 1'b0;
      f0_beat_reg  <= 1'b0;
    end else begin
      f0_valid_reg <= finish_active_reg;
      f0_write_reg <= finish_active_reg & ({1'b0, fs} < stream_total);
      f0_beat_reg  <= finish_active_reg & job_mode_fit_reg & in_row & ({1'b0, fs} < stream_total);
    end
    f0_first_reg     <= (fs_local == 3'd0);
    f0_last_reg      <= stream_end;
    f0_residual_reg  <= job_residual_reg[fs_local] & ({1'b0, fs} < stream_total);
    f0_stream_reg    <= fs;
    f0_value_i_reg   <= present_now ? round_value(`SUM_B_I(finish_sum)) : 16'sd0;
    f0_value_q_reg   <= present_now ? round_value(`SUM_B_Q(finish_sum)) : 16'sd0;
    f0_sum_reg       <= finish_sum;
    f0_raw_reg       <= snap_raw[row_lane];
    f0_scale_reg     <= job_scale_reg[fs_local*18+:18];
    f0_cluster_reg   <= fs_half ? snap_cluster2_reg : snap_cluster_reg;
    f0_ordinal_reg   <= snap_ordinal_reg + {{(CLUSTER_W - 1) {1'b0}}, fs_half};
    f0_base_reg      <= snap_base_reg;
    f0_ant_reg       <= snap_ant_reg;
    f0_first_ant_reg <= snap_first_ant_reg;
    f0_last_ant_reg  <= snap_last_ant_reg;
  end

  // Stream buffer write
  always @(posedge clk) begin
    if (!rst_n) stream_wr_en <= 1'b0;
    else stream_wr_en <= f0_write_reg;
    stream_wr_ant  <= f0_ant_reg;
    stream_wr_addr <= {job_slot_reg, f0_base_reg + {{(BASE_W - 3) {1'b0}}, f0_stream_reg}};
    stream_wr_data <= {f0_value_q_reg, f0_value_i_reg};
  end

  // --------------------------------------------------------------------------
  // Job end, queued behind the finisher
  // --------------------------------------------------------------------------
  // The end token follows the job's last read through the tags. It fires once
  // the finisher has let go of the job's last cluster, so the next job's
  // beats on tfit_ls always come after this job's last beat.
  wire       end_arrive = `TAG_END(tag_acc);
  reg        end_wait_reg;
  reg  [1:0] end_ant_reg;
  reg        f0_end_reg;
  reg  [1:0] f0_end_ant_reg;
  wire       end_fire = (end_arrive | end_wait_reg) & !finish_active_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      end_wait_reg <= 1'b0;
      f0_end_reg   <= 1'b0;
    end else begin
      end_wait_reg <= (end_arrive | end_wait_reg) & finish_active_reg;
      f0_end_reg   <= end_fire;
    end
    if (end_arrive) end_ant_reg <= `TAG_ANT(tag_acc);
    f0_end_ant_reg <= end_arrive ? `TAG_ANT(tag_acc) : end_ant_reg;
  end

  // --------------------------------------------------------------------------
  // Residual and cluster noise
  // --------------------------------------------------------------------------
  wire residual_busy;

  mrx_tfit_residual #(
      .FFT_LOG2_MAX(FFT_LOG2_MAX)
  ) u_residual (
      .clk              (clk),
      .rst_n            (rst_n),
      .stream_valid     (f0_valid_reg),
      .stream_first     (f0_first_reg),
      .stream_last      (f0_last_reg),
      .stream_residual  (f0_residual_reg),
      .stream_written   (f0_write_reg),
      .stream_ant       (f0_ant_reg),
      .stream_value     ({f0_value_q_reg, f0_value_i_reg}),
      .job_end          (f0_end_reg),
      .job_end_ant      (f0_end_ant_reg),
      .stream_scale     (f0_scale_reg),
      .stream_cluster   (f0_cluster_reg),
      .stream_ordinal   (f0_ordinal_reg),
      .sum_a_i          (`SUM_A_I(f0_sum_reg)),
      .sum_a_q          (`SUM_A_Q(f0_sum_reg)),
      .sum_b_i          (`SUM_B_I(f0_sum_reg)),
      .sum_b_q          (`SUM_B_Q(f0_sum_reg)),
      .sum_wa           (`SUM_WA(f0_sum_reg)),
      .sum_wb           (`SUM_WB(f0_sum_reg)),
      .sum_sq           (`SUM_SQ(f0_sum_reg)),
      .sum_tp_i         (`SUM_TP_I(f0_sum_reg)),
      .sum_tp_q         (`SUM_TP_Q(f0_sum_reg)),
      .sum_p_i          (`SUM_P_I(f0_sum_reg)),
      .sum_p_q          (`SUM_P_Q(f0_sum_reg)),
      .sum_reference    (`SUM_REF(f0_sum_reg)),
      .stream_first_ant (f0_first_ant_reg),
      .stream_last_ant  (f0_last_ant_reg),
      .run_mode_fit     (job_mode_fit_reg),
      .run_noise_floor  (job_noise_floor_reg),
      .run_slot         (job_slot_reg),
      .recip_count_index(recip_count_index),
      .recip_count      (recip_count),
      .cluster_wr_en    (cluster_wr_en),
      .cluster_wr_addr  (cluster_wr_addr),
      .cluster_wr_data  (cluster_wr_data),
      .progress_inc     (progress_inc),
      .tfit_snr_valid   (tfit_snr_valid),
      .tfit_snr_ant     (tfit_snr_ant),
      .tfit_snr_signal  (tfit_snr_signal),
      .tfit_snr_resid   (tfit_snr_resid),
      .busy             (residual_busy)
  );

  // --------------------------------------------------------------------------
  // Fitted line to mrx_ls, one beat held back to mark the last
  // --------------------------------------------------------------------------
  reg        pending_valid_reg;
  reg [31:0] pending_fit_reg;
  reg [31:0] pending_raw_reg;
  reg [ 1:0] pending_ant_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_valid_reg <= 1'b0;
      tfit_ls_valid     <= 1'b0;
      tfit_ls_last      <= 1'b0;
      tfit_ls_empty     <= 1'b0;
    end else begin
      tfit_ls_valid <= 1'b0;
      tfit_ls_last  <= 1'b0;
      tfit_ls_empty <= 1'b0;
      if (f0_beat_reg) begin
        pending_valid_reg <= 1'b1;
        if (pending_valid_reg) tfit_ls_valid <= 1'b1;
      end
      if (f0_end_reg) begin
        tfit_ls_valid     <= 1'b1;
        tfit_ls_last      <= 1'b1;
        tfit_ls_empty     <= !pending_valid_reg;
        pending_valid_reg <= 1'b0;
      end
    end
    if (f0_beat_reg) begin
      pending_fit_reg <= {f0_value_q_reg, f0_value_i_reg};
      pending_raw_reg <= f0_raw_reg;
      pending_ant_reg <= f0_ant_reg;
    end
    if (f0_beat_reg || f0_end_reg) begin
      tfit_ls_fit <= pending_valid_reg ? pending_fit_reg : 32'd0;
      tfit_ls_raw <= pending_valid_reg ? pending_raw_reg : 32'd0;
      tfit_ls_ant <= f0_end_reg ? f0_end_ant_reg : pending_ant_reg;
    end
  end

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

  wire tail_idle = (read_state_reg == READ_DONE) & !tags_active & !finish_active_reg &
      !end_wait_reg & !f0_valid_reg & !f0_end_reg & !stream_wr_en & !residual_busy &
      !tfit_ls_valid;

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

  assign busy = !tail_idle | tail_pending_reg | symbol_complete;

  `undef TAG_END
  `undef TAG_ANT
  `undef TAG_FIRST_ANT
  `undef TAG_LAST_ANT
  `undef TAG_SECOND
  `undef TAG_CLUSTER2
  `undef TAG_SLOT
  `undef TAG_TERM_VALID
  `undef TAG_FIRST
  `undef TAG_LAST
  `undef TAG_TERM
  `undef TAG_CLUSTER
  `undef TAG_ORDINAL
  `undef TAG_BASE
  `undef SUM_A_I
  `undef SUM_A_Q
  `undef SUM_B_I
  `undef SUM_B_Q
  `undef SUM_WA
  `undef SUM_WB
  `undef SUM_SQ
  `undef SUM_TP_I
  `undef SUM_TP_Q
  `undef SUM_P_I
  `undef SUM_P_Q
  `undef SUM_REF

endmodule
