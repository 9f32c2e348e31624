// ============================================================================
// mrx_tfit_lanes.v : window term lanes, centring and products
// ============================================================================

module mrx_tfit_lanes #(
    parameter integer LANES     = 4,
    parameter integer TERMS     = 14,
    parameter integer ROWS      = 4,
    parameter integer PILOT_W   = 32,
    parameter integer WEIGHT_W  = 24,
    parameter integer PRODUCT_W = 40,
    parameter integer SQUARE_W  = 35,
    parameter integer TIME_W    = 22,
    parameter integer CENTER_W  = 17
) (
    input  wire                        clk,
    input  wire                        rst_n,
    // term of the history data
    input  wire                        term_slot,
    input  wire                        term_valid,
    input  wire                        term_first,
    input  wire                        term_second,
    input  wire [                 3:0] term,
    // job
    input  wire                        job_pair,
    input  wire [                 3:0] job_lb,
    input  wire [                 2:0] job_streams,
    input  wire [          ROWS*3-1:0] job_row_count,
    input  wire [    ROWS*LANES*3-1:0] job_row_stream,
    input  wire [         TERMS*2-1:0] job_window_row,
    // history and weights
    input  wire [   LANES*PILOT_W-1:0] ls_hist_rd_data,
    input  wire [LANES*2*WEIGHT_W-1:0] cache_rd_data,
    // terms, lined up with the products
    output wire [           LANES-1:0] lane_valid,
    output wire [         LANES*3-1:0] lane_stream,
    output wire [ LANES*PRODUCT_W-1:0] lane_prod_a_i,
    output wire [ LANES*PRODUCT_W-1:0] lane_prod_a_q,
    output wire [ LANES*PRODUCT_W-1:0] lane_prod_b_i,
    output wire [ LANES*PRODUCT_W-1:0] lane_prod_b_q,
    output wire [  LANES*WEIGHT_W-1:0] lane_wa,
    output wire [  LANES*WEIGHT_W-1:0] lane_wb,
    output wire [  LANES*SQUARE_W-1:0] lane_square,
    output wire [    LANES*TIME_W-1:0] lane_time_i,
    output wire [    LANES*TIME_W-1:0] lane_time_q,
    output wire [  LANES*CENTER_W-1:0] lane_center_i,
    output wire [  LANES*CENTER_W-1:0] lane_center_q,
    output wire [   LANES*PILOT_W-1:0] lane_reference,
    output wire [   LANES*PILOT_W-1:0] lane_pilot
);

  // Every stream's pilots are taken relative to its first window pilot before
  // the residual sums, so the sum of squares does not cancel against the
  // cross terms at high SNR.
  wire    [ 3:0] data_term = term;
  wire    [ 1:0] data_row = job_window_row[data_term*2+:2];
  wire    [ 2:0] data_row_count = job_row_count[data_row*3+:3];

  reg     [ 7:0] seen_reg;
  reg     [31:0] reference_reg                                 [0:7];
  reg     [ 7:0] seen_now;
  reg     [ 7:0] seen_next;
  reg     [31:0] lane_reference_now                            [0:3];
  reg     [ 3:0] lane_valid_now;
  reg     [ 2:0] lane_stream_now                               [0:3];
  reg     [ 1:0] lane_pilot_now                                [0:3];
  reg            lane_half;
  reg            lane_used;
  integer        lane;
  integer        reference_lane;
  integer        capture_lane;

  always @(*) begin
    seen_now  = term_first ? 8'd0 : seen_reg;
    seen_next = seen_now;
    for (lane = 0; lane < 4; lane = lane + 1) begin
      if (job_pair) begin
        lane_pilot_now[lane] = (data_row_count == 3'd2) ? {1'b0, lane[0]} : 2'd0;
        lane_half = (data_row_count == 3'd2) ? lane[1] : lane[0];
        lane_used = ((data_row_count == 3'd2) || ((data_row_count == 3'd1) && (lane < 2))) &&
            (!lane_half || term_second);
      end else begin
        lane_pilot_now[lane] = lane[1:0];
        lane_half = 1'b0;
        lane_used = (lane < data_row_count);
      end
      lane_stream_now[lane] = job_row_stream[data_row*12+lane_pilot_now[lane]*3+:3] +
          (lane_half ? job_streams : 3'd0);
      lane_valid_now[lane] = term_valid && lane_used;
      lane_reference_now[lane] = reference_reg[lane_stream_now[lane]];
      if (lane_valid_now[lane] && !seen_now[lane_stream_now[lane]]) begin
        lane_reference_now[lane] = ls_hist_rd_data[lane*32+:32];
        seen_next[lane_stream_now[lane]] = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      seen_reg <= 8'd0;
    end else if (term_slot) begin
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

  // Multiplier operands load only with a valid term and hold otherwise
  always @(posedge clk) begin
    for (capture_lane = 0; capture_lane < 4; capture_lane = capture_lane + 1) begin
      lane_reference_reg[capture_lane] <= lane_reference_now[capture_lane];
      lane_valid_reg[capture_lane] <= lane_valid_now[capture_lane];
      lane_stream_reg[capture_lane] <= lane_stream_now[capture_lane];
    end
  end

  always @(posedge clk) begin
    for (capture_lane = 0; capture_lane < 4; capture_lane = capture_lane + 1) begin
      if (lane_valid_now[capture_lane]) begin
        lane_pilot_reg[capture_lane] <= ls_hist_rd_data[capture_lane*32+:32];
        lane_center_i_reg[capture_lane] <= $signed(
            {ls_hist_rd_data[capture_lane*32+15], ls_hist_rd_data[capture_lane*32+:16]}
        ) - $signed(
            {lane_reference_now[capture_lane][15], lane_reference_now[capture_lane][15:0]}
        );
        lane_center_q_reg[capture_lane] <= $signed(
            {ls_hist_rd_data[capture_lane*32+31], ls_hist_rd_data[capture_lane*32+16+:16]}
        ) - $signed(
            {lane_reference_now[capture_lane][31], lane_reference_now[capture_lane][31:16]}
        );
        lane_wa_reg[capture_lane] <= cache_rd_data[lane_pilot_now[capture_lane]*48+:24];
        lane_wb_reg[capture_lane] <= cache_rd_data[lane_pilot_now[capture_lane]*48+24+:24];
      end
    end
    if (|lane_valid_now) lane_time_reg <= $signed({1'b0, data_term}) - $signed({1'b0, job_lb});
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
  // Outputs
  // --------------------------------------------------------------------------
  genvar out_lane;
  generate
    for (out_lane = 0; out_lane < 4; out_lane = out_lane + 1) begin : g_out
      assign lane_stream[out_lane*3+:3]                   = stream_d2_reg[out_lane];
      assign lane_prod_a_i[out_lane*PRODUCT_W+:PRODUCT_W] = prod_a_i[out_lane];
      assign lane_prod_a_q[out_lane*PRODUCT_W+:PRODUCT_W] = prod_a_q[out_lane];
      assign lane_prod_b_i[out_lane*PRODUCT_W+:PRODUCT_W] = prod_b_i[out_lane];
      assign lane_prod_b_q[out_lane*PRODUCT_W+:PRODUCT_W] = prod_b_q[out_lane];
      assign lane_wa[out_lane*WEIGHT_W+:WEIGHT_W]         = wa_d2_reg[out_lane];
      assign lane_wb[out_lane*WEIGHT_W+:WEIGHT_W]         = wb_d2_reg[out_lane];
      assign lane_square[out_lane*SQUARE_W+:SQUARE_W]     = square_reg[out_lane];
      assign lane_time_i[out_lane*TIME_W+:TIME_W]         = time_i_d_reg[out_lane];
      assign lane_time_q[out_lane*TIME_W+:TIME_W]         = time_q_d_reg[out_lane];
      assign lane_center_i[out_lane*CENTER_W+:CENTER_W]   = center_i_d2_reg[out_lane];
      assign lane_center_q[out_lane*CENTER_W+:CENTER_W]   = center_q_d2_reg[out_lane];
      assign lane_reference[out_lane*PILOT_W+:PILOT_W]    = reference_d2_reg[out_lane];
      assign lane_pilot[out_lane*PILOT_W+:PILOT_W]        = pilot_d2_reg[out_lane];
    end
  endgenerate

  assign lane_valid = valid_d2_reg;

endmodule
