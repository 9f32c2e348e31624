// ============================================================================
// mrx_sync_freq.v : sequence peak acceptance and coarse frequency angle
// ============================================================================

module mrx_sync_freq #(
    parameter integer NUM_ANT = 4
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   start,
    input  wire                   seen,
    input  wire [           31:0] peak_metric,
    // The two low bits are below the threshold scale
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [           17:0] peak_energy,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [           15:0] threshold,
    input  wire [            3:0] segment_count,
    input  wire [    NUM_ANT-1:0] peak_lanes,
    input  wire [NUM_ANT*224-1:0] peak_segments,
    output wire                   busy,
    output reg                    done,
    output reg                    found,
    output reg  [           15:0] coarse_angle
);

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  localparam integer ANT_BITS = (NUM_ANT > 2) ? 2 : 1;
  localparam integer SEG_W = 14;
  localparam integer SEGS_W = 2 * SEG_W * 8;
  localparam integer TERM_SHIFT = 4;
  localparam integer FREQ_W = 32;

  // --------------------------------------------------------------------------
  // Acceptance and pair sums
  // --------------------------------------------------------------------------
  localparam [2:0] FREQ_IDLE = 3'd0;
  localparam [2:0] FREQ_LIMIT = 3'd1;
  localparam [2:0] FREQ_CHECK = 3'd2;
  localparam [2:0] FREQ_SUM = 3'd3;
  localparam [2:0] FREQ_DRAIN = 3'd4;
  localparam [2:0] FREQ_ANGLE = 3'd5;

  wire angle_valid;
  wire [15:0] angle;
  reg [2:0] freq_state_reg;
  reg [2:0] drain_reg;
  reg [31:0] limit_reg;
  reg [15:0] energy_operand_reg;

  // Operand isolation of the limit multiplier
  always @(posedge clk) begin
    if (freq_state_reg == FREQ_IDLE && start) energy_operand_reg <= peak_energy[17:2];
  end

  reg [ANT_BITS-1:0] step_ant;
  reg [2:0] step_segment;
  wire step_end = (step_ant == NUM_ANT[ANT_BITS-1:0] - 1'b1) & (step_segment == 3'd6);

  reg [SEGS_W-1:0] step_segments;
  integer select;

  always @(*) begin
    step_segments = peak_segments[SEGS_W-1:0];
    for (select = 1; select < NUM_ANT; select = select + 1) begin
      if (step_ant == select[ANT_BITS-1:0]) step_segments = peak_segments[select*SEGS_W+:SEGS_W];
    end
  end

  wire [31:0] early_base = 2 * SEG_W * {29'd0, step_segment};
  wire [31:0] late_base = early_base + 2 * SEG_W;
  wire step_used = peak_lanes[step_ant] & ({1'b0, step_segment} + 4'd1 < segment_count);

  reg pair_valid_reg;
  reg pair_used_reg;
  reg signed [SEG_W-1:0] pair_early_re_reg;
  reg signed [SEG_W-1:0] pair_early_im_reg;
  reg signed [SEG_W-1:0] pair_late_re_reg;
  reg signed [SEG_W-1:0] pair_late_im_reg;
  reg cross_valid_reg;
  reg cross_used_reg;
  reg signed [2*SEG_W-1:0] cross_rr_reg;
  reg signed [2*SEG_W-1:0] cross_ii_reg;
  reg signed [2*SEG_W-1:0] cross_ir_reg;
  reg signed [2*SEG_W-1:0] cross_ri_reg;
  reg term_valid_reg;
  reg signed [FREQ_W-1:0] term_re_reg;
  reg signed [FREQ_W-1:0] term_im_reg;
  reg signed [FREQ_W-1:0] freq_re_reg;
  reg signed [FREQ_W-1:0] freq_im_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      freq_state_reg  <= FREQ_IDLE;
      done            <= 1'b0;
      found           <= 1'b0;
      pair_valid_reg  <= 1'b0;
      cross_valid_reg <= 1'b0;
      term_valid_reg  <= 1'b0;
    end else begin
      done            <= 1'b0;
      pair_valid_reg  <= (freq_state_reg == FREQ_SUM);
      cross_valid_reg <= pair_valid_reg;
      term_valid_reg  <= cross_valid_reg;
      case (freq_state_reg)
        FREQ_IDLE:  if (start) freq_state_reg <= FREQ_LIMIT;
        FREQ_LIMIT: freq_state_reg <= FREQ_CHECK;
        FREQ_CHECK: begin
          found <= seen & ({peak_metric} >= limit_reg);
          if (seen && peak_metric >= limit_reg) freq_state_reg <= FREQ_SUM;
          else begin
            freq_state_reg <= FREQ_IDLE;
            done           <= 1'b1;
          end
        end
        FREQ_SUM:   if (step_end) freq_state_reg <= FREQ_DRAIN;
        FREQ_DRAIN: if (drain_reg == 3'd4) freq_state_reg <= FREQ_ANGLE;
        FREQ_ANGLE:
        if (angle_valid) begin
          freq_state_reg <= FREQ_IDLE;
          done           <= 1'b1;
        end
        default:    freq_state_reg <= FREQ_IDLE;
      endcase
    end
  end

  wire signed [FREQ_W-1:0] cross_re = {{(FREQ_W - 2 * SEG_W) {cross_rr_reg[2*SEG_W-1]}}, cross_rr_reg} +
                                     {{(FREQ_W - 2 * SEG_W) {cross_ii_reg[2*SEG_W-1]}}, cross_ii_reg};
  wire signed [FREQ_W-1:0] cross_im = {{(FREQ_W - 2 * SEG_W) {cross_ir_reg[2*SEG_W-1]}}, cross_ir_reg} -
                                     {{(FREQ_W - 2 * SEG_W) {cross_ri_reg[2*SEG_W-1]}}, cross_ri_reg};

  always @(posedge clk) begin
    if (freq_state_reg == FREQ_LIMIT) limit_reg <= energy_operand_reg * threshold;
    if (freq_state_reg == FREQ_CHECK) begin
      step_ant     <= {ANT_BITS{1'b0}};
      step_segment <= 3'd0;
      drain_reg    <= 3'd0;
      freq_re_reg  <= {FREQ_W{1'b0}};
      freq_im_reg  <= {FREQ_W{1'b0}};
    end
    if (freq_state_reg == FREQ_SUM) begin
      step_segment <= (step_segment == 3'd6) ? 3'd0 : step_segment + 3'd1;
      if (step_segment == 3'd6) step_ant <= step_ant + 1'b1;
    end
    if (freq_state_reg == FREQ_DRAIN) drain_reg <= drain_reg + 1'b1;
    if (freq_state_reg == FREQ_SUM) begin
      pair_used_reg     <= step_used;
      pair_early_re_reg <= step_segments[early_base+:SEG_W];
      pair_early_im_reg <= step_segments[early_base+SEG_W+:SEG_W];
      pair_late_re_reg  <= step_segments[late_base+:SEG_W];
      pair_late_im_reg  <= step_segments[late_base+SEG_W+:SEG_W];
    end
    if (pair_valid_reg) begin
      cross_used_reg <= pair_used_reg;
      cross_rr_reg   <= pair_late_re_reg * pair_early_re_reg;
      cross_ii_reg   <= pair_late_im_reg * pair_early_im_reg;
      cross_ir_reg   <= pair_late_im_reg * pair_early_re_reg;
      cross_ri_reg   <= pair_late_re_reg * pair_early_im_reg;
    end
    if (cross_valid_reg) begin
      if (cross_used_reg) begin
        term_re_reg <= cross_re >>> TERM_SHIFT;
        term_im_reg <= cross_im >>> TERM_SHIFT;
      end else begin
        term_re_reg <= {FREQ_W{1'b0}};
        term_im_reg <= {FREQ_W{1'b0}};
      end
    end
    if (term_valid_reg) begin
      freq_re_reg <= freq_re_reg + term_re_reg;
      freq_im_reg <= freq_im_reg + term_im_reg;
    end
  end

  // Scale the sum to 16 bits ahead of the vectoring CORDIC
  wire [FREQ_W-1:0] magnitude_bits = (freq_re_reg ^ {FREQ_W{freq_re_reg[FREQ_W-1]}}) |
                                     (freq_im_reg ^ {FREQ_W{freq_im_reg[FREQ_W-1]}});
  wire [5:0] leading;

  /* verilator lint_off PINCONNECTEMPTY */
  mrx_lzc #(
      .WIDTH  (FREQ_W),
      .COUNT_W(6)
  ) u_lzc (
      .value(magnitude_bits),
      .count(leading),
      .zero ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  reg         [       5:0] drop_reg;
  reg                      vector_valid_reg;
  reg         [      15:0] vector_re_reg;
  reg         [      15:0] vector_im_reg;
  wire        [       5:0] drop = (leading >= 6'd17) ? 6'd0 : 6'd17 - leading;
  // Only the low 16 bits are kept, the drop leaves the rest as sign
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [FREQ_W-1:0] freq_re_scaled = freq_re_reg >>> drop_reg;
  wire signed [FREQ_W-1:0] freq_im_scaled = freq_im_reg >>> drop_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (!rst_n) vector_valid_reg <= 1'b0;
    else vector_valid_reg <= (freq_state_reg == FREQ_DRAIN) && (drain_reg == 3'd4);
  end

  always @(posedge clk) begin
    if (freq_state_reg == FREQ_DRAIN) drop_reg <= drop;
    if (freq_state_reg == FREQ_DRAIN && drain_reg == 3'd4) begin
      vector_re_reg <= freq_re_scaled[15:0];
      vector_im_reg <= freq_im_scaled[15:0];
    end
  end


  /* verilator lint_off PINCONNECTEMPTY */
  mrx_cordic #(
      .WIDTH  (16),
      .ANGLE_W(16),
      .STAGES (16),
      .TAG_W  (1)
  ) u_angle (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (vector_valid_reg),
      .in_vectoring(1'b1),
      .in_x        (vector_re_reg),
      .in_y        (vector_im_reg),
      .in_angle    (16'd0),
      .in_tag      (1'b0),
      .out_valid   (angle_valid),
      .out_x       (),
      .out_y       (),
      .out_angle   (angle),
      .out_tag     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always @(posedge clk) begin
    if (angle_valid) coarse_angle <= angle;
  end

  assign busy = start | done | (freq_state_reg != FREQ_IDLE);

endmodule
