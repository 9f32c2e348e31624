// ============================================================================
// mrx_llr_demap.v : pipelined max-log demapper for one layer of an RE
// ============================================================================

module mrx_llr_demap #(
    parameter integer TAG_W = 40
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             in_valid,
    input  wire [TAG_W-1:0] in_tag,
    input  wire [     31:0] in_symbol,
    input  wire [     15:0] in_sinr,
    input  wire [      1:0] in_mod,
    input  wire [      3:0] in_shift,
    input  wire             in_erase,
    output wire             out_valid,
    output wire [TAG_W-1:0] out_tag,
    output wire [     63:0] out_llr,
    output wire [      3:0] out_count,
    output wire             out_saturated
);

  localparam integer STAGES = 7;
  localparam integer GRID_W = 18;
  localparam integer METRIC_W = 25;
  localparam integer DELTA_W = 26;
  localparam integer PRODUCT_W = 42;
  localparam integer LEVELS = 8;
  localparam signed [METRIC_W-1:0] METRIC_MAX = {1'b0, {(METRIC_W - 1) {1'b1}}};

  // Scale from unit power to odd integer levels, and its inverse square
  localparam [15:0] KC_QPSK = 16'd5793;
  localparam [15:0] KC_QAM16 = 16'd12953;
  localparam [15:0] KC_QAM64 = 16'd26545;
  localparam [15:0] KC_QAM256 = 16'd53405;
  localparam [15:0] RK_QPSK = 16'd32768;
  localparam [15:0] RK_QAM16 = 16'd6554;
  localparam [15:0] RK_QAM64 = 16'd1560;
  localparam [15:0] RK_QAM256 = 16'd386;

  // Magnitude levels 1, 3, ..., 15 (bit i is level 2i+1) per bits per axis
  localparam [7:0] VALID_M1 = 8'b0000_0001;
  localparam [7:0] VALID_M2 = 8'b0000_0011;
  localparam [7:0] VALID_M3 = 8'b0000_1111;
  localparam [7:0] VALID_M4 = 8'b1111_1111;
  localparam [7:0] A1_M2 = 8'b0000_0010;
  localparam [7:0] A1_M3 = 8'b0000_1100;
  localparam [7:0] A2_M3 = 8'b0000_1001;
  localparam [7:0] A1_M4 = 8'b1111_0000;
  localparam [7:0] A2_M4 = 8'b1100_0011;
  localparam [7:0] A3_M4 = 8'b1001_1001;

  // --------------------------------------------------------------------------
  // Valid and tag pipeline
  // --------------------------------------------------------------------------
  reg  [       1:0] mod_reg    [0:STAGES-1];
  reg  [       3:0] shift_reg  [0:STAGES-1];
  reg  [       3:0] exp_reg    [0:STAGES-1];
  reg               erase_reg  [0:STAGES-1];

  /* verilator lint_off UNUSEDSIGNAL */
  wire [STAGES-1:0] valid_line;
  /* verilator lint_on UNUSEDSIGNAL */

  mrx_delay_line #(
      .TAG_W (TAG_W),
      .STAGES(STAGES)
  ) u_valid_line (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (in_valid),
      .in_tag     (in_tag),
      .stage_valid(valid_line),
      .out_valid  (out_valid),
      .out_tag    (out_tag)
  );

  always @(posedge clk) begin : p_tag
    integer stage;

    mod_reg[0]   <= in_mod;
    shift_reg[0] <= in_shift;
    exp_reg[0]   <= in_sinr[15:12];
    erase_reg[0] <= in_erase;
    for (stage = 1; stage < STAGES; stage = stage + 1) begin
      mod_reg[stage]   <= mod_reg[stage-1];
      shift_reg[stage] <= shift_reg[stage-1];
      exp_reg[stage]   <= exp_reg[stage-1];
      erase_reg[stage] <= erase_reg[stage-1];
    end
  end


  // --------------------------------------------------------------------------
  // Grid scaling and SINR scale
  // --------------------------------------------------------------------------
  reg [15:0] kc_next;
  reg [15:0] rk_next;

  always @(*) begin
    case (in_mod)
      2'd0: begin
        kc_next = KC_QPSK;
        rk_next = RK_QPSK;
      end
      2'd1: begin
        kc_next = KC_QAM16;
        rk_next = RK_QAM16;
      end
      2'd2: begin
        kc_next = KC_QAM64;
        rk_next = RK_QAM64;
      end
      default: begin
        kc_next = KC_QAM256;
        rk_next = RK_QAM256;
      end
    endcase
  end

  reg signed [31:0] mult_grid_product_reg                   [0:1];
  reg        [15:0] mult_scale_product_reg;
  wire       [27:0] scale_product = in_sinr[11:0] * rk_next;

  always @(posedge clk) begin
    mult_grid_product_reg[0] <= $signed(in_symbol[15:0]) * $signed({1'b0, kc_next});
    mult_grid_product_reg[1] <= $signed(in_symbol[31:16]) * $signed({1'b0, kc_next});
    mult_scale_product_reg   <= scale_product[27:12];
  end

  // Grid values keep 10 fraction bits and fit in 18 bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire        [11:0] scale_product_low = scale_product[11:0];
  wire signed [31:0] grid_full                               [0:1];
  /* verilator lint_on UNUSEDSIGNAL */
  assign grid_full[0] = mult_grid_product_reg[0] >>> 14;
  assign grid_full[1] = mult_grid_product_reg[1] >>> 14;

  wire signed [GRID_W-1:0] grid_value[0:1];
  assign grid_value[0] = grid_full[0][GRID_W-1:0];
  assign grid_value[1] = grid_full[1][GRID_W-1:0];

  reg [15:0] scale_reg[2:STAGES-1];

  always @(posedge clk) begin : p_scale_delay
    integer stage;

    scale_reg[2] <= mult_scale_product_reg;
    for (stage = 3; stage < STAGES; stage = stage + 1) scale_reg[stage] <= scale_reg[stage-1];
  end

  // --------------------------------------------------------------------------
  // Level metrics L^2 - 2 L x, masked to the members of each bit set
  // --------------------------------------------------------------------------
  reg [7:0] valid_levels;
  reg [7:0] a1_levels;
  reg [7:0] a2_levels;
  reg [7:0] a3_levels;

  always @(*) begin
    case (mod_reg[0])
      2'd0: begin
        valid_levels = VALID_M1;
        a1_levels    = 8'd0;
        a2_levels    = 8'd0;
        a3_levels    = 8'd0;
      end
      2'd1: begin
        valid_levels = VALID_M2;
        a1_levels    = A1_M2;
        a2_levels    = 8'd0;
        a3_levels    = 8'd0;
      end
      2'd2: begin
        valid_levels = VALID_M3;
        a1_levels    = A1_M3;
        a2_levels    = A2_M3;
        a3_levels    = 8'd0;
      end
      default: begin
        valid_levels = VALID_M4;
        a1_levels    = A1_M4;
        a2_levels    = A2_M4;
        a3_levels    = A3_M4;
      end
    endcase
  end

  function automatic signed [METRIC_W-1:0] metric;
    input integer odd_level;
    input signed [GRID_W:0] grid;
    /* verilator lint_off UNUSEDSIGNAL */
    reg signed [31:0] wide;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      wide   = (odd_level * odd_level * 1024) - (2 * odd_level) * grid;
      metric = wide[METRIC_W-1:0];
    end
  endfunction

  // One metric per level and sign, shared by every tree that uses it. The
  // metric of |x| is that of +L for x >= 0 and that of -L below, so no
  // magnitude is formed.
  wire signed [METRIC_W-1:0] metric_positive [0:1][0:LEVELS-1];
  wire signed [METRIC_W-1:0] metric_negative [0:1][0:LEVELS-1];
  wire signed [METRIC_W-1:0] metric_magnitude[0:1][0:LEVELS-1];

  genvar axis_index, level_index;
  generate
    for (axis_index = 0; axis_index < 2; axis_index = axis_index + 1) begin : g_metric_axis
      for (level_index = 0; level_index < LEVELS; level_index = level_index + 1) begin : g_metric
        assign metric_positive[axis_index][level_index] = metric(
            2 * level_index + 1, {grid_value[axis_index][GRID_W-1], grid_value[axis_index]}
        );
        assign metric_negative[axis_index][level_index] = metric(
            -(2 * level_index + 1), {grid_value[axis_index][GRID_W-1], grid_value[axis_index]}
        );
        assign metric_magnitude[axis_index][level_index] = grid_value[axis_index][GRID_W-1] ?
            metric_negative[axis_index][level_index] : metric_positive[axis_index][level_index];
      end
    end
  endgenerate

  // Side 0 holds the tree entries of bit value 0 and side 1 those of value 1.
  // Tree 0 is the sign bit and trees 1 to 3 are the magnitude bits a1 to a3.
  // Magnitude bits are folded onto |x|, where the nearer of +L and -L wins.
  reg signed [METRIC_W-1:0] entry_reg[0:1][0:3][0:1][0:LEVELS-1];

  always @(posedge clk) begin : p_metrics
    integer axis, bit_index, level;

    for (axis = 0; axis < 2; axis = axis + 1) begin
      for (level = 0; level < LEVELS; level = level + 1) begin
        entry_reg[axis][0][0][level] <= valid_levels[level] ?
            metric_positive[axis][level] : METRIC_MAX;
        entry_reg[axis][0][1][level] <= valid_levels[level] ?
            metric_negative[axis][level] : METRIC_MAX;
        for (bit_index = 1; bit_index < 4; bit_index = bit_index + 1) begin
          entry_reg[axis][bit_index][0][level] <= member(
              valid_levels, a1_levels, a2_levels, a3_levels, bit_index[1:0], level[2:0], 1'b0
          ) ? metric_magnitude[axis][level] : METRIC_MAX;
          entry_reg[axis][bit_index][1][level] <= member(
              valid_levels, a1_levels, a2_levels, a3_levels, bit_index[1:0], level[2:0], 1'b1
          ) ? metric_magnitude[axis][level] : METRIC_MAX;
        end
      end
    end
  end

  function automatic member;
    input [7:0] valid_set;
    input [7:0] a1_set;
    input [7:0] a2_set;
    input [7:0] a3_set;
    input [1:0] bit_number;
    input [2:0] level_number;
    input value;
    reg bit_of_level;
    begin
      case (bit_number)
        2'd1: bit_of_level = a1_set[level_number];
        2'd2: bit_of_level = a2_set[level_number];
        default: bit_of_level = a3_set[level_number];
      endcase
      member = valid_set[level_number] && (bit_of_level == value);
    end
  endfunction

  // --------------------------------------------------------------------------
  // Minimum trees, two levels and then one with the bit metric
  // --------------------------------------------------------------------------
  function automatic signed [METRIC_W-1:0] smaller;
    input signed [METRIC_W-1:0] first;
    input signed [METRIC_W-1:0] second;
    begin
      smaller = (second < first) ? second : first;
    end
  endfunction

  reg signed [METRIC_W-1:0] pair_reg[0:1][0:3][0:1][0:1];

  always @(posedge clk) begin : p_min_tree
    integer axis, level, side, tree;

    for (axis = 0; axis < 2; axis = axis + 1) begin
      for (tree = 0; tree < 4; tree = tree + 1) begin
        for (side = 0; side < 2; side = side + 1) begin
          for (level = 0; level < 2; level = level + 1)
          pair_reg[axis][tree][side][level] <= smaller(
              smaller(
                  entry_reg[axis][tree][side][4*level], entry_reg[axis][tree][side][4*level+1]
              ),
              smaller(
                  entry_reg[axis][tree][side][4*level+2], entry_reg[axis][tree][side][4*level+3])
          );
        end
      end
    end
  end

  wire signed [METRIC_W-1:0] min_value[0:1][0:3][0:1];

  genvar tree_index, side_index;
  generate
    for (axis_index = 0; axis_index < 2; axis_index = axis_index + 1) begin : g_min_axis
      for (tree_index = 0; tree_index < 4; tree_index = tree_index + 1) begin : g_min_tree
        for (side_index = 0; side_index < 2; side_index = side_index + 1) begin : g_min_side
          assign min_value[axis_index][tree_index][side_index] = smaller(
              pair_reg[axis_index][tree_index][side_index][0],
              pair_reg[axis_index][tree_index][side_index][1]
          );
        end
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Bit metric and split product with the SINR scale
  // --------------------------------------------------------------------------
  reg signed [DELTA_W-1:0] delta_reg[0:7];
  reg signed [29:0] split_high_reg[0:7];
  reg [27:0] split_low_reg[0:7];
  reg signed [PRODUCT_W-1:0] product_reg[0:7];
  wire [28:0] low_sum[0:7];

  // The 42-bit sum is a 29-bit add whose carry ripples into the top 14 bits
  genvar sum_index;
  generate
    for (sum_index = 0; sum_index < 8; sum_index = sum_index + 1) begin : g_low_sum
      assign low_sum[sum_index] = {1'b0, split_low_reg[sum_index]} +
          {split_high_reg[sum_index][15:0], 12'd0};
    end
  endgenerate

  // LLR k of the RE is bit k/2 of axis k%2
  always @(posedge clk) begin : p_scale_product
    integer bit_index;

    for (bit_index = 0; bit_index < 8; bit_index = bit_index + 1) begin
      delta_reg[bit_index] <= {min_value[bit_index%2][bit_index/2][1][METRIC_W-1],
                              min_value[bit_index%2][bit_index/2][1]}
          - {min_value[bit_index%2][bit_index/2][0][METRIC_W-1],
             min_value[bit_index%2][bit_index/2][0]};
      split_high_reg[bit_index] <= $signed(
          {1'b0, scale_reg[4]}
      ) * $signed(
          delta_reg[bit_index][DELTA_W-1:12]
      );
      split_low_reg[bit_index] <= scale_reg[4] * delta_reg[bit_index][11:0];

      product_reg[bit_index] <= {
        split_high_reg[bit_index][29:16] + {13'd0, low_sum[bit_index][28]}, low_sum[bit_index][27:0]
      };
    end
  end

  // --------------------------------------------------------------------------
  // Scaling by 2^(E + LLR_SHIFT - 30) and saturation
  // --------------------------------------------------------------------------
  wire [5:0] scale_shift = 6'd30 - {2'b00, exp_reg[5]} - {2'b00, shift_reg[5]};

  // Returns {saturated, llr}
  function automatic [8:0] clamp_llr;
    input signed [PRODUCT_W-1:0] product;
    input [5:0] amount;
    /* verilator lint_off UNUSEDSIGNAL */
    reg signed [PRODUCT_W-1:0] scaled;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      scaled = product >>> amount;
      if (scaled > 127) clamp_llr = {1'b1, 8'sd127};
      else if (scaled < -127) clamp_llr = {1'b1, -8'sd127};
      else clamp_llr = {1'b0, scaled[7:0]};
    end
  endfunction

  // --------------------------------------------------------------------------
  // Output
  // --------------------------------------------------------------------------
  reg [63:0] final_llr_reg;
  reg [ 3:0] final_count_reg;
  reg        final_saturated_reg;
  reg [ 7:0] used_bits;

  always @(*) begin
    case (mod_reg[5])
      2'd0: used_bits = 8'h03;
      2'd1: used_bits = 8'h0f;
      2'd2: used_bits = 8'h3f;
      default: used_bits = 8'hff;
    endcase
  end

  // Erased clusters and bits past the modulation are zero and never saturated
  wire [ 8:0] clamped   [0:7];
  wire [ 7:0] saturated;

  genvar out_index;
  generate
    for (out_index = 0; out_index < 8; out_index = out_index + 1) begin : g_clamp
      assign clamped[out_index] = (erase_reg[5] || !used_bits[out_index]) ? 9'd0 : clamp_llr(
          product_reg[out_index], scale_shift
      );
      assign saturated[out_index] = clamped[out_index][8];
    end
  endgenerate

  always @(posedge clk) begin : p_output
    integer bit_index;

    for (bit_index = 0; bit_index < 8; bit_index = bit_index + 1)
    final_llr_reg[8*bit_index+:8] <= clamped[bit_index][7:0];
    final_count_reg     <= {mod_reg[5], 1'b0} + 4'd2;
    final_saturated_reg <= |saturated;
  end

  assign out_llr       = final_llr_reg;
  assign out_count     = final_count_reg;
  assign out_saturated = final_saturated_reg;

endmodule
