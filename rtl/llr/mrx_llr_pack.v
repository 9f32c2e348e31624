// ============================================================================
// mrx_llr_pack.v : packs LLR bytes of a packet into 64-bit beats
// ============================================================================

module mrx_llr_pack (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        in_valid,
    output wire        in_ready,
    input  wire [63:0] in_llr,
    input  wire [ 3:0] in_count,
    input  wire        in_last,
    input  wire [31:0] in_user,
    input  wire        in_bank,
    output wire        out_valid,
    input  wire        out_ready,
    output wire [63:0] out_data,
    output wire [ 7:0] out_keep,
    output wire        out_last,
    output wire [31:0] out_user,
    output wire        out_bank,
    output wire        busy
);

  localparam integer BUF_W = 128;

  // Bytes at and above count are always zero, so new bytes are ORed in
  reg [BUF_W-1:0] buffer_reg;
  reg [4:0] count_reg;
  reg flush_reg;
  reg [31:0] user_reg;
  reg bank_reg;

  // --------------------------------------------------------------------------
  // Beat out
  // --------------------------------------------------------------------------
  // An entry of eight LLRs that finds the buffer empty leaves as a beat in
  // its own cycle, when the output can take it
  wire full_beat = count_reg >= 5'd8;
  wire emit = full_beat || (flush_reg && (count_reg != 5'd0));
  wire emit_last = flush_reg && (count_reg <= 5'd8);
  wire [3:0] emit_count = full_beat ? 4'd8 : count_reg[3:0];
  wire fire = emit && out_ready;
  wire             pass = in_valid && rst_n && (count_reg == 5'd0) && !flush_reg && (in_count == 4'd8) && out_ready;

  assign out_valid = emit || pass;
  assign out_data  = pass ? in_llr : buffer_reg[63:0];
  assign out_keep  = (full_beat || pass) ? 8'hff : ((8'd1 << emit_count) - 8'd1);
  assign out_last  = pass ? in_last : emit_last;
  assign out_user  = pass ? in_user : user_reg;
  assign out_bank  = pass ? in_bank : bank_reg;

  // --------------------------------------------------------------------------
  // Entry in
  // --------------------------------------------------------------------------
  wire [      4:0] count_after = fire ? (count_reg - {1'b0, emit_count}) : count_reg;
  wire             flush_after = flush_reg && !(fire && emit_last);
  wire [BUF_W-1:0] buffer_after = fire ? (buffer_reg >> 64) : buffer_reg;
  wire             take = in_valid && in_ready;
  wire             store = take && !pass;
  wire [BUF_W-1:0] entry_shifted = {64'd0, in_llr} << {count_after[3:0], 3'b000};

  assign in_ready = rst_n && !flush_after && (count_after <= 5'd8);

  always @(posedge clk) begin
    if (!rst_n) begin
      buffer_reg <= {BUF_W{1'b0}};
      count_reg  <= 5'd0;
      flush_reg  <= 1'b0;
    end else begin
      buffer_reg <= store ? (buffer_after | entry_shifted) : buffer_after;
      count_reg  <= count_after + (store ? {1'b0, in_count} : 5'd0);
      flush_reg  <= flush_after || (store && in_last);
    end
  end

  always @(posedge clk) begin
    if (store) begin
      user_reg <= in_user;
      bank_reg <= in_bank;
    end
  end

  assign busy = (count_reg != 5'd0) || flush_reg;

endmodule
