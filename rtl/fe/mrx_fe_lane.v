// ============================================================================
// mrx_fe_lane.v : antenna lane with DC removal, power meter, FIFO
// ============================================================================

module mrx_fe_lane (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        flush,
    input  wire        dc_enable,
    input  wire [ 3:0] dc_shift,
    input  wire [ 3:0] power_log2,
    input  wire        in_valid,
    input  wire [31:0] in_data,
    output wire        can_accept,
    output wire        busy,
    output wire        head_valid,
    output wire [31:0] head_data,
    output wire        head_second,
    input  wire        pop,
    output wire        dc_clip,
    output reg  [31:0] power,
    output wire [31:0] dc_estimate
);

  // --------------------------------------------------------------------------
  // Widths and limits
  // --------------------------------------------------------------------------
  localparam integer SAMPLE_W = 16;
  localparam integer ACC_W = 32;
  localparam integer FIFO_DEPTH = 16;
  localparam integer LEVEL_W = 5;
  localparam integer SQUARE_W = 32;
  localparam integer LOW_W = 16;
  localparam integer HIGH_W = 32;
  localparam integer WINDOW_W = 15;
  localparam signed [SAMPLE_W:0] SAMPLE_MAX = 17'sd32767;
  localparam signed [SAMPLE_W:0] SAMPLE_MIN = -17'sd32768;

  wire                      lane_rst_n = rst_n & ~flush;

  // --------------------------------------------------------------------------
  // Input register
  // --------------------------------------------------------------------------
  reg                       input_valid_reg;
  reg signed [SAMPLE_W-1:0] input_i_reg;
  reg signed [SAMPLE_W-1:0] input_q_reg;

  always @(posedge clk) begin
    if (!lane_rst_n) input_valid_reg <= 1'b0;
    else input_valid_reg <= in_valid;
  end

  always @(posedge clk) begin
    if (in_valid) begin
      input_i_reg <= in_data[15:0];
      input_q_reg <= in_data[31:16];
    end
  end

  // --------------------------------------------------------------------------
  // DC removal
  // --------------------------------------------------------------------------
  // The control word is registered next to the filter, so the path from
  // mrx_ctl ends here and the accumulator loop starts from flops only
  reg dc_enable_reg;
  reg [3:0] dc_shift_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      dc_enable_reg <= 1'b0;
      dc_shift_reg  <= 4'd0;
    end else begin
      dc_enable_reg <= dc_enable;
      dc_shift_reg  <= dc_shift;
    end
  end

  reg signed [ACC_W-1:0] dc_acc_i_reg;
  reg signed [ACC_W-1:0] dc_acc_q_reg;
  reg dc_valid_reg;
  reg signed [SAMPLE_W-1:0] dc_out_i_reg;
  reg signed [SAMPLE_W-1:0] dc_out_q_reg;
  reg dc_clip_reg;
  reg [SAMPLE_W-1:0] dc_i_reg;
  reg [SAMPLE_W-1:0] dc_q_reg;

  wire signed [ACC_W-1:0] dc_wide_i = dc_acc_i_reg >>> dc_shift_reg;
  wire signed [ACC_W-1:0] dc_wide_q = dc_acc_q_reg >>> dc_shift_reg;
  wire signed [SAMPLE_W-1:0] dc_i = dc_enable_reg ? dc_wide_i[SAMPLE_W-1:0] : {SAMPLE_W{1'b0}};
  wire signed [SAMPLE_W-1:0] dc_q = dc_enable_reg ? dc_wide_q[SAMPLE_W-1:0] : {SAMPLE_W{1'b0}};
  wire signed [SAMPLE_W:0] difference_i = input_i_reg - dc_i;
  wire signed [SAMPLE_W:0] difference_q = input_q_reg - dc_q;
  wire clip_i = (difference_i > SAMPLE_MAX) | (difference_i < SAMPLE_MIN);
  wire clip_q = (difference_q > SAMPLE_MAX) | (difference_q < SAMPLE_MIN);
  wire signed [ACC_W-1:0] input_i_wide = {
    {(ACC_W - SAMPLE_W) {input_i_reg[SAMPLE_W-1]}}, input_i_reg
  };
  wire signed [ACC_W-1:0] input_q_wide = {
    {(ACC_W - SAMPLE_W) {input_q_reg[SAMPLE_W-1]}}, input_q_reg
  };

  always @(posedge clk) begin
    if (!lane_rst_n) dc_valid_reg <= 1'b0;
    else dc_valid_reg <= input_valid_reg;
  end

  // The update closes the filter loop at one sample per clock, so it stays a
  // single stage: a carry-save row ahead of one 32-bit adder. Splitting the
  // loop would change the result for back-to-back samples.
  always @(posedge clk) begin
    if (!rst_n) begin
      dc_acc_i_reg <= {ACC_W{1'b0}};
      dc_acc_q_reg <= {ACC_W{1'b0}};
    end else if (input_valid_reg) begin
      if (dc_enable_reg) begin
        dc_acc_i_reg <= dc_acc_i_reg + input_i_wide - dc_wide_i;
        dc_acc_q_reg <= dc_acc_q_reg + input_q_wide - dc_wide_q;
      end else begin
        dc_acc_i_reg <= {ACC_W{1'b0}};
        dc_acc_q_reg <= {ACC_W{1'b0}};
      end
    end
  end

  always @(posedge clk) begin
    if (input_valid_reg) begin
      if (difference_i > SAMPLE_MAX) dc_out_i_reg <= SAMPLE_MAX[SAMPLE_W-1:0];
      else if (difference_i < SAMPLE_MIN) dc_out_i_reg <= SAMPLE_MIN[SAMPLE_W-1:0];
      else dc_out_i_reg <= difference_i[SAMPLE_W-1:0];
      if (difference_q > SAMPLE_MAX) dc_out_q_reg <= SAMPLE_MAX[SAMPLE_W-1:0];
      else if (difference_q < SAMPLE_MIN) dc_out_q_reg <= SAMPLE_MIN[SAMPLE_W-1:0];
      else dc_out_q_reg <= difference_q[SAMPLE_W-1:0];
      dc_clip_reg <= clip_i | clip_q;
    end
  end

  // DC estimate of the status word
  always @(posedge clk) begin
    if (!rst_n) begin
      dc_i_reg <= {SAMPLE_W{1'b0}};
      dc_q_reg <= {SAMPLE_W{1'b0}};
    end else if (input_valid_reg) begin
      dc_i_reg <= dc_i;
      dc_q_reg <= dc_q;
    end
  end

  assign dc_clip     = dc_valid_reg & dc_clip_reg;
  assign dc_estimate = {dc_q_reg, dc_i_reg};

  // --------------------------------------------------------------------------
  // Input FIFO
  // --------------------------------------------------------------------------
  wire [LEVEL_W-1:0] level;
  wire [LEVEL_W-1:0] held = level + {{(LEVEL_W - 1) {1'b0}}, input_valid_reg} +
                            {{(LEVEL_W - 1) {1'b0}}, dc_valid_reg};

  /* verilator lint_off PINCONNECTEMPTY */
  mrx_fifo #(
      .DATA_W (32),
      .DEPTH  (FIFO_DEPTH),
      .LEVEL_W(LEVEL_W)
  ) u_fifo (
      .clk    (clk),
      .rst_n  (lane_rst_n),
      .s_valid(dc_valid_reg),
      .s_ready(),
      .s_data ({dc_out_q_reg, dc_out_i_reg}),
      .m_valid(head_valid),
      .m_ready(pop),
      .m_data (head_data),
      .level  (level)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Samples in the two stages ahead of the FIFO count against its depth.
  // The count of the next clock is this one's, less a pop, plus a new sample,
  // and the compare is registered so can_accept leaves a flop. Both results
  // are formed ahead of the in_valid select to keep the port path short.
  wire               popped = pop & head_valid;
  wire [LEVEL_W-1:0] held_after_pop = held - {{(LEVEL_W - 1) {1'b0}}, popped};
  wire               room_for_two = (held_after_pop < FIFO_DEPTH[LEVEL_W-1:0] - 1'b1);
  wire               room_for_one = (held_after_pop < FIFO_DEPTH[LEVEL_W-1:0]);
  reg                can_accept_reg;

  always @(posedge clk) begin
    if (!lane_rst_n) can_accept_reg <= 1'b1;
    else can_accept_reg <= in_valid ? room_for_two : room_for_one;
  end

  assign can_accept  = can_accept_reg;
  assign head_second = (level > {{(LEVEL_W - 2) {1'b0}}, 2'd1});

  // --------------------------------------------------------------------------
  // Power meter
  // --------------------------------------------------------------------------
  reg                   square_valid_reg;
  reg  [  SQUARE_W-1:0] square_i_reg;
  reg  [  SQUARE_W-1:0] square_q_reg;
  reg                   square_first_reg;
  reg                   square_last_reg;
  reg                   energy_valid_reg;
  reg  [    SQUARE_W:0] energy_reg;
  reg                   energy_first_reg;
  reg                   energy_last_reg;
  reg                   low_valid_reg;
  reg  [     LOW_W-1:0] low_acc_reg;
  reg                   low_carry_reg;
  reg  [HIGH_W-LOW_W:0] high_part_reg;
  reg                   low_first_reg;
  reg                   low_last_reg;
  reg  [     LOW_W-1:0] final_low_reg;
  reg                   high_valid_reg;
  reg  [    HIGH_W-1:0] high_acc_reg;
  reg                   high_last_reg;
  reg  [  WINDOW_W-1:0] window_count_reg;

  wire [  WINDOW_W-1:0] window_mask = ~({WINDOW_W{1'b1}} << power_log2);
  wire                  window_first = ((window_count_reg & window_mask) == {WINDOW_W{1'b0}});
  wire                  window_last = ((window_count_reg & window_mask) == window_mask);

  always @(posedge clk) begin
    if (!lane_rst_n) begin
      window_count_reg <= {WINDOW_W{1'b0}};
      square_valid_reg <= 1'b0;
      energy_valid_reg <= 1'b0;
      low_valid_reg    <= 1'b0;
      high_valid_reg   <= 1'b0;
    end else begin
      if (dc_valid_reg)
        window_count_reg <= window_last ? {WINDOW_W{1'b0}} : window_count_reg + 1'b1;
      square_valid_reg <= dc_valid_reg;
      energy_valid_reg <= square_valid_reg;
      low_valid_reg    <= energy_valid_reg;
      high_valid_reg   <= low_valid_reg;
    end
  end

  // Squares
  wire signed [SQUARE_W-1:0] square_i = dc_out_i_reg * dc_out_i_reg;
  wire signed [SQUARE_W-1:0] square_q = dc_out_q_reg * dc_out_q_reg;

  always @(posedge clk) begin
    if (dc_valid_reg) begin
      square_i_reg     <= square_i;
      square_q_reg     <= square_q;
      square_first_reg <= window_first;
      square_last_reg  <= window_last;
    end
  end

  // Sample energy
  always @(posedge clk) begin
    if (square_valid_reg) begin
      energy_reg       <= {1'b0, square_i_reg} + {1'b0, square_q_reg};
      energy_first_reg <= square_first_reg;
      energy_last_reg  <= square_last_reg;
    end
  end

  // Window sum, low half first and carry into the high half a cycle later
  wire [LOW_W:0] low_sum = {1'b0, energy_first_reg ? {LOW_W{1'b0}} : low_acc_reg} +
                           {1'b0, energy_reg[LOW_W-1:0]};

  always @(posedge clk) begin
    if (energy_valid_reg) begin
      low_acc_reg   <= low_sum[LOW_W-1:0];
      low_carry_reg <= low_sum[LOW_W];
      high_part_reg <= energy_reg[SQUARE_W:LOW_W];
      low_first_reg <= energy_first_reg;
      low_last_reg  <= energy_last_reg;
    end
  end

  always @(posedge clk) begin
    if (low_valid_reg) begin
      high_acc_reg  <= (low_first_reg ? {HIGH_W{1'b0}} : high_acc_reg) +
                       {{(LOW_W - 1) {1'b0}}, high_part_reg} + {{(HIGH_W - 1) {1'b0}}, low_carry_reg};
      high_last_reg <= low_last_reg;
      final_low_reg <= low_acc_reg;
    end
  end

  // Window mean, below 2^31 because each sample energy is
  wire [HIGH_W+LOW_W-1:0] window_sum = {high_acc_reg, final_low_reg};
  /* verilator lint_off UNUSEDSIGNAL */
  wire [HIGH_W+LOW_W-1:0] window_mean = window_sum >> power_log2;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (!rst_n) power <= 32'd0;
    else if (high_valid_reg && high_last_reg) power <= window_mean[31:0];
  end

  assign busy = input_valid_reg | dc_valid_reg | square_valid_reg | energy_valid_reg |
                low_valid_reg | high_valid_reg;

endmodule
