// ============================================================================
// mrx_ffit_ml_accumulate.v : preamble word assembly and read-modify-write
// ============================================================================

module mrx_ffit_ml_accumulate #(
    parameter integer SUB_W  = 3,
    parameter integer ADDR_W = 10,
    parameter integer WORD_W = 152
) (
    input  wire              clk,
    input  wire              rst_n,
    // ramped pilots and frame ends
    input  wire              x_valid,
    input  wire              x_first,
    input  wire              x_bank,
    input  wire              x_flush,
    input  wire              x_trigger,
    input  wire [       2:0] x_sub,
    input  wire [      11:0] x_sc,
    input  wire [      31:0] ramped,
    // accumulation port
    output wire              acc_req_valid,
    output wire              acc_req_write,
    output wire              acc_req_bank,
    output wire [ SUB_W-1:0] acc_req_sub,
    output wire [ADDR_W-1:0] acc_req_addr,
    output wire [WORD_W-1:0] acc_req_wdata,
    input  wire [WORD_W-1:0] acc_rd_data,
    // pass requests
    output reg               trigger_valid,
    output reg               trigger_bank,
    output reg  [ SUB_W-1:0] trigger_sub,
    // observation
    output wire              busy,
    output wire              overflow
);

  localparam integer VALUE_W = WORD_W / 4;
  localparam integer PART_W = VALUE_W / 2;
  localparam integer RMW_W = 7 + ADDR_W + WORD_W;

  // --------------------------------------------------------------------------
  // Word assembly: pilots of one four-subcarrier word
  // --------------------------------------------------------------------------
  reg               word_valid_reg;
  reg  [ADDR_W-1:0] word_addr_reg;
  reg  [WORD_W-1:0] word_values_reg;
  reg  [       2:0] word_sub_reg;
  reg               word_first_reg;
  reg               word_bank_reg;
  wire [ADDR_W-1:0] x_addr = x_sc[ADDR_W+1:2];
  wire              word_change = word_valid_reg & (!x_flush) &
      ((x_addr != word_addr_reg) | (x_sub != word_sub_reg));
  wire [VALUE_W-1:0] x_field = {
    {(PART_W - 16) {ramped[31]}}, ramped[31:16], {(PART_W - 16) {ramped[15]}}, ramped[15:0]
  };
  wire              push_word = x_valid & (word_change | (x_flush & (word_valid_reg | x_trigger)));
  wire [ RMW_W-1:0] push_entry = {
    word_valid_reg, x_flush & x_trigger, word_first_reg, word_valid_reg ? word_bank_reg : x_bank,
    word_valid_reg ? word_sub_reg : x_sub,
    word_addr_reg, word_values_reg
  };
  wire              rmw_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      word_valid_reg <= 1'b0;
    end else if (x_valid) begin
      word_valid_reg <= !x_flush;
    end
  end

  always @(posedge clk) begin
    if (x_valid && !x_flush) begin
      word_addr_reg  <= x_addr;
      word_sub_reg   <= x_sub;
      word_first_reg <= x_first;
      word_bank_reg  <= x_bank;
      if (word_change || !word_valid_reg) begin
        word_values_reg <= {WORD_W{1'b0}};
        word_values_reg[x_sc[1:0]*VALUE_W+:VALUE_W] <= x_field;
      end else begin
        word_values_reg[x_sc[1:0]*VALUE_W+:VALUE_W] <= x_field;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Read-modify-write: reads on even cycles, write-backs on odd cycles
  // --------------------------------------------------------------------------
  wire                     rmw_valid;
  wire [RMW_W-1:0] rmw_head;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [              3:0] rmw_level;
  /* verilator lint_on UNUSEDSIGNAL */
  reg                      parity_reg;

  mrx_fifo #(
      .DATA_W (RMW_W),
      .DEPTH  (8),
      .LEVEL_W(4)
  ) u_rmw (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(push_word),
      .s_ready(rmw_ready),
      .s_data (push_entry),
      .m_valid(rmw_valid),
      .m_ready(!parity_reg),
      .m_data (rmw_head),
      .level  (rmw_level)
  );

  wire rmw_pop = rmw_valid & !parity_reg;
  reg [4:0] stage_valid_reg;
  reg [RMW_W-1:0] stage_entry_reg[0:4];
  reg [WORD_W-1:0] sum_values;
  integer field;

  always @(posedge clk) begin
    if (!rst_n) begin
      parity_reg      <= 1'b0;
      stage_valid_reg <= 5'd0;
    end else begin
      parity_reg      <= !parity_reg;
      stage_valid_reg <= {stage_valid_reg[3:0], rmw_pop};
    end
  end

  // Sum of the stored word and the new values, I and Q apart
  always @(*) begin
    for (field = 0; field < 8; field = field + 1) begin
      sum_values[field*PART_W+:PART_W] = stage_entry_reg[2][RMW_W-3] ?
          stage_entry_reg[2][field*PART_W+:PART_W] :
          stage_entry_reg[2][field*PART_W+:PART_W] + acc_rd_data[field*PART_W+:PART_W];
    end
  end

  always @(posedge clk) begin
    stage_entry_reg[0] <= rmw_head;
    stage_entry_reg[1] <= stage_entry_reg[0];
    stage_entry_reg[2] <= stage_entry_reg[1];
    stage_entry_reg[3] <= {stage_entry_reg[2][RMW_W-1:WORD_W], sum_values};
    stage_entry_reg[4] <= stage_entry_reg[3];
  end

  wire               head_word = rmw_head[RMW_W-1];
  wire               head_first_word = rmw_head[RMW_W-3];
  wire [RMW_W-1:0] write_entry = stage_entry_reg[4];
  wire               write_word = stage_valid_reg[4] & write_entry[RMW_W-1];

  assign acc_req_valid = (rmw_pop & head_word & !head_first_word) | write_word;
  assign acc_req_write = !(rmw_pop & head_word & !head_first_word);
  assign acc_req_bank  = acc_req_write ? write_entry[ADDR_W+WORD_W+3] : rmw_head[ADDR_W+WORD_W+3];
  assign acc_req_sub   = acc_req_write ? write_entry[ADDR_W+WORD_W+:SUB_W] : rmw_head[ADDR_W+WORD_W+:SUB_W];
  assign acc_req_addr  = acc_req_write ? write_entry[WORD_W+:ADDR_W] : rmw_head[WORD_W+:ADDR_W];
  assign acc_req_wdata = write_entry[WORD_W-1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      trigger_valid <= 1'b0;
      trigger_bank  <= 1'b0;
      trigger_sub   <= {SUB_W{1'b0}};
    end else begin
      trigger_valid <= stage_valid_reg[4] & write_entry[RMW_W-2];
      trigger_bank  <= write_entry[ADDR_W+WORD_W+3];
      trigger_sub   <= write_entry[ADDR_W+WORD_W+:SUB_W];
    end
  end

  assign busy     = word_valid_reg | rmw_valid | (|stage_valid_reg) | trigger_valid;
  assign overflow = push_word & !rmw_ready;

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused = ^{rmw_level, x_sc[11]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
