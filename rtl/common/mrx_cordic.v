// ============================================================================
// mrx_cordic.v : pipelined CORDIC, rotation and vectoring, unit gain
// ============================================================================

module mrx_cordic #(
    parameter integer WIDTH   = 16,
    parameter integer ANGLE_W = 16,
    parameter integer STAGES  = 16,
    parameter integer TAG_W   = 1
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               in_valid,
    input  wire               in_vectoring,
    input  wire [  WIDTH-1:0] in_x,
    input  wire [  WIDTH-1:0] in_y,
    input  wire [ANGLE_W-1:0] in_angle,
    input  wire [  TAG_W-1:0] in_tag,
    output reg                out_valid,
    output reg  [  WIDTH-1:0] out_x,
    output reg  [  WIDTH-1:0] out_y,
    output reg  [ANGLE_W-1:0] out_angle,
    output reg  [  TAG_W-1:0] out_tag
);

  // --------------------------------------------------------------------------
  // Widths and constants
  // --------------------------------------------------------------------------
  localparam integer FRAC_W = 4;
  localparam integer DATA_W = WIDTH + 2 + FRAC_W;
  localparam integer ANGLE_FRAC_W = 4;
  localparam integer Z_W = ANGLE_W + ANGLE_FRAC_W;
  localparam integer GAIN_W = 16;
  localparam integer LOW_W = DATA_W - GAIN_W;
  localparam integer HIGH_W = DATA_W - LOW_W;
  localparam integer PRODUCT_W = DATA_W + GAIN_W + 1;

  `include "mrx_cordic_constants.vh"

  localparam [GAIN_W-1:0] GAIN = inverse_gain(STAGES);
  localparam [Z_W-1:0] HALF_TURN = {1'b1, {(Z_W - 1) {1'b0}}};
  localparam integer ROUND_W = DATA_W + 1 - FRAC_W;
  localparam signed [ROUND_W-1:0] OUT_MAX = {{(ROUND_W - WIDTH + 1) {1'b0}}, {(WIDTH - 1) {1'b1}}};
  localparam signed [ROUND_W-1:0] OUT_MIN = {{(ROUND_W - WIDTH + 1) {1'b1}}, {(WIDTH - 1) {1'b0}}};

  // --------------------------------------------------------------------------
  // Quadrant fold
  // --------------------------------------------------------------------------
  wire signed [DATA_W-1:0] x_extended = {
    {(DATA_W - WIDTH - FRAC_W) {in_x[WIDTH-1]}}, in_x, {FRAC_W{1'b0}}
  };
  wire signed [DATA_W-1:0] y_extended = {
    {(DATA_W - WIDTH - FRAC_W) {in_y[WIDTH-1]}}, in_y, {FRAC_W{1'b0}}
  };
  wire angle_outer = in_angle[ANGLE_W-1] ^ in_angle[ANGLE_W-2];
  wire fold = in_vectoring ? in_x[WIDTH-1] : angle_outer;
  wire         [  Z_W-1:0] z_rotation = {in_angle, {ANGLE_FRAC_W{1'b0}}} ^ (angle_outer ? HALF_TURN : {Z_W{1'b0}});
  wire [Z_W-1:0] z_vectoring = in_x[WIDTH-1] ? HALF_TURN : {Z_W{1'b0}};

  // Stage k of the pipe occupies bits k*W+W-1:k*W of each bus
  wire [STAGES:0] valid_bus;
  // The mode is not needed after the last micro-rotation
  /* verilator lint_off UNUSEDSIGNAL */
  wire [STAGES:0] vectoring_bus;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [(STAGES+1)*DATA_W-1:0] x_bus;
  wire [(STAGES+1)*DATA_W-1:0] y_bus;
  wire [(STAGES+1)*Z_W-1:0] z_bus;
  wire [(STAGES+1)*TAG_W-1:0] tag_bus;

  reg in_valid_reg;
  reg in_vectoring_reg;
  reg [DATA_W-1:0] in_x_reg;
  reg [DATA_W-1:0] in_y_reg;
  reg [Z_W-1:0] in_z_reg;
  reg [TAG_W-1:0] in_tag_reg;

  always @(posedge clk) begin
    if (!rst_n) in_valid_reg <= 1'b0;
    else in_valid_reg <= in_valid;
  end

  always @(posedge clk) begin
    if (in_valid) begin
      in_vectoring_reg <= in_vectoring;
      in_x_reg         <= fold ? -x_extended : x_extended;
      in_y_reg         <= fold ? -y_extended : y_extended;
      in_z_reg         <= in_vectoring ? z_vectoring : z_rotation;
      in_tag_reg       <= in_tag;
    end
  end

  assign valid_bus[0]       = in_valid_reg;
  assign vectoring_bus[0]   = in_vectoring_reg;
  assign x_bus[DATA_W-1:0]  = in_x_reg;
  assign y_bus[DATA_W-1:0]  = in_y_reg;
  assign z_bus[Z_W-1:0]     = in_z_reg;
  assign tag_bus[TAG_W-1:0] = in_tag_reg;

  // --------------------------------------------------------------------------
  // Micro-rotations
  // --------------------------------------------------------------------------
  genvar stage;
  generate
    for (stage = 0; stage < STAGES; stage = stage + 1) begin : g_stage
      localparam [Z_W-1:0] ATAN = atan_turn(stage);

      wire signed [DATA_W-1:0] x_now = x_bus[stage*DATA_W+:DATA_W];
      wire signed [DATA_W-1:0] y_now = y_bus[stage*DATA_W+:DATA_W];
      wire [Z_W-1:0] z_now = z_bus[stage*Z_W+:Z_W];
      wire signed [DATA_W-1:0] x_shifted = x_now >>> stage;
      wire signed [DATA_W-1:0] y_shifted = y_now >>> stage;
      wire counter_clockwise = vectoring_bus[stage] ? y_now[DATA_W-1] : ~z_now[Z_W-1];

      reg valid_reg;
      reg vectoring_reg;
      reg [DATA_W-1:0] x_reg;
      reg [DATA_W-1:0] y_reg;
      reg [Z_W-1:0] z_reg;
      reg [TAG_W-1:0] tag_reg;

      always @(posedge clk) begin
        if (!rst_n) valid_reg <= 1'b0;
        else valid_reg <= valid_bus[stage];
      end

      always @(posedge clk) begin
        if (valid_bus[stage]) begin
          vectoring_reg <= vectoring_bus[stage];
          tag_reg       <= tag_bus[stage*TAG_W+:TAG_W];
          if (counter_clockwise) begin
            x_reg <= x_now - y_shifted;
            y_reg <= y_now + x_shifted;
            z_reg <= z_now - ATAN;
          end else begin
            x_reg <= x_now + y_shifted;
            y_reg <= y_now - x_shifted;
            z_reg <= z_now + ATAN;
          end
        end
      end

      assign valid_bus[stage+1]              = valid_reg;
      assign vectoring_bus[stage+1]          = vectoring_reg;
      assign x_bus[(stage+1)*DATA_W+:DATA_W] = x_reg;
      assign y_bus[(stage+1)*DATA_W+:DATA_W] = y_reg;
      assign z_bus[(stage+1)*Z_W+:Z_W]       = z_reg;
      assign tag_bus[(stage+1)*TAG_W+:TAG_W] = tag_reg;
    end
  endgenerate

  wire                           last_valid = valid_bus[STAGES];
  wire        [      DATA_W-1:0] last_x = x_bus[STAGES*DATA_W+:DATA_W];
  wire        [      DATA_W-1:0] last_y = y_bus[STAGES*DATA_W+:DATA_W];
  wire        [         Z_W-1:0] last_z = z_bus[STAGES*Z_W+:Z_W];
  wire        [       TAG_W-1:0] last_tag = tag_bus[STAGES*TAG_W+:TAG_W];

  // --------------------------------------------------------------------------
  // Gain correction
  // --------------------------------------------------------------------------
  // The constant multiply is split at LOW_W bits so each partial product
  // stays within one 16x16 multiplier stage.
  wire signed [      HIGH_W-1:0] x_high = last_x[DATA_W-1:LOW_W];
  wire signed [      HIGH_W-1:0] y_high = last_y[DATA_W-1:LOW_W];
  wire        [       LOW_W-1:0] x_low = last_x[LOW_W-1:0];
  wire        [       LOW_W-1:0] y_low = last_y[LOW_W-1:0];
  wire signed [        GAIN_W:0] gain_signed = {1'b0, GAIN};

  reg                            gain_valid_reg;
  reg signed  [ HIGH_W+GAIN_W:0] x_high_product_reg;
  reg signed  [ HIGH_W+GAIN_W:0] y_high_product_reg;
  reg         [LOW_W+GAIN_W-1:0] x_low_product_reg;
  reg         [LOW_W+GAIN_W-1:0] y_low_product_reg;
  reg         [         Z_W-1:0] gain_z_reg;
  reg         [       TAG_W-1:0] gain_tag_reg;

  always @(posedge clk) begin
    if (!rst_n) gain_valid_reg <= 1'b0;
    else gain_valid_reg <= last_valid;
  end

  always @(posedge clk) begin
    if (last_valid) begin
      x_high_product_reg <= x_high * gain_signed;
      y_high_product_reg <= y_high * gain_signed;
      x_low_product_reg  <= x_low * GAIN;
      y_low_product_reg  <= y_low * GAIN;
      gain_z_reg         <= last_z;
      gain_tag_reg       <= last_tag;
    end
  end

  // Partial product sum
  wire signed [PRODUCT_W-1:0] x_product = {x_high_product_reg, {LOW_W{1'b0}}} +
                                          {{(PRODUCT_W - LOW_W - GAIN_W) {1'b0}}, x_low_product_reg};
  wire signed [PRODUCT_W-1:0] y_product = {y_high_product_reg, {LOW_W{1'b0}}} +
                                          {{(PRODUCT_W - LOW_W - GAIN_W) {1'b0}}, y_low_product_reg};

  reg sum_valid_reg;
  reg signed [PRODUCT_W-1:0] x_sum_reg;
  reg signed [PRODUCT_W-1:0] y_sum_reg;
  reg [Z_W-1:0] sum_z_reg;
  reg [TAG_W-1:0] sum_tag_reg;

  always @(posedge clk) begin
    if (!rst_n) sum_valid_reg <= 1'b0;
    else sum_valid_reg <= gain_valid_reg;
  end

  always @(posedge clk) begin
    if (gain_valid_reg) begin
      x_sum_reg   <= x_product;
      y_sum_reg   <= y_product;
      sum_z_reg   <= gain_z_reg;
      sum_tag_reg <= gain_tag_reg;
    end
  end

  // --------------------------------------------------------------------------
  // Rounding and saturation
  // --------------------------------------------------------------------------
  localparam integer DROP_W = FRAC_W + GAIN_W;
  localparam signed [PRODUCT_W-1:0] HALF = {
    {(PRODUCT_W - DROP_W) {1'b0}}, 1'b1, {(DROP_W - 1) {1'b0}}
  };

  // The dropped fraction bits of the biased sums are unused by design
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [PRODUCT_W-1:0] x_biased = x_sum_reg + HALF - {{(PRODUCT_W - 1) {1'b0}}, x_sum_reg[PRODUCT_W-1]};
  wire signed [PRODUCT_W-1:0] y_biased = y_sum_reg + HALF - {{(PRODUCT_W - 1) {1'b0}}, y_sum_reg[PRODUCT_W-1]};
  wire        [      Z_W-1:0] z_biased = sum_z_reg + {{(Z_W - ANGLE_FRAC_W) {1'b0}}, 1'b1, {(ANGLE_FRAC_W - 1) {1'b0}}};

  reg round_valid_reg;
  reg signed [ROUND_W-1:0] x_round_reg;
  reg signed [ROUND_W-1:0] y_round_reg;
  reg [ANGLE_W-1:0] round_angle_reg;
  reg [TAG_W-1:0] round_tag_reg;

  always @(posedge clk) begin
    if (!rst_n) round_valid_reg <= 1'b0;
    else round_valid_reg <= sum_valid_reg;
  end

  always @(posedge clk) begin
    if (sum_valid_reg) begin
      x_round_reg     <= x_biased[PRODUCT_W-1:DROP_W];
      y_round_reg     <= y_biased[PRODUCT_W-1:DROP_W];
      round_angle_reg <= z_biased[Z_W-1:ANGLE_FRAC_W];
      round_tag_reg   <= sum_tag_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) out_valid <= 1'b0;
    else out_valid <= round_valid_reg;
  end

  always @(posedge clk) begin
    if (round_valid_reg) begin
      if (x_round_reg > OUT_MAX) out_x <= OUT_MAX[WIDTH-1:0];
      else if (x_round_reg < OUT_MIN) out_x <= OUT_MIN[WIDTH-1:0];
      else out_x <= x_round_reg[WIDTH-1:0];
      if (y_round_reg > OUT_MAX) out_y <= OUT_MAX[WIDTH-1:0];
      else if (y_round_reg < OUT_MIN) out_y <= OUT_MIN[WIDTH-1:0];
      else out_y <= y_round_reg[WIDTH-1:0];
      out_angle <= round_angle_reg;
      out_tag   <= round_tag_reg;
    end
  end

endmodule
