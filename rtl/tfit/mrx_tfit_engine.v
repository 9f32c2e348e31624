// ============================================================================
// mrx_tfit_engine.v : job control, weight setup and history reads
// ============================================================================

`include "mrx_defs.vh"

module mrx_tfit_engine #(
    parameter integer FFT_LOG2_MAX = 12,
    parameter integer SLOT_W       = FFT_LOG2_MAX - 3,
    // Window, pattern and weight buses, packed per term, stream, row and lane
    parameter integer TERMS        = 14,
    parameter integer STREAMS      = 8,
    parameter integer ROWS         = 4,
    parameter integer LANES        = 4,
    parameter integer ROW_W        = 2,
    parameter integer STREAM_W     = 3,
    parameter integer COUNT_W      = 3,
    parameter integer SCALE_W      = 18,
    parameter integer WEIGHT_W     = 24
) (
    input  wire                    clk,
    input  wire                    rst_n,
    // job from the queue
    input  wire                    job_valid,
    output wire                    job_done,
    input  wire                    job_record_only,
    input  wire [             1:0] job_ant,
    input  wire                    job_first,
    input  wire                    job_last,
    input  wire [             3:0] job_lb,
    input  wire [             2:0] job_la,
    input  wire [   14*SLOT_W-1:0] job_window_slot,
    input  wire [ TERMS*ROW_W-1:0] job_window_row,
    input  wire [ `MRX_DESC_W-1:0] job_desc,
    // stream list
    output wire                    pattern_bank,
    output wire [             5:0] pattern_size,
    input  wire [             3:0] stream_count,
    input  wire [             7:0] stream_layer1,
    input  wire [STREAMS*ROWS-1:0] stream_rows,
    input  wire [ROWS*COUNT_W-1:0] row_count,
    input  wire [ROWS*LANES*STREAM_W-1:0] row_stream,
    output wire                    alloc_bank,
    output wire [FFT_LOG2_MAX-7:0] alloc_group,
    input  wire [             7:0] alloc_flags,
    // table reads
    output reg                     weight_rd_en,
    output reg  [            12:0] weight_rd_addr,
    input  wire                    weight_rd_grant,
    input  wire [            23:0] weight_a,
    input  wire [            23:0] weight_b,
    output reg                     shape_rd_en,
    output reg  [             8:0] shape_rd_addr,
    input  wire                    shape_rd_grant,
    input  wire [             7:0] shape_data,
    output reg                     scale_rd_en,
    output reg  [             8:0] scale_rd_addr,
    input  wire                    scale_rd_grant,
    input  wire [            17:0] scale_data,
    output wire                    recip_spacing_bank,
    output wire [             5:0] recip_spacing_index,
    input  wire [            19:0] recip_spacing,
    // record to mrx_ffit
    output wire                    record_valid,
    input  wire                    record_ready,
    output wire [            24:0] record_info,
    // stream slots
    input  wire                    slot_free,
    output wire                    slot_reset,
    output wire                    slot_reset_index,
    output wire                    job_slot,
    // run control towards the datapath
    output wire                    run_start,
    output wire                    run_mode_fit,
    output wire [             3:0] run_lb,
    output wire [             3:0] run_terms,
    output wire [             3:0] run_streams,
    output wire [             7:0] run_present,
    output wire [             7:0] run_residual,
    output wire [             1:0] run_row,
    output wire [ROWS*COUNT_W-1:0] run_row_count,
    output wire [ROWS*LANES*STREAM_W-1:0] run_row_stream,
    output wire [ TERMS*ROW_W-1:0] run_window_row,
    output wire [   14*SLOT_W-1:0] run_window_slot,
    output wire [STREAMS*SCALE_W-1:0] run_scale,
    output wire [             1:0] run_ant,
    output wire                    run_first_ant,
    output wire                    run_last_ant,
    output wire [            23:0] run_noise_floor,
    output wire                    run_bank,
    output wire                    run_cache_bank,
    output wire                    run_pair,
    input  wire                    run_ready,
    input  wire                    symbol_complete,
    input  wire                    cache_flush,
    // weight cache read by the datapath
    input  wire                    cache_rd_en,
    input  wire [             4:0] cache_rd_addr,
    output wire [LANES*2*WEIGHT_W-1:0] cache_rd_data,
    // cluster walk
    output wire                    walk_valid,
    input  wire                    walk_ready,
    output wire                    walk_end,
    output wire [             8:0] walk_cluster,
    output wire                    walk_has_second,
    output wire [             8:0] walk_second,
    // status
    output reg  [            31:0] fitted_count,
    output reg  [            31:0] slot_wait_count,
    output wire                    busy
);

  // --------------------------------------------------------------------------
  // Job state
  // --------------------------------------------------------------------------
  localparam [2:0] JOB_IDLE = 3'd0, JOB_SLOT = 3'd1, JOB_SETUP = 3'd2, JOB_RECORD = 3'd3,
      JOB_RUN = 3'd4, JOB_DONE = 3'd5;

  reg  [ 2:0] job_state_reg;
  reg         record_only_reg;
  reg  [ 1:0] ant_reg;
  reg         first_reg;
  reg         last_reg;
  reg  [ 3:0] lb_reg;
  reg  [ 2:0] la_reg;
  reg  [14*SLOT_W-1:0] window_slot_reg;
  reg  [TERMS*ROW_W-1:0] window_row_reg;
  reg         bank_reg;
  reg  [ 5:0] size_reg;
  reg  [ 1:0] mode_reg;
  reg  [ 1:0] period_reg;
  reg  [ 9:0] num_clusters_reg;
  reg  [23:0] noise_floor_reg;
  reg  [ 1:0] slot_busy_reg;
  reg         next_slot_reg;
  reg         slot_reg;
  reg         cache_bank_reg;
  reg         setup_done;

  wire        oldest_slot = slot_busy_reg[next_slot_reg] ? next_slot_reg : ~next_slot_reg;
  wire [ 3:0] terms = (mode_reg == `MRX_FIT_ML) ? 4'd0 : (lb_reg + {1'b0, la_reg} + 4'd1);

  // --------------------------------------------------------------------------
  // Weight cache banks
  // --------------------------------------------------------------------------
  // Each bank remembers the window it was loaded for. A symbol whose window
  // matches a bank uses it as it is and skips the table reads, and any other
  // symbol loads the bank that the previous symbol is not reading. A table
  // write or a stream list scan drops both keys, also in the cycle that
  // would take a bank as it is.
  localparam integer KEY_W = 2 + 1 + 6 + 3 + 4 + 2 + TERMS * ROW_W;

  reg  [KEY_W-1:0] cache_key_reg  [0:1];
  reg  [      1:0] cache_known_reg;
  reg              setup_flushed_reg;

  reg  [TERMS*ROW_W-1:0] window_rows_used;
  integer                key_term;
  always @(*) begin
    for (key_term = 0; key_term < TERMS; key_term = key_term + 1)
    window_rows_used[key_term*ROW_W+:ROW_W] = (key_term < terms) ?
        window_row_reg[key_term*ROW_W+:ROW_W] : {ROW_W{1'b0}};
  end

  wire [KEY_W-1:0] cache_key = {
    mode_reg, bank_reg, size_reg, la_reg, lb_reg, period_reg, window_rows_used
  };
  wire cache_windowed = (mode_reg != `MRX_FIT_ML);
  wire [1:0] cache_match = {
    cache_known_reg[1] & (cache_key_reg[1] == cache_key),
    cache_known_reg[0] & (cache_key_reg[0] == cache_key)
  };
  wire cache_hit = cache_windowed & (cache_match != 2'b00) & !cache_flush;
  wire cache_use_bank = cache_hit ? cache_match[1] : ~cache_bank_reg;
  wire cache_take = (job_state_reg == JOB_SLOT) & !slot_busy_reg[next_slot_reg];

  always @(posedge clk) begin
    if (!rst_n) begin
      cache_key_reg[0]  <= {KEY_W{1'b0}};
      cache_key_reg[1]  <= {KEY_W{1'b0}};
      cache_known_reg   <= 2'b00;
      setup_flushed_reg <= 1'b0;
    end else begin
      if (cache_take & !cache_hit) begin
        cache_key_reg[cache_use_bank]   <= cache_key;
        cache_known_reg[cache_use_bank] <= 1'b0;
        setup_flushed_reg               <= 1'b0;
      end else if ((job_state_reg == JOB_SETUP) & setup_done & cache_windowed & !setup_flushed_reg) begin
        cache_known_reg[cache_bank_reg] <= 1'b1;
      end
      if (cache_flush) begin
        cache_known_reg   <= 2'b00;
        setup_flushed_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      job_state_reg    <= JOB_IDLE;
      record_only_reg  <= 1'b0;
      ant_reg          <= 2'd0;
      first_reg        <= 1'b0;
      last_reg         <= 1'b0;
      lb_reg           <= 4'd0;
      la_reg           <= 3'd0;
      window_slot_reg  <= {(14 * SLOT_W) {1'b0}};
      window_row_reg   <= {(TERMS * ROW_W) {1'b0}};
      bank_reg         <= 1'b0;
      size_reg         <= 6'd0;
      mode_reg         <= 2'd0;
      period_reg       <= 2'd0;
      num_clusters_reg <= 10'd0;
      noise_floor_reg  <= 24'd0;
      slot_busy_reg    <= 2'b00;
      next_slot_reg    <= 1'b0;
      slot_reg         <= 1'b0;
      cache_bank_reg   <= 1'b0;
      fitted_count     <= 32'd0;
      slot_wait_count  <= 32'd0;
    end else begin
      if (slot_free) slot_busy_reg[oldest_slot] <= 1'b0;
      if (symbol_complete) fitted_count <= fitted_count + 32'd1;
      case (job_state_reg)
        JOB_IDLE: begin
          if (job_valid) begin
            record_only_reg  <= job_record_only;
            ant_reg          <= job_ant;
            first_reg        <= job_first;
            last_reg         <= job_last;
            lb_reg           <= job_lb;
            la_reg           <= job_la;
            window_slot_reg  <= job_window_slot;
            window_row_reg   <= job_window_row;
            bank_reg         <= job_desc[`MRX_DESC_BANK];
            size_reg         <= job_desc[`MRX_DESC_CLUSTER_SIZE];
            mode_reg         <= job_desc[`MRX_DESC_FIT_MODE];
            period_reg       <= job_desc[`MRX_DESC_PERIOD];
            num_clusters_reg <= job_desc[`MRX_DESC_NUM_CLUSTERS];
            noise_floor_reg  <= job_desc[`MRX_DESC_NOISE_FLOOR];
            if (job_record_only) job_state_reg <= JOB_RECORD;
            else if (job_first) job_state_reg <= JOB_SLOT;
            else job_state_reg <= JOB_RUN;
          end
        end
        JOB_SLOT: begin
          if (!slot_busy_reg[next_slot_reg]) begin
            slot_busy_reg[next_slot_reg] <= 1'b1;
            slot_reg                     <= next_slot_reg;
            next_slot_reg                <= ~next_slot_reg;
            job_state_reg                <= JOB_SETUP;
            cache_bank_reg               <= cache_use_bank;
          end else begin
            slot_wait_count <= slot_wait_count + 32'd1;
          end
        end
        JOB_SETUP: if (setup_done) job_state_reg <= JOB_RECORD;
        JOB_RECORD: begin
          if (record_ready) job_state_reg <= record_only_reg ? JOB_DONE : JOB_RUN;
        end
        JOB_RUN:   if (run_ready) job_state_reg <= JOB_DONE;
        default:   job_state_reg <= JOB_IDLE;
      endcase
    end
  end

  assign job_done         = (job_state_reg == JOB_DONE);
  assign slot_reset       = (job_state_reg == JOB_SLOT) & !slot_busy_reg[next_slot_reg];
  assign job_slot         = slot_reg;
  assign slot_reset_index = next_slot_reg;
  assign record_valid     = (job_state_reg == JOB_RECORD);
  assign run_start        = (job_state_reg == JOB_RUN) & run_ready;

  // --------------------------------------------------------------------------
  // Window presence per stream
  // --------------------------------------------------------------------------
  // The stream list is registered in mrx_tfit_pattern, so it is selected
  // with the waiting job's fields while idle and is ready with the job
  wire job_idle = (job_state_reg == JOB_IDLE);
  assign pattern_bank = job_idle ? job_desc[`MRX_DESC_BANK] : bank_reg;
  assign pattern_size = job_idle ? job_desc[`MRX_DESC_CLUSTER_SIZE] : size_reg;

  wire [1:0] row_m = window_row_reg[lb_reg*2+:2];

  // Row of pattern offset k from m, modulo P
  function automatic [1:0] row_offset(input [1:0] row, input [1:0] offset, input [1:0] period_m1);
    reg [2:0] sum;
    begin
      sum = {1'b0, row} + {1'b0, offset};
      case (period_m1)
        2'd0: row_offset = 2'd0;
        2'd1: row_offset = {1'b0, sum[0]};
        2'd2: begin
          case (sum)
            3'd1, 3'd4: row_offset = 2'd1;
            3'd2, 3'd5: row_offset = 2'd2;
            default: row_offset = 2'd0;
          endcase
        end
        default: row_offset = sum[1:0];
      endcase
    end
  endfunction

  reg [13:0] presence   [0:7];
  reg [ 3:0] pilot_count[0:7];
  reg [ 3:0] rot        [0:7];
  reg [ 3:0] before_term[0:7];
  reg [ 3:0] after_term [0:7];
  reg [ 7:0] has_before;
  reg [ 7:0] has_after;
  integer stream, term, offset;

  always @(*) begin
    for (stream = 0; stream < 8; stream = stream + 1) begin
      presence[stream]    = 14'd0;
      pilot_count[stream] = 4'd0;
      before_term[stream] = 4'd0;
      after_term[stream]  = 4'd0;
      has_before[stream]  = 1'b0;
      has_after[stream]   = 1'b0;
      for (term = 0; term < 14; term = term + 1) begin
        if ((term < terms) && (stream < stream_count) &&
            stream_rows[{stream[2:0], window_row_reg[term*2+:2]}]) begin
          presence[stream][term] = 1'b1;
          pilot_count[stream]    = pilot_count[stream] + 4'd1;
          if (term <= lb_reg) begin
            before_term[stream] = term[3:0];
            has_before[stream]  = 1'b1;
          end
        end
      end
      for (term = 13; term >= 0; term = term - 1) begin
        if (presence[stream][term] && (term > lb_reg)) begin
          after_term[stream] = term[3:0];
          has_after[stream]  = 1'b1;
        end
      end
      for (offset = 0; offset < 4; offset = offset + 1) begin
        rot[stream][offset] = stream_rows[{
          stream[2:0], row_offset(row_m, offset[1:0], period_reg)
        }];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Setup sequencer
  // --------------------------------------------------------------------------
  localparam [2:0] SETUP_BASE = 3'd0, SETUP_CLASS = 3'd1, SETUP_SCALE = 3'd2,
      SETUP_WEIGHT = 3'd3, SETUP_FACTOR = 3'd4, SETUP_LINEAR = 3'd5, SETUP_END = 3'd6;

  reg [2:0] setup_phase_reg;
  reg [5:0] issue_count_reg;
  reg [5:0] return_count_reg;
  reg [2:0] return_valid_reg;
  reg [5:0] return_tag_reg[0:2];
  reg [7:0] base_reg;
  reg [7:0] shape_reg[0:7];
  reg [SCALE_W-1:0] scale_reg[0:2*STREAMS-1];
  reg [19:0] factor_reg[0:7];
  // Weight pairs of the first three lanes, written with the fourth
  reg [(LANES-1)*2*WEIGHT_W-1:0] hold_reg;
  reg [7:0] present_reg;
  reg [7:0] residual_reg;
  wire in_setup = (job_state_reg == JOB_SETUP);
  wire mode_fit = (mode_reg == `MRX_FIT_TIME);
  wire mode_linear = (mode_reg == `MRX_FIT_LINEAR);

  // Phase sizes
  wire [5:0] class_total = {2'd0, stream_count};
  wire [5:0] weight_total = {terms, 2'b00};
  wire [5:0] phase_total = (setup_phase_reg == SETUP_BASE) ? 6'd1 :
      (setup_phase_reg == SETUP_WEIGHT) ? weight_total : class_total;
  wire       phase_reads = (setup_phase_reg == SETUP_BASE) | (setup_phase_reg == SETUP_CLASS) |
      (setup_phase_reg == SETUP_SCALE) | (setup_phase_reg == SETUP_WEIGHT);
  wire want_issue = in_setup & phase_reads & (issue_count_reg < phase_total);

  // Term and lane of a weight read
  wire [3:0] issue_term = issue_count_reg[5:2];
  wire [1:0] issue_lane = issue_count_reg[1:0];
  wire [1:0] issue_row = window_row_reg[issue_term*2+:2];
  wire [2:0] issue_stream = row_stream[issue_row*12+issue_lane*3+:3];

  always @(*) begin
    weight_rd_en   = 1'b0;
    weight_rd_addr = {bank_reg, shape_reg[issue_stream], issue_term};
    shape_rd_en    = 1'b0;
    shape_rd_addr  = {bank_reg, 1'b0, la_reg, lb_reg};
    scale_rd_en    = 1'b0;
    scale_rd_addr  = {bank_reg, shape_reg[issue_count_reg[2:0]]};
    if (want_issue) begin
      case (setup_phase_reg)
        SETUP_BASE: shape_rd_en = 1'b1;
        SETUP_CLASS: begin
          shape_rd_en = 1'b1;
          shape_rd_addr = {
            bank_reg, 3'b100, stream_layer1[issue_count_reg[2:0]], rot[issue_count_reg[2:0]]
          };
        end
        SETUP_SCALE: scale_rd_en = 1'b1;
        default: weight_rd_en = 1'b1;
      endcase
    end
  end

  wire granted = (setup_phase_reg == SETUP_SCALE) ? scale_rd_grant :
      (setup_phase_reg == SETUP_WEIGHT) ? weight_rd_grant : shape_rd_grant;
  wire issue = want_issue & granted;
  wire phase_drained = (issue_count_reg == phase_total) & (return_count_reg == phase_total);

  // Linear weights of one term
  wire [3:0] linear_term = issue_count_reg[3:0];
  wire [1:0] linear_row = window_row_reg[linear_term*2+:2];
  reg [LANES*2*WEIGHT_W-1:0] linear_word;
  integer lane;
  reg [2:0] lane_stream;
  always @(*) begin
    linear_word = {(LANES * 2 * WEIGHT_W) {1'b0}};
    for (lane = 0; lane < 4; lane = lane + 1) begin
      lane_stream = row_stream[linear_row*12+lane*3+:3];
      if (lane < row_count[linear_row*3+:3]) begin
        if (has_before[lane_stream] && (before_term[lane_stream] == linear_term))
          linear_word[lane*48+24+:24] = has_after[lane_stream] ?
              24'd262144 - {4'd0, factor_reg[lane_stream]} : 24'd262144;
        else if (has_after[lane_stream] && (after_term[lane_stream] == linear_term))
          linear_word[lane*48+24+:24] = has_before[lane_stream] ?
              {4'd0, factor_reg[lane_stream]} : 24'd262144;
      end
    end
  end

  // Interpolation factor of one stream, its pilot spacing registered before the reciprocal lookup
  wire [2:0] factor_stream = issue_count_reg[2:0];
  reg        factor_valid_reg;
  reg  [2:0] factor_slot_reg;
  reg  [3:0] factor_gap_reg;
  reg  [3:0] factor_distance_reg;

  always @(posedge clk) begin
    if (!rst_n) factor_valid_reg <= 1'b0;
    else factor_valid_reg <= in_setup & (setup_phase_reg == SETUP_FACTOR) & !issue_count_reg[3];
    factor_slot_reg     <= factor_stream;
    factor_gap_reg      <= after_term[factor_stream] - before_term[factor_stream];
    factor_distance_reg <= lb_reg - before_term[factor_stream];
  end

  wire [19:0] factor_product = recip_spacing * {16'd0, factor_distance_reg};
  assign recip_spacing_index = {2'd0, factor_gap_reg};
  assign recip_spacing_bank  = bank_reg;

  // Returned data
  wire [5:0] return_tag = return_tag_reg[2];
  wire [1:0] return_lane = return_tag[1:0];
  wire [3:0] return_term = return_tag[5:2];
  wire [1:0] return_row = window_row_reg[return_term*2+:2];
  wire return_lane_used = {1'b0, return_lane} < row_count[return_row*3+:3];

  wire cache_write = in_setup & (((setup_phase_reg == SETUP_WEIGHT) & return_valid_reg[2] &
      (return_lane == 2'd3)) | ((setup_phase_reg == SETUP_LINEAR) & (issue_count_reg < {2'd0, terms})));
  wire [3:0] cache_write_addr = (setup_phase_reg == SETUP_LINEAR) ? linear_term : return_term;
  wire [LANES*2*WEIGHT_W-1:0] weight_word = {return_lane_used ? {weight_b, weight_a} : 48'd0, hold_reg};
  wire [LANES*2*WEIGHT_W-1:0] cache_write_data = (setup_phase_reg == SETUP_LINEAR) ? linear_word : weight_word;

  integer index;
  always @(posedge clk) begin
    if (!rst_n) begin
      setup_phase_reg  <= SETUP_BASE;
      issue_count_reg  <= 6'd0;
      return_count_reg <= 6'd0;
      return_valid_reg <= 3'b000;
      base_reg         <= 8'd0;
      present_reg      <= 8'd0;
      residual_reg     <= 8'd0;
      setup_done       <= 1'b0;
      for (index = 0; index < 8; index = index + 1) begin
        shape_reg[index]  <= 8'd0;
        factor_reg[index] <= 20'd0;
      end
      for (index = 0; index < 2 * STREAMS; index = index + 1) scale_reg[index] <= 18'd0;
      return_tag_reg[0] <= 6'd0;
      return_tag_reg[1] <= 6'd0;
      return_tag_reg[2] <= 6'd0;
      hold_reg <= {((LANES - 1) * 2 * WEIGHT_W) {1'b0}};
    end else begin
      return_valid_reg  <= {return_valid_reg[1:0], issue};
      return_tag_reg[0] <= issue_count_reg;
      return_tag_reg[1] <= return_tag_reg[0];
      return_tag_reg[2] <= return_tag_reg[1];
      setup_done        <= 1'b0;
      if (!in_setup) begin
        setup_phase_reg  <= cache_hit ? SETUP_END : mode_fit ? SETUP_BASE :
            mode_linear ? SETUP_FACTOR : SETUP_END;
        issue_count_reg  <= 6'd0;
        return_count_reg <= 6'd0;
      end else begin
        if (issue) issue_count_reg <= issue_count_reg + 6'd1;
        if (return_valid_reg[2]) begin
          return_count_reg <= return_count_reg + 6'd1;
          case (setup_phase_reg)
            SETUP_BASE:  base_reg <= shape_data;
            SETUP_CLASS: shape_reg[return_tag[2:0]] <= base_reg + shape_data;
            SETUP_SCALE: scale_reg[{cache_bank_reg, return_tag[2:0]}] <= scale_data;
            default: begin
              if (return_lane != 2'd3)
                hold_reg[return_lane*48+:48] <= return_lane_used ? {weight_b, weight_a} : 48'd0;
            end
          endcase
        end
        case (setup_phase_reg)
          SETUP_FACTOR: begin
            issue_count_reg <= issue_count_reg + 6'd1;
            if (issue_count_reg == 6'd8) begin
              setup_phase_reg <= SETUP_LINEAR;
              issue_count_reg <= 6'd0;
            end
          end
          SETUP_LINEAR: begin
            issue_count_reg <= issue_count_reg + 6'd1;
            if (issue_count_reg >= {2'd0, terms}) setup_phase_reg <= SETUP_END;
          end
          SETUP_END: begin
            if (!setup_done) setup_done <= 1'b1;
          end
          default: begin
            if (phase_drained) begin
              issue_count_reg <= 6'd0;
              return_count_reg <= 6'd0;
              setup_phase_reg  <= (setup_phase_reg == SETUP_WEIGHT) ? SETUP_END :
                  setup_phase_reg + 3'd1;
            end
          end
        endcase
        if (factor_valid_reg) factor_reg[factor_slot_reg] <= factor_product[19:0];
        for (index = 0; index < 8; index = index + 1) begin
          present_reg[index]  <= pilot_count[index] != 4'd0;
          residual_reg[index] <= mode_fit & (pilot_count[index] >= 4'd3);
        end
      end
    end
  end

  // Two banks, so the next symbol's weights load while this one is read
  mrx_ram_1r1w #(
      .DATA_W(192),
      .DEPTH (32),
      .ADDR_W(5)
  ) u_cache (
      .clk      (clk),
      .wr_enable(cache_write),
      .wr_addr  ({cache_bank_reg, cache_write_addr}),
      .wr_data  (cache_write_data),
      .rd_enable(cache_rd_en),
      .rd_addr  (cache_rd_addr),
      .rd_data  (cache_rd_data)
  );

  // --------------------------------------------------------------------------
  // Record
  // --------------------------------------------------------------------------
  wire record_marker = record_only_reg;
  wire record_erase = !record_only_reg & (mode_reg == `MRX_FIT_ML);
  assign record_info = {
    stream_layer1,
    record_erase ? 8'd0 : present_reg,
    stream_count,
    row_m,
    slot_reg,
    record_erase,
    record_marker
  };

  // --------------------------------------------------------------------------
  // Cluster walk
  // --------------------------------------------------------------------------
  localparam [1:0] WALK_IDLE = 2'd0, WALK_SCAN = 2'd1, WALK_END = 2'd2;

  reg [1:0] walk_state_reg;
  reg [9:0] walk_index_reg;
  reg [9:0] walk_clusters_reg;
  reg walk_bank_reg;
  reg walk_pair_reg;
  reg walk_held_reg;
  reg [8:0] walk_held_cluster_reg;

  // Pair mode: rows of at most two pilots and at most four streams, so one
  // history read of four consecutive pilots holds two clusters.
  wire      pair_mode = (stream_count != 4'd0) && (stream_count <= 4'd4) &&
      (row_count[2:0] <= 3'd2) && (row_count[5:3] <= 3'd2) && (row_count[8:6] <= 3'd2) &&
      (row_count[11:9] <= 3'd2);

  // A job's walk starts once its bank is held, so the walk of a first antenna
  // runs under the setup. The walk queue keeps it behind the previous job's
  // end entry, which the reader takes before the next run_start.
  reg walk_started_reg;
  wire walk_go = !walk_started_reg & !record_only_reg &
      ((job_state_reg == JOB_SETUP) | (job_state_reg == JOB_RECORD) | (job_state_reg == JOB_RUN));

  always @(posedge clk) begin
    if (!rst_n) walk_started_reg <= 1'b0;
    else if ((job_state_reg == JOB_IDLE) & job_valid) walk_started_reg <= 1'b0;
    else if (walk_go & (walk_state_reg == WALK_IDLE)) walk_started_reg <= 1'b1;
  end

  // The walk looks at eight allocation flags per cycle and takes the lowest
  // allocated cluster at or past its index, so an empty group costs one cycle
  wire [6:0] walk_group = walk_index_reg[9:3];
  wire [9:0] walk_final = walk_clusters_reg - 10'd1;
  wire [7:0] walk_from = 8'hff << walk_index_reg[2:0];
  wire [7:0] walk_upto = (walk_group < walk_final[9:3]) ? 8'hff :
      (walk_group == walk_final[9:3]) ? (8'hff >> (3'd7 - walk_final[2:0])) : 8'h00;
  wire [7:0] walk_flags = alloc_flags & walk_from & walk_upto;

  reg  [2:0] walk_first;
  integer    flag;
  always @(*) begin
    walk_first = 3'd0;
    for (flag = 7; flag >= 0; flag = flag - 1) if (walk_flags[flag]) walk_first = flag[2:0];
  end

  wire       walk_hit = walk_flags != 8'h00;
  wire [9:0] walk_found = {walk_group, walk_first};
  wire       walk_group_last = (walk_group == walk_final[9:3]);

  // In pair mode the walk holds one allocated cluster until it finds the next
  wire       walk_take = (walk_state_reg == WALK_SCAN) & walk_hit;
  wire       walk_hold = walk_take & walk_pair_reg & !walk_held_reg;
  wire       walk_push = (walk_take & !walk_hold) | (walk_state_reg == WALK_END);

  always @(posedge clk) begin
    if (!rst_n) begin
      walk_state_reg        <= WALK_IDLE;
      walk_index_reg        <= 10'd0;
      walk_clusters_reg     <= 10'd0;
      walk_bank_reg         <= 1'b0;
      walk_pair_reg         <= 1'b0;
      walk_held_reg         <= 1'b0;
      walk_held_cluster_reg <= 9'd0;
    end else begin
      if (walk_hold) begin
        walk_held_reg         <= 1'b1;
        walk_held_cluster_reg <= walk_found[8:0];
      end else if (walk_push & walk_ready) begin
        walk_held_reg <= 1'b0;
      end
      case (walk_state_reg)
        WALK_IDLE: begin
          walk_index_reg <= 10'd0;
          if (walk_go) begin
            walk_state_reg    <= (num_clusters_reg == 10'd0) ? WALK_END : WALK_SCAN;
            walk_clusters_reg <= num_clusters_reg;
            walk_bank_reg     <= bank_reg;
            walk_pair_reg     <= pair_mode;
          end
        end
        WALK_SCAN: begin
          if (!walk_hit) begin
            walk_index_reg <= {walk_group + 7'd1, 3'd0};
            if (walk_group_last) walk_state_reg <= WALK_END;
          end else if (walk_ready | walk_hold) begin
            walk_index_reg <= walk_found + 10'd1;
            if (walk_found == walk_final) walk_state_reg <= WALK_END;
          end
        end
        WALK_END: if (walk_ready & !walk_held_reg) walk_state_reg <= WALK_IDLE;
        default:  walk_state_reg <= WALK_IDLE;
      endcase
    end
  end

  assign alloc_bank      = walk_bank_reg;
  assign alloc_group     = walk_group[FFT_LOG2_MAX-7:0];
  assign walk_valid      = walk_push;
  assign walk_end        = (walk_state_reg == WALK_END) & !walk_held_reg;
  assign walk_cluster    = walk_held_reg ? walk_held_cluster_reg : walk_found[8:0];
  assign walk_has_second = walk_held_reg & (walk_state_reg == WALK_SCAN);
  assign walk_second     = walk_found[8:0];

  // --------------------------------------------------------------------------
  // Run parameters
  // --------------------------------------------------------------------------
  genvar g;
  generate
    for (g = 0; g < 8; g = g + 1) begin : g_run
      assign run_scale[g*SCALE_W+:SCALE_W] = scale_reg[{cache_bank_reg, g[2:0]}];
    end
  endgenerate

  assign run_mode_fit    = mode_fit;
  assign run_lb          = lb_reg;
  assign run_terms       = terms;
  assign run_streams     = stream_count;
  assign run_present     = (mode_reg == `MRX_FIT_ML) ? 8'd0 : present_reg;
  assign run_residual    = residual_reg;
  assign run_row         = row_m;
  assign run_row_count   = row_count;
  assign run_row_stream  = row_stream;
  assign run_window_row  = window_row_reg;
  assign run_ant         = ant_reg;
  assign run_first_ant   = first_reg;
  assign run_last_ant    = last_reg;
  assign run_noise_floor = noise_floor_reg;
  assign run_bank        = bank_reg;
  assign run_cache_bank  = cache_bank_reg;
  assign run_pair        = pair_mode;

  assign run_window_slot = window_slot_reg;

  assign busy            = (job_state_reg != JOB_IDLE) | (walk_state_reg != WALK_IDLE) | job_valid;

  /* verilator lint_off UNUSEDSIGNAL */
  // Only the fit fields of the descriptor are used here
  wire unused_desc = ^{job_desc[175:167], job_desc[142:107], job_desc[94:83], job_desc[76:58],
                       job_desc[55:17], job_desc[15:0]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
