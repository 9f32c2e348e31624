// ============================================================================
// mrx_lzc.v : leading-zero count
// ============================================================================

module mrx_lzc #(
    parameter integer WIDTH   = 32,
    parameter integer COUNT_W = $clog2(WIDTH + 1)
) (
    input  wire [  WIDTH-1:0] value,
    output reg  [COUNT_W-1:0] count,
    output wire               zero
);

  integer bit_index;
  reg     found;

  // Priority scan from the MSB
  always @(*) begin
    count = WIDTH[COUNT_W-1:0];
    found = 1'b0;
    for (bit_index = WIDTH - 1; bit_index >= 0; bit_index = bit_index - 1) begin
      if (!found && value[bit_index]) begin
        count = WIDTH[COUNT_W-1:0] - 1'b1 - bit_index[COUNT_W-1:0];
        found = 1'b1;
      end
    end
  end

  assign zero = ~|value;

endmodule
