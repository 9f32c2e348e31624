// ============================================================================
// mrx_ffit_ml_cpe.v : CPE sums of ML data symbols
// ============================================================================

module mrx_ffit_ml_cpe #(
    parameter integer PAIRS  = 8,
    parameter integer SUB_W  = 3,
    parameter integer ADDR_W = 10,
    parameter integer WORD_W = 152
) (
    input  wire               clk,
    input  wire               rst_n,
    // pilots and symbol ends from the intake
    input  wire               pilot_valid,
    input  wire [       49:0] pilot_data,
    // passes still to end, bit bank*PAIRS + sub
    input  wire [2*PAIRS-1:0] pending,
    // ML RAM read
    output wire               ram_req_valid,
    output wire               ram_req_bank,
    output wire [  SUB_W-1:0] ram_req_sub,
    output wire [ ADDR_W-1:0] ram_req_addr,
    input  wire               ram_req_grant,
    input  wire [ WORD_W-1:0] ram_rd_data,
    // sums to mrx_ls
    output reg                sums_valid,
    output reg  [       36:0] sums_x,
    output reg  [       36:0] sums_y,
    output wire               busy,
    output wire               overflow
);

  localparam integer DEPTH = 64;
  localparam integer VALUE_W = WORD_W / 4;
  localparam integer PART_W = VALUE_W / 2;

  // --------------------------------------------------------------------------
  // Pilot queue
  // --------------------------------------------------------------------------
  wire        queue_ready;
  wire        head_valid;
  wire [49:0] head;
  wire        head_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ 6:0] queue_level;
  /* verilator lint_on UNUSEDSIGNAL */

  mrx_fifo #(
      .DATA_W (50),
      .DEPTH  (DEPTH),
      .LEVEL_W(7)
  ) u_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(pilot_valid),
      .s_ready(queue_ready),
      .s_data (pilot_data),
      .m_valid(head_valid),
      .m_ready(head_pop),
      .m_data (head),
      .level  (queue_level)
  );

  // --------------------------------------------------------------------------
  // Front of the queue
  // --------------------------------------------------------------------------
  // The queue pops on the count of the front entries alone, so the grant of
  // the RAM port, which follows the equalizer's issue, never reaches the
  // queue pointers
  reg  [ 1:0] front_count_reg;
  reg  [49:0] front_first_reg;
  reg  [49:0] front_second_reg;
  wire        front_done;

  wire        front_valid = (front_count_reg != 2'd0);
  wire        front_token = front_first_reg[49];
  wire        front_use = front_first_reg[48];
  wire        front_bank = front_first_reg[47];
  wire [ 2:0] front_sub = front_first_reg[46:44];
  wire [11:0] front_sc = front_first_reg[43:32];
  wire [31:0] front_raw = front_first_reg[31:0];

  assign head_pop = head_valid & (front_count_reg != 2'd2);

  wire front_load_first = head_pop & ((front_count_reg == 2'd0) | ((front_count_reg == 2'd1) & front_done));
  wire front_load_second = head_pop & (front_count_reg == 2'd1) & !front_done;
  wire front_shift = front_done & (front_count_reg == 2'd2);

  always @(posedge clk) begin
    if (!rst_n) front_count_reg <= 2'd0;
    else front_count_reg <= front_count_reg + {1'b0, head_pop} - {1'b0, front_done};
  end

  always @(posedge clk) begin
    if (front_shift) front_first_reg <= front_second_reg;
    else if (front_load_first) front_first_reg <= head;
    if (front_load_second) front_second_reg <= head;
  end

  // --------------------------------------------------------------------------
  // Reads once the pilot's sub-bank has passed
  // --------------------------------------------------------------------------
  reg [3:0] in_flight_reg;
  reg emit_reg;

  wire want_read = front_valid & !front_token & front_use & !pending[{front_bank, front_sub[SUB_W-1:0]}];
  wire token_go = front_valid & front_token & (in_flight_reg == 4'd0) & !emit_reg;
  wire issued = want_read & ram_req_grant;

  assign ram_req_valid = want_read;
  assign ram_req_bank = front_bank;
  assign ram_req_sub = front_sub[SUB_W-1:0];
  assign ram_req_addr = front_sc[ADDR_W+1:2];

  // An erased symbol marks its pilots unused, and they leave without a read
  assign front_done = front_valid & (front_token ? token_go : (!front_use | issued));

  reg [2:0] read_valid_reg;
  reg [33:0] read_tag_reg[0:2];
  integer stage;

  always @(posedge clk) begin
    if (!rst_n) read_valid_reg <= 3'd0;
    else read_valid_reg <= {read_valid_reg[1:0], issued};
  end

  always @(posedge clk) begin
    read_tag_reg[0] <= {front_sc[1:0], front_raw};
    for (stage = 1; stage < 3; stage = stage + 1) read_tag_reg[stage] <= read_tag_reg[stage-1];
  end

  // --------------------------------------------------------------------------
  // Terms: raw times the conjugate of the smoothed value, rounded by 256
  // --------------------------------------------------------------------------
  wire [VALUE_W-1:0] field = ram_rd_data[read_tag_reg[2][33:32]*VALUE_W+:VALUE_W];
  reg operand_valid_reg;
  reg signed [15:0] raw_i_reg;
  reg signed [15:0] raw_q_reg;
  reg signed [15:0] fit_i_reg;
  reg signed [15:0] fit_q_reg;

  always @(posedge clk) begin
    if (!rst_n) operand_valid_reg <= 1'b0;
    else operand_valid_reg <= read_valid_reg[2];
  end

  // Operands hold while no read returns
  always @(posedge clk) begin
    if (read_valid_reg[2]) begin
      raw_i_reg <= read_tag_reg[2][15:0];
      raw_q_reg <= read_tag_reg[2][31:16];
      fit_i_reg <= field[15:0];
      fit_q_reg <= field[PART_W+:16];
    end
  end

  reg product_valid_reg;
  reg signed [31:0] product_ii_reg;
  reg signed [31:0] product_qq_reg;
  reg signed [31:0] product_qi_reg;
  reg signed [31:0] product_iq_reg;

  always @(posedge clk) begin
    if (!rst_n) product_valid_reg <= 1'b0;
    else product_valid_reg <= operand_valid_reg;
  end

  always @(posedge clk) begin
    if (operand_valid_reg) begin
      product_ii_reg <= raw_i_reg * fit_i_reg;
      product_qq_reg <= raw_q_reg * fit_q_reg;
      product_qi_reg <= raw_q_reg * fit_i_reg;
      product_iq_reg <= raw_i_reg * fit_q_reg;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // Bit 7 rounds the term, the fraction bits below it are dropped
  wire signed [32:0] full_x = {product_ii_reg[31], product_ii_reg} + {product_qq_reg[31], product_qq_reg};
  wire signed [32:0] full_y = {product_qi_reg[31], product_qi_reg} - {product_iq_reg[31], product_iq_reg};
  /* verilator lint_on UNUSEDSIGNAL */

  reg term_valid_reg;
  reg signed [24:0] term_x_reg;
  reg signed [24:0] term_y_reg;
  reg term_round_x_reg;
  reg term_round_y_reg;

  always @(posedge clk) begin
    if (!rst_n) term_valid_reg <= 1'b0;
    else term_valid_reg <= product_valid_reg;
  end

  always @(posedge clk) begin
    if (product_valid_reg) begin
      term_x_reg       <= full_x[32:8];
      term_y_reg       <= full_y[32:8];
      term_round_x_reg <= full_x[7];
      term_round_y_reg <= full_y[7];
    end
  end

  // --------------------------------------------------------------------------
  // Sums per symbol
  // --------------------------------------------------------------------------
  reg signed  [36:0] sum_x_reg;
  reg signed  [36:0] sum_y_reg;

  // (v + 128) >> 8 is (v >> 8) plus bit 7 of v, which enters as the carry-in
  wire signed [36:0] sum_x_next = sum_x_reg + {{12{term_x_reg[24]}}, term_x_reg} + {36'd0, term_round_x_reg};
  wire signed [36:0] sum_y_next = sum_y_reg + {{12{term_y_reg[24]}}, term_y_reg} + {36'd0, term_round_y_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      in_flight_reg <= 4'd0;
      sum_x_reg     <= 37'sd0;
      sum_y_reg     <= 37'sd0;
      sums_valid    <= 1'b0;
      sums_x        <= 37'd0;
      sums_y        <= 37'd0;
      emit_reg      <= 1'b0;
    end else begin
      in_flight_reg <= in_flight_reg + {3'd0, issued} - {3'd0, term_valid_reg};
      sums_valid    <= 1'b0;
      emit_reg      <= 1'b0;
      if (term_valid_reg) begin
        sum_x_reg <= sum_x_next;
        sum_y_reg <= sum_y_next;
      end
      if (token_go) emit_reg <= 1'b1;
      if (emit_reg) begin
        sums_valid <= 1'b1;
        sums_x     <= sum_x_reg;
        sums_y     <= sum_y_reg;
        sum_x_reg  <= 37'sd0;
        sum_y_reg  <= 37'sd0;
      end
    end
  end

  assign busy = head_valid | front_valid | (in_flight_reg != 4'd0) | emit_reg | sums_valid;
  assign overflow = pilot_valid & !queue_ready;

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused = ^{field[VALUE_W-1:PART_W+16], field[PART_W-1:16], front_sub, front_sc[11]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
