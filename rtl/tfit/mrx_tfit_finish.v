// ============================================================================
// mrx_tfit_finish.v : stream finisher, stream writes and fitted beats
// ============================================================================

module mrx_tfit_finish #(
    parameter integer FFT_LOG2_MAX = 12,
    parameter integer STREAMS      = 8,
    parameter integer ROWS         = 4,
    parameter integer LANES        = 4,
    parameter integer STREAM_W     = 3,
    parameter integer COUNT_W      = 3,
    parameter integer SCALE_W      = 18,
    parameter integer PILOT_W      = 32,
    parameter integer ACC_W        = 44,
    parameter integer WSUM_W       = 28,
    parameter integer SQ_W         = 37,
    parameter integer TP_W         = 26,
    parameter integer P_W          = 21
) (
    input  wire                           clk,
    input  wire                           rst_n,
    // last term of a cluster and its tag
    input  wire                           snapshot,
    input  wire [                    8:0] tag_cluster,
    input  wire [       FFT_LOG2_MAX-4:0] tag_ordinal,
    input  wire [       FFT_LOG2_MAX-2:0] tag_base,
    input  wire [                    1:0] tag_ant,
    input  wire                           tag_first_ant,
    input  wire                           tag_last_ant,
    input  wire                           tag_second,
    input  wire [                    8:0] tag_cluster2,
    input  wire                           tag_end,
    input  wire                           tag_more,
    // job parameters
    input  wire                           job_mode_fit,
    input  wire                           job_pair,
    input  wire [                    3:0] job_streams,
    input  wire [                    7:0] job_present,
    input  wire [                    7:0] job_residual,
    input  wire [                    1:0] job_row,
    input  wire [       ROWS*COUNT_W-1:0] job_row_count,
    input  wire [ROWS*LANES*STREAM_W-1:0] job_row_stream,
    input  wire [    STREAMS*SCALE_W-1:0] job_scale,
    input  wire [                   23:0] job_noise_floor,
    input  wire                           job_slot,
    // window sums of the stream being finished
    output wire [                    2:0] finish_stream,
    input  wire [              ACC_W-1:0] finish_a_i,
    input  wire [              ACC_W-1:0] finish_a_q,
    input  wire [              ACC_W-1:0] finish_b_i,
    input  wire [              ACC_W-1:0] finish_b_q,
    input  wire [             WSUM_W-1:0] finish_wa,
    input  wire [             WSUM_W-1:0] finish_wb,
    input  wire [               SQ_W-1:0] finish_sq,
    input  wire [               TP_W-1:0] finish_tp_i,
    input  wire [               TP_W-1:0] finish_tp_q,
    input  wire [                P_W-1:0] finish_p_i,
    input  wire [                P_W-1:0] finish_p_q,
    input  wire [            PILOT_W-1:0] finish_reference,
    input  wire [      LANES*PILOT_W-1:0] snap_raw,
    // count reciprocal
    output wire [                    5:0] recip_count_index,
    input  wire [                   19:0] recip_count,
    // stream buffer and cluster words
    output reg                            stream_wr_en,
    output reg  [                    1:0] stream_wr_ant,
    output reg  [       FFT_LOG2_MAX-1:0] stream_wr_addr,
    output reg  [                   31:0] stream_wr_data,
    output wire                           cluster_wr_en,
    output wire [       FFT_LOG2_MAX-3:0] cluster_wr_addr,
    output wire [                   40:0] cluster_wr_data,
    output reg                            stream_close,
    // fitted line to mrx_ls
    output reg                            tfit_ls_valid,
    output reg  [                    1:0] tfit_ls_ant,
    output reg  [                   31:0] tfit_ls_fit,
    output reg  [                   31:0] tfit_ls_raw,
    output reg                            tfit_ls_last,
    output reg                            tfit_ls_empty,
    output wire                           tfit_snr_valid,
    output wire [                    1:0] tfit_snr_ant,
    output wire [                   31:0] tfit_snr_signal,
    output wire [                   31:0] tfit_snr_resid,
    output wire                           busy
);

  localparam integer CLUSTER_W = FFT_LOG2_MAX - 3;
  localparam integer BASE_W = FFT_LOG2_MAX - 1;

  // --------------------------------------------------------------------------
  // Cluster tag, held for the finisher from its last term
  // --------------------------------------------------------------------------
  reg     [          8:0] snap_cluster_reg;
  reg     [CLUSTER_W-1:0] snap_ordinal_reg;
  reg     [   BASE_W-1:0] snap_base_reg;
  reg     [          1:0] snap_ant_reg;
  reg                     snap_first_ant_reg;
  reg                     snap_last_ant_reg;
  reg                     snap_second_reg;
  reg     [          8:0] snap_cluster2_reg;
  reg                     snap_more_reg;
  reg                     finish_active_reg;
  reg     [          2:0] finish_stream_reg;
  wire    [          2:0] fs = finish_stream_reg;
  wire    [          3:0] stream_span = job_pair ? {job_streams[2:0], 1'b0} : job_streams;
  integer                 lane;

  assign finish_stream = finish_stream_reg;

  always @(posedge clk) begin
    if (snapshot) begin
      snap_cluster_reg   <= tag_cluster;
      snap_ordinal_reg   <= tag_ordinal;
      snap_base_reg      <= tag_base;
      snap_ant_reg       <= tag_ant;
      snap_first_ant_reg <= tag_first_ant;
      snap_last_ant_reg  <= tag_last_ant;
      snap_second_reg    <= tag_second;
      snap_cluster2_reg  <= tag_cluster2;
      snap_more_reg      <= tag_more;
    end
  end

  // --------------------------------------------------------------------------
  // Finisher, one stream per clock
  // --------------------------------------------------------------------------
  wire [3:0] stream_total = (job_pair & snap_second_reg) ? stream_span : job_streams;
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
  wire       fs_half = job_pair & ({1'b0, fs} >= job_streams);
  wire [2:0] fs_local = fs_half ? (fs - job_streams[2:0]) : fs;
  wire [2:0] own_row_count = job_row_count[job_row*COUNT_W+:COUNT_W];
  reg        in_row;
  reg  [1:0] row_lane;
  always @(*) begin
    in_row   = 1'b0;
    row_lane = 2'd0;
    for (lane = 0; lane < 4; lane = lane + 1) begin
      if ((lane < own_row_count) &&
          (job_row_stream[(job_row*LANES+lane)*STREAM_W+:STREAM_W] == fs_local)) begin
        in_row = 1'b1;
        if (!job_pair) row_lane = lane[1:0];
        else if (own_row_count == 3'd2) row_lane = {fs_half, lane[0]};
        else row_lane = {1'b0, fs_half};
      end
    end
  end

  reg f0_valid_reg;
  reg f0_write_reg;
  reg f0_beat_reg;
  reg f0_more_reg;
  reg f0_first_reg;
  reg f0_last_reg;
  reg f0_residual_reg;
  reg [2:0] f0_stream_reg;
  reg signed [15:0] f0_value_i_reg;
  reg signed [15:0] f0_value_q_reg;
  reg [ACC_W-1:0] f0_a_i_reg;
  reg [ACC_W-1:0] f0_a_q_reg;
  reg [ACC_W-1:0] f0_b_i_reg;
  reg [ACC_W-1:0] f0_b_q_reg;
  reg [WSUM_W-1:0] f0_wa_reg;
  reg [WSUM_W-1:0] f0_wb_reg;
  reg [SQ_W-1:0] f0_sq_reg;
  reg [TP_W-1:0] f0_tp_i_reg;
  reg [TP_W-1:0] f0_tp_q_reg;
  reg [P_W-1:0] f0_p_i_reg;
  reg [P_W-1:0] f0_p_q_reg;
  reg [PILOT_W-1:0] f0_reference_reg;
  reg [PILOT_W-1:0] f0_raw_reg;
  reg [SCALE_W-1:0] f0_scale_reg;
  reg [8:0] f0_cluster_reg;
  reg [CLUSTER_W-1:0] f0_ordinal_reg;
  reg [BASE_W-1:0] f0_base_reg;
  reg [1:0] f0_ant_reg;
  reg f0_first_ant_reg;
  reg f0_last_ant_reg;

  wire present_now = job_present[fs_local];
  wire                       stream_end = finish_last |
      (job_pair & snap_second_reg & ({1'b0, fs} == job_streams - 4'd1));

  always @(posedge clk) begin
    if (!rst_n) begin
      f0_valid_reg <= 1'b0;
      f0_write_reg <= 1'b0;
      f0_beat_reg  <= 1'b0;
      f0_more_reg  <= 1'b0;
    end else begin
      f0_valid_reg <= finish_active_reg;
      f0_write_reg <= finish_active_reg & ({1'b0, fs} < stream_total);
      f0_beat_reg  <= finish_active_reg & job_mode_fit & in_row & ({1'b0, fs} < stream_total);
      f0_more_reg  <= finish_last & snap_more_reg;
    end
    f0_first_reg     <= (fs_local == 3'd0);
    f0_last_reg      <= stream_end;
    f0_residual_reg  <= job_residual[fs_local] & ({1'b0, fs} < stream_total);
    f0_stream_reg    <= fs;
    f0_value_i_reg   <= present_now ? round_value(finish_b_i) : 16'sd0;
    f0_value_q_reg   <= present_now ? round_value(finish_b_q) : 16'sd0;
    f0_raw_reg       <= snap_raw[row_lane*PILOT_W+:PILOT_W];
    f0_cluster_reg   <= fs_half ? snap_cluster2_reg : snap_cluster_reg;
    f0_ordinal_reg   <= snap_ordinal_reg + {{(CLUSTER_W - 1) {1'b0}}, fs_half};
    f0_base_reg      <= snap_base_reg;
    f0_ant_reg       <= snap_ant_reg;
    f0_first_ant_reg <= snap_first_ant_reg;
    f0_last_ant_reg  <= snap_last_ant_reg;
  end

  // The sums of the stream being finished hold between clusters, so the
  // residual multipliers see no new operand without a stream
  always @(posedge clk) begin
    if (finish_active_reg) begin
      f0_a_i_reg       <= finish_a_i;
      f0_a_q_reg       <= finish_a_q;
      f0_b_i_reg       <= finish_b_i;
      f0_b_q_reg       <= finish_b_q;
      f0_wa_reg        <= finish_wa;
      f0_wb_reg        <= finish_wb;
      f0_sq_reg        <= finish_sq;
      f0_tp_i_reg      <= finish_tp_i;
      f0_tp_q_reg      <= finish_tp_q;
      f0_p_i_reg       <= finish_p_i;
      f0_p_q_reg       <= finish_p_q;
      f0_reference_reg <= finish_reference;
      f0_scale_reg     <= job_scale[fs_local*SCALE_W+:SCALE_W];
    end
  end

  // Stream buffer write, closing a cluster with the last stream of its last antenna
  always @(posedge clk) begin
    if (!rst_n) begin
      stream_wr_en <= 1'b0;
      stream_close <= 1'b0;
    end else begin
      stream_wr_en <= f0_write_reg;
      stream_close <= f0_valid_reg & f0_last_reg & f0_last_ant_reg;
    end
    stream_wr_ant  <= f0_ant_reg;
    stream_wr_addr <= {job_slot, f0_base_reg + {{(BASE_W - 3) {1'b0}}, f0_stream_reg}};
    stream_wr_data <= {f0_value_q_reg, f0_value_i_reg};
  end

  // --------------------------------------------------------------------------
  // Job end, queued behind the finisher
  // --------------------------------------------------------------------------
  // The end token follows the job's last read through the tags. It fires once
  // the finisher has let go of the job's last cluster, so the next job's
  // beats on tfit_ls always come after this job's last beat.
  wire       end_arrive = tag_end;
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
    if (end_arrive) end_ant_reg <= tag_ant;
    f0_end_ant_reg <= end_arrive ? tag_ant : end_ant_reg;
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
      .sum_a_i          (f0_a_i_reg),
      .sum_a_q          (f0_a_q_reg),
      .sum_b_i          (f0_b_i_reg),
      .sum_b_q          (f0_b_q_reg),
      .sum_wa           (f0_wa_reg),
      .sum_wb           (f0_wb_reg),
      .sum_sq           (f0_sq_reg),
      .sum_tp_i         (f0_tp_i_reg),
      .sum_tp_q         (f0_tp_q_reg),
      .sum_p_i          (f0_p_i_reg),
      .sum_p_q          (f0_p_q_reg),
      .sum_reference    (f0_reference_reg),
      .stream_first_ant (f0_first_ant_reg),
      .stream_last_ant  (f0_last_ant_reg),
      .run_mode_fit     (job_mode_fit),
      .run_noise_floor  (job_noise_floor),
      .run_slot         (job_slot),
      .recip_count_index(recip_count_index),
      .recip_count      (recip_count),
      .cluster_wr_en    (cluster_wr_en),
      .cluster_wr_addr  (cluster_wr_addr),
      .cluster_wr_data  (cluster_wr_data),
      .tfit_snr_valid   (tfit_snr_valid),
      .tfit_snr_ant     (tfit_snr_ant),
      .tfit_snr_signal  (tfit_snr_signal),
      .tfit_snr_resid   (tfit_snr_resid),
      .busy             (residual_busy)
  );

  // --------------------------------------------------------------------------
  // Fitted line to mrx_ls, one beat held back to mark the last
  // --------------------------------------------------------------------------
  // The held beat leaves early after a group that another group of the job
  // follows, because that group's beats come after it. The CPE of mrx_ls is
  // formed from the highest antenna's first clusters and waits for them.
  reg         pending_valid_reg;
  reg         more_reg;
  reg  [31:0] pending_fit_reg;
  reg  [31:0] pending_raw_reg;
  reg  [ 1:0] pending_ant_reg;
  wire        pending_flush = more_reg & pending_valid_reg & !f0_beat_reg & !f0_end_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_valid_reg <= 1'b0;
      more_reg          <= 1'b0;
      tfit_ls_valid     <= 1'b0;
      tfit_ls_last      <= 1'b0;
      tfit_ls_empty     <= 1'b0;
    end else begin
      more_reg      <= f0_more_reg;
      tfit_ls_valid <= 1'b0;
      tfit_ls_last  <= 1'b0;
      tfit_ls_empty <= 1'b0;
      if (pending_flush) begin
        pending_valid_reg <= 1'b0;
        tfit_ls_valid     <= 1'b1;
      end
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
    if (f0_beat_reg || f0_end_reg || pending_flush) begin
      tfit_ls_fit <= pending_valid_reg ? pending_fit_reg : 32'd0;
      tfit_ls_raw <= pending_valid_reg ? pending_raw_reg : 32'd0;
      tfit_ls_ant <= f0_end_reg ? f0_end_ant_reg : pending_ant_reg;
    end
  end

  assign busy = finish_active_reg | end_wait_reg | f0_valid_reg | f0_end_reg | stream_wr_en | stream_close | residual_busy |
      tfit_ls_valid | f0_more_reg | more_reg;

endmodule
