// ============================================================================
// mrx_sync2.v : two-flop level synchronizer
// ============================================================================

module mrx_sync2 #(
    parameter integer       WIDTH       = 1,
    parameter         [0:0] RESET_VALUE = 1'b0
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire [WIDTH-1:0] data_in,
    output wire [WIDTH-1:0] data_out
);

  reg [WIDTH-1:0] stage1_reg;
  reg [WIDTH-1:0] stage2_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      stage1_reg <= {WIDTH{RESET_VALUE}};
      stage2_reg <= {WIDTH{RESET_VALUE}};
    end else begin
      stage1_reg <= data_in;
      stage2_reg <= stage1_reg;
    end
  end

  assign data_out = stage2_reg;

endmodule
