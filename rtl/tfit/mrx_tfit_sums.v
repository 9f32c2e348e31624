// ============================================================================
// mrx_tfit_sums.v : per-stream window sums of the line fit
// ============================================================================

module mrx_tfit_sums #(
    parameter integer LANES     = 4,
    parameter integer STREAMS   = 8,
    parameter integer PILOT_W   = 32,
    parameter integer WEIGHT_W  = 24,
    parameter integer PRODUCT_W = 40,
    parameter integer SQUARE_W  = 35,
    parameter integer TIME_W    = 22,
    parameter integer CENTER_W  = 17,
    parameter integer ACC_W     = 44,
    parameter integer WSUM_W    = 28,
    parameter integer SQ_W      = 37,
    parameter integer TP_W      = 26,
    parameter integer P_W       = 21
) (
    input  wire                       clk,
    // term of the sums stage
    input  wire                       term_first,
    input  wire                       term_slot,
    input  wire                       term_valid,
    input  wire [                3:0] term,
    input  wire                       snapshot,
    input  wire [                3:0] job_lb,
    // lane terms
    input  wire [          LANES-1:0] lane_valid,
    input  wire [        LANES*3-1:0] lane_stream,
    input  wire [LANES*PRODUCT_W-1:0] lane_prod_a_i,
    input  wire [LANES*PRODUCT_W-1:0] lane_prod_a_q,
    input  wire [LANES*PRODUCT_W-1:0] lane_prod_b_i,
    input  wire [LANES*PRODUCT_W-1:0] lane_prod_b_q,
    input  wire [ LANES*WEIGHT_W-1:0] lane_wa,
    input  wire [ LANES*WEIGHT_W-1:0] lane_wb,
    input  wire [ LANES*SQUARE_W-1:0] lane_square,
    input  wire [   LANES*TIME_W-1:0] lane_time_i,
    input  wire [   LANES*TIME_W-1:0] lane_time_q,
    input  wire [ LANES*CENTER_W-1:0] lane_center_i,
    input  wire [ LANES*CENTER_W-1:0] lane_center_q,
    input  wire [  LANES*PILOT_W-1:0] lane_reference,
    input  wire [  LANES*PILOT_W-1:0] lane_pilot,
    // snapshot of one stream for the finisher
    input  wire [                2:0] finish_stream,
    output wire [          ACC_W-1:0] finish_a_i,
    output wire [          ACC_W-1:0] finish_a_q,
    output wire [          ACC_W-1:0] finish_b_i,
    output wire [          ACC_W-1:0] finish_b_q,
    output wire [         WSUM_W-1:0] finish_wa,
    output wire [         WSUM_W-1:0] finish_wb,
    output wire [           SQ_W-1:0] finish_sq,
    output wire [           TP_W-1:0] finish_tp_i,
    output wire [           TP_W-1:0] finish_tp_q,
    output wire [            P_W-1:0] finish_p_i,
    output wire [            P_W-1:0] finish_p_q,
    output wire [        PILOT_W-1:0] finish_reference,
    output wire [  LANES*PILOT_W-1:0] snap_raw
);

  // --------------------------------------------------------------------------
  // Stream of every lane
  // --------------------------------------------------------------------------
  reg [STREAMS-1:0] stream_hit;
  integer lane;

  always @(*) begin
    stream_hit = {STREAMS{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1)
    if (lane_valid[lane]) stream_hit[lane_stream[lane*3+:3]] = 1'b1;
  end

  // --------------------------------------------------------------------------
  // Terms sorted to their streams, one stage ahead of the sums
  // --------------------------------------------------------------------------
  // Sorting and adding in one stage missed the clock, so the sorted terms are
  // registered and the accumulators see only an add.
  reg     [  ACC_W-1:0] add_a_i_reg      [0:STREAMS-1];
  reg     [  ACC_W-1:0] add_a_q_reg      [0:STREAMS-1];
  reg     [  ACC_W-1:0] add_b_i_reg      [0:STREAMS-1];
  reg     [  ACC_W-1:0] add_b_q_reg      [0:STREAMS-1];
  reg     [ WSUM_W-1:0] add_wa_reg       [0:STREAMS-1];
  reg     [ WSUM_W-1:0] add_wb_reg       [0:STREAMS-1];
  reg     [   SQ_W-1:0] add_sq_reg       [0:STREAMS-1];
  reg     [   TP_W-1:0] add_tp_i_reg     [0:STREAMS-1];
  reg     [   TP_W-1:0] add_tp_q_reg     [0:STREAMS-1];
  reg     [    P_W-1:0] add_p_i_reg      [0:STREAMS-1];
  reg     [    P_W-1:0] add_p_q_reg      [0:STREAMS-1];
  reg     [PILOT_W-1:0] add_reference_reg[0:STREAMS-1];
  reg     [STREAMS-1:0] add_hit_reg;
  reg     [PILOT_W-1:0] pilot_reg        [  0:LANES-1];
  integer               sort_stream;
  integer               sort_lane;

  always @(posedge clk) begin
    add_hit_reg <= stream_hit;
    for (sort_stream = 0; sort_stream < STREAMS; sort_stream = sort_stream + 1) begin
      add_a_i_reg[sort_stream]       <= {ACC_W{1'b0}};
      add_a_q_reg[sort_stream]       <= {ACC_W{1'b0}};
      add_b_i_reg[sort_stream]       <= {ACC_W{1'b0}};
      add_b_q_reg[sort_stream]       <= {ACC_W{1'b0}};
      add_wa_reg[sort_stream]        <= {WSUM_W{1'b0}};
      add_wb_reg[sort_stream]        <= {WSUM_W{1'b0}};
      add_sq_reg[sort_stream]        <= {SQ_W{1'b0}};
      add_tp_i_reg[sort_stream]      <= {TP_W{1'b0}};
      add_tp_q_reg[sort_stream]      <= {TP_W{1'b0}};
      add_p_i_reg[sort_stream]       <= {P_W{1'b0}};
      add_p_q_reg[sort_stream]       <= {P_W{1'b0}};
      add_reference_reg[sort_stream] <= {PILOT_W{1'b0}};
      for (sort_lane = 0; sort_lane < LANES; sort_lane = sort_lane + 1) begin
        if (lane_valid[sort_lane] && (lane_stream[sort_lane*3+:3] == sort_stream[2:0])) begin
          add_a_i_reg[sort_stream] <= {
            {(ACC_W - PRODUCT_W) {lane_prod_a_i[sort_lane*PRODUCT_W+PRODUCT_W-1]}},
            lane_prod_a_i[sort_lane*PRODUCT_W+:PRODUCT_W]
          };
          add_a_q_reg[sort_stream] <= {
            {(ACC_W - PRODUCT_W) {lane_prod_a_q[sort_lane*PRODUCT_W+PRODUCT_W-1]}},
            lane_prod_a_q[sort_lane*PRODUCT_W+:PRODUCT_W]
          };
          add_b_i_reg[sort_stream] <= {
            {(ACC_W - PRODUCT_W) {lane_prod_b_i[sort_lane*PRODUCT_W+PRODUCT_W-1]}},
            lane_prod_b_i[sort_lane*PRODUCT_W+:PRODUCT_W]
          };
          add_b_q_reg[sort_stream] <= {
            {(ACC_W - PRODUCT_W) {lane_prod_b_q[sort_lane*PRODUCT_W+PRODUCT_W-1]}},
            lane_prod_b_q[sort_lane*PRODUCT_W+:PRODUCT_W]
          };
          add_wa_reg[sort_stream] <= {
            {(WSUM_W - WEIGHT_W) {lane_wa[sort_lane*WEIGHT_W+WEIGHT_W-1]}},
            lane_wa[sort_lane*WEIGHT_W+:WEIGHT_W]
          };
          add_wb_reg[sort_stream] <= {
            {(WSUM_W - WEIGHT_W) {lane_wb[sort_lane*WEIGHT_W+WEIGHT_W-1]}},
            lane_wb[sort_lane*WEIGHT_W+:WEIGHT_W]
          };
          add_sq_reg[sort_stream] <= {
            {(SQ_W - SQUARE_W) {1'b0}}, lane_square[sort_lane*SQUARE_W+:SQUARE_W]
          };
          add_tp_i_reg[sort_stream] <= {
            {(TP_W - TIME_W) {lane_time_i[sort_lane*TIME_W+TIME_W-1]}},
            lane_time_i[sort_lane*TIME_W+:TIME_W]
          };
          add_tp_q_reg[sort_stream] <= {
            {(TP_W - TIME_W) {lane_time_q[sort_lane*TIME_W+TIME_W-1]}},
            lane_time_q[sort_lane*TIME_W+:TIME_W]
          };
          add_p_i_reg[sort_stream] <= {
            {(P_W - CENTER_W) {lane_center_i[sort_lane*CENTER_W+CENTER_W-1]}},
            lane_center_i[sort_lane*CENTER_W+:CENTER_W]
          };
          add_p_q_reg[sort_stream] <= {
            {(P_W - CENTER_W) {lane_center_q[sort_lane*CENTER_W+CENTER_W-1]}},
            lane_center_q[sort_lane*CENTER_W+:CENTER_W]
          };
          add_reference_reg[sort_stream] <= lane_reference[sort_lane*PILOT_W+:PILOT_W];
        end
      end
    end
    for (sort_lane = 0; sort_lane < LANES; sort_lane = sort_lane + 1)
    pilot_reg[sort_lane] <= lane_pilot[sort_lane*PILOT_W+:PILOT_W];
  end

  // --------------------------------------------------------------------------
  // Stream sums
  // --------------------------------------------------------------------------
  reg     [  ACC_W-1:0] sum_a_i_reg       [0:STREAMS-1];
  reg     [  ACC_W-1:0] sum_a_q_reg       [0:STREAMS-1];
  reg     [  ACC_W-1:0] sum_b_i_reg       [0:STREAMS-1];
  reg     [  ACC_W-1:0] sum_b_q_reg       [0:STREAMS-1];
  reg     [ WSUM_W-1:0] sum_wa_reg        [0:STREAMS-1];
  reg     [ WSUM_W-1:0] sum_wb_reg        [0:STREAMS-1];
  reg     [   SQ_W-1:0] sum_sq_reg        [0:STREAMS-1];
  reg     [   TP_W-1:0] sum_tp_i_reg      [0:STREAMS-1];
  reg     [   TP_W-1:0] sum_tp_q_reg      [0:STREAMS-1];
  reg     [    P_W-1:0] sum_p_i_reg       [0:STREAMS-1];
  reg     [    P_W-1:0] sum_p_q_reg       [0:STREAMS-1];
  reg     [PILOT_W-1:0] sum_reference_reg [0:STREAMS-1];

  reg     [  ACC_W-1:0] snap_a_i_reg      [0:STREAMS-1];
  reg     [  ACC_W-1:0] snap_a_q_reg      [0:STREAMS-1];
  reg     [  ACC_W-1:0] snap_b_i_reg      [0:STREAMS-1];
  reg     [  ACC_W-1:0] snap_b_q_reg      [0:STREAMS-1];
  reg     [ WSUM_W-1:0] snap_wa_reg       [0:STREAMS-1];
  reg     [ WSUM_W-1:0] snap_wb_reg       [0:STREAMS-1];
  reg     [   SQ_W-1:0] snap_sq_reg       [0:STREAMS-1];
  reg     [   TP_W-1:0] snap_tp_i_reg     [0:STREAMS-1];
  reg     [   TP_W-1:0] snap_tp_q_reg     [0:STREAMS-1];
  reg     [    P_W-1:0] snap_p_i_reg      [0:STREAMS-1];
  reg     [    P_W-1:0] snap_p_q_reg      [0:STREAMS-1];
  reg     [PILOT_W-1:0] snap_reference_reg[0:STREAMS-1];

  reg     [  ACC_W-1:0] next_a_i          [0:STREAMS-1];
  reg     [  ACC_W-1:0] next_a_q          [0:STREAMS-1];
  reg     [  ACC_W-1:0] next_b_i          [0:STREAMS-1];
  reg     [  ACC_W-1:0] next_b_q          [0:STREAMS-1];
  reg     [ WSUM_W-1:0] next_wa           [0:STREAMS-1];
  reg     [ WSUM_W-1:0] next_wb           [0:STREAMS-1];
  reg     [   SQ_W-1:0] next_sq           [0:STREAMS-1];
  reg     [   TP_W-1:0] next_tp_i         [0:STREAMS-1];
  reg     [   TP_W-1:0] next_tp_q         [0:STREAMS-1];
  reg     [    P_W-1:0] next_p_i          [0:STREAMS-1];
  reg     [    P_W-1:0] next_p_q          [0:STREAMS-1];
  reg     [PILOT_W-1:0] next_reference    [0:STREAMS-1];
  integer               stream;

  // The wide sums add their low 32 bits in one stage and carry into the high
  // part one term later. A stored sum is its high and low parts plus the
  // carry still pending, and the snapshot keeps that carry for the output.
  localparam integer LOW_W = 32;

  reg [STREAMS-1:0] carry_a_i_reg;
  reg [STREAMS-1:0] carry_a_q_reg;
  reg [STREAMS-1:0] carry_b_i_reg;
  reg [STREAMS-1:0] carry_b_q_reg;
  reg [STREAMS-1:0] carry_sq_reg;
  reg [STREAMS-1:0] snap_carry_a_i_reg;
  reg [STREAMS-1:0] snap_carry_a_q_reg;
  reg [STREAMS-1:0] snap_carry_b_i_reg;
  reg [STREAMS-1:0] snap_carry_b_q_reg;
  reg [STREAMS-1:0] snap_carry_sq_reg;
  reg [STREAMS-1:0] next_carry_a_i;
  reg [STREAMS-1:0] next_carry_a_q;
  reg [STREAMS-1:0] next_carry_b_i;
  reg [STREAMS-1:0] next_carry_b_q;
  reg [STREAMS-1:0] next_carry_sq;

  // {carry out, high, low} of one accumulation step
  function automatic [ACC_W:0] acc_step(input first, input [ACC_W-1:0] sum, input carry,
                                        input [ACC_W-1:0] add);
    reg [LOW_W:0] low;
    reg [ACC_W-LOW_W-1:0] high;
    begin
      low = {1'b0, first ? {LOW_W{1'b0}} : sum[LOW_W-1:0]} + {1'b0, add[LOW_W-1:0]};
      high = (first ? {(ACC_W - LOW_W) {1'b0}} :
          sum[ACC_W-1:LOW_W] + {{(ACC_W - LOW_W - 1) {1'b0}}, carry}) + add[ACC_W-1:LOW_W];
      acc_step = {low[LOW_W], high, low[LOW_W-1:0]};
    end
  endfunction

  function automatic [SQ_W:0] sq_step(input first, input [SQ_W-1:0] sum, input carry,
                                      input [SQ_W-1:0] add);
    reg [LOW_W:0] low;
    reg [SQ_W-LOW_W-1:0] high;
    begin
      low = {1'b0, first ? {LOW_W{1'b0}} : sum[LOW_W-1:0]} + {1'b0, add[LOW_W-1:0]};
      high = (first ? {(SQ_W - LOW_W) {1'b0}} :
          sum[SQ_W-1:LOW_W] + {{(SQ_W - LOW_W - 1) {1'b0}}, carry}) + add[SQ_W-1:LOW_W];
      sq_step = {low[LOW_W], high, low[LOW_W-1:0]};
    end
  endfunction

  // The first term of a cluster starts every sum from zero
  always @(*) begin
    for (stream = 0; stream < STREAMS; stream = stream + 1) begin
      {next_carry_a_i[stream], next_a_i[stream]} =
          acc_step(term_first, sum_a_i_reg[stream], carry_a_i_reg[stream], add_a_i_reg[stream]);
      {next_carry_a_q[stream], next_a_q[stream]} =
          acc_step(term_first, sum_a_q_reg[stream], carry_a_q_reg[stream], add_a_q_reg[stream]);
      {next_carry_b_i[stream], next_b_i[stream]} =
          acc_step(term_first, sum_b_i_reg[stream], carry_b_i_reg[stream], add_b_i_reg[stream]);
      {next_carry_b_q[stream], next_b_q[stream]} =
          acc_step(term_first, sum_b_q_reg[stream], carry_b_q_reg[stream], add_b_q_reg[stream]);
      next_wa[stream] = (term_first ? {WSUM_W{1'b0}} : sum_wa_reg[stream]) + add_wa_reg[stream];
      next_wb[stream] = (term_first ? {WSUM_W{1'b0}} : sum_wb_reg[stream]) + add_wb_reg[stream];
      {next_carry_sq[stream], next_sq[stream]} =
          sq_step(term_first, sum_sq_reg[stream], carry_sq_reg[stream], add_sq_reg[stream]);
      next_tp_i[stream] = (term_first ? {TP_W{1'b0}} : sum_tp_i_reg[stream]) + add_tp_i_reg[stream];
      next_tp_q[stream] = (term_first ? {TP_W{1'b0}} : sum_tp_q_reg[stream]) + add_tp_q_reg[stream];
      next_p_i[stream] = (term_first ? {P_W{1'b0}} : sum_p_i_reg[stream]) + add_p_i_reg[stream];
      next_p_q[stream] = (term_first ? {P_W{1'b0}} : sum_p_q_reg[stream]) + add_p_q_reg[stream];
      next_reference[stream] = add_hit_reg[stream] ? add_reference_reg[stream] :
          (term_first ? {PILOT_W{1'b0}} : sum_reference_reg[stream]);
    end
  end

  always @(posedge clk) begin
    for (stream = 0; stream < STREAMS; stream = stream + 1) begin
      if (term_slot) begin
        carry_a_i_reg[stream]     <= next_carry_a_i[stream];
        carry_a_q_reg[stream]     <= next_carry_a_q[stream];
        carry_b_i_reg[stream]     <= next_carry_b_i[stream];
        carry_b_q_reg[stream]     <= next_carry_b_q[stream];
        carry_sq_reg[stream]      <= next_carry_sq[stream];
        sum_a_i_reg[stream]       <= next_a_i[stream];
        sum_a_q_reg[stream]       <= next_a_q[stream];
        sum_b_i_reg[stream]       <= next_b_i[stream];
        sum_b_q_reg[stream]       <= next_b_q[stream];
        sum_wa_reg[stream]        <= next_wa[stream];
        sum_wb_reg[stream]        <= next_wb[stream];
        sum_sq_reg[stream]        <= next_sq[stream];
        sum_tp_i_reg[stream]      <= next_tp_i[stream];
        sum_tp_q_reg[stream]      <= next_tp_q[stream];
        sum_p_i_reg[stream]       <= next_p_i[stream];
        sum_p_q_reg[stream]       <= next_p_q[stream];
        sum_reference_reg[stream] <= next_reference[stream];
      end
      if (snapshot) begin
        snap_carry_a_i_reg[stream] <= next_carry_a_i[stream];
        snap_carry_a_q_reg[stream] <= next_carry_a_q[stream];
        snap_carry_b_i_reg[stream] <= next_carry_b_i[stream];
        snap_carry_b_q_reg[stream] <= next_carry_b_q[stream];
        snap_carry_sq_reg[stream]  <= next_carry_sq[stream];
        snap_a_i_reg[stream]       <= next_a_i[stream];
        snap_a_q_reg[stream]       <= next_a_q[stream];
        snap_b_i_reg[stream]       <= next_b_i[stream];
        snap_b_q_reg[stream]       <= next_b_q[stream];
        snap_wa_reg[stream]        <= next_wa[stream];
        snap_wb_reg[stream]        <= next_wb[stream];
        snap_sq_reg[stream]        <= next_sq[stream];
        snap_tp_i_reg[stream]      <= next_tp_i[stream];
        snap_tp_q_reg[stream]      <= next_tp_q[stream];
        snap_p_i_reg[stream]       <= next_p_i[stream];
        snap_p_q_reg[stream]       <= next_p_q[stream];
        snap_reference_reg[stream] <= next_reference[stream];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Raw pilot at t = 0
  // --------------------------------------------------------------------------
  reg [PILOT_W-1:0] raw_reg     [0:LANES-1];
  reg [PILOT_W-1:0] raw_next    [0:LANES-1];
  reg [PILOT_W-1:0] snap_raw_reg[0:LANES-1];

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      raw_next[lane] = raw_reg[lane];
      if (term_valid && (term == job_lb)) raw_next[lane] = pilot_reg[lane];
    end
  end

  always @(posedge clk) begin
    for (sort_lane = 0; sort_lane < LANES; sort_lane = sort_lane + 1) begin
      raw_reg[sort_lane] <= raw_next[sort_lane];
      if (snapshot) snap_raw_reg[sort_lane] <= raw_next[sort_lane];
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  // The pending carry of a snapshot joins its high part here
  function automatic [ACC_W-1:0] acc_join(input [ACC_W-1:0] sum, input carry);
    acc_join = {sum[ACC_W-1:LOW_W] + {{(ACC_W - LOW_W - 1) {1'b0}}, carry}, sum[LOW_W-1:0]};
  endfunction

  function automatic [SQ_W-1:0] sq_join(input [SQ_W-1:0] sum, input carry);
    sq_join = {sum[SQ_W-1:LOW_W] + {{(SQ_W - LOW_W - 1) {1'b0}}, carry}, sum[LOW_W-1:0]};
  endfunction

  assign finish_a_i       = acc_join(snap_a_i_reg[finish_stream], snap_carry_a_i_reg[finish_stream]);
  assign finish_a_q       = acc_join(snap_a_q_reg[finish_stream], snap_carry_a_q_reg[finish_stream]);
  assign finish_b_i       = acc_join(snap_b_i_reg[finish_stream], snap_carry_b_i_reg[finish_stream]);
  assign finish_b_q       = acc_join(snap_b_q_reg[finish_stream], snap_carry_b_q_reg[finish_stream]);
  assign finish_wa        = snap_wa_reg[finish_stream];
  assign finish_wb        = snap_wb_reg[finish_stream];
  assign finish_sq        = sq_join(snap_sq_reg[finish_stream], snap_carry_sq_reg[finish_stream]);
  assign finish_tp_i      = snap_tp_i_reg[finish_stream];
  assign finish_tp_q      = snap_tp_q_reg[finish_stream];
  assign finish_p_i       = snap_p_i_reg[finish_stream];
  assign finish_p_q       = snap_p_q_reg[finish_stream];
  assign finish_reference = snap_reference_reg[finish_stream];

  genvar out_lane;
  generate
    for (out_lane = 0; out_lane < LANES; out_lane = out_lane + 1) begin : g_raw
      assign snap_raw[out_lane*PILOT_W+:PILOT_W] = snap_raw_reg[out_lane];
    end
  endgenerate

endmodule
