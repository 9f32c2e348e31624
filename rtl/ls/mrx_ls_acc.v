// ============================================================================
// mrx_ls_acc.v : clearable sum of rounded CPE terms
// ============================================================================

module mrx_ls_acc #(
    parameter integer WIDTH  = 37,
    parameter integer TERM_W = 25,
    parameter integer SIGNED = 0
) (
    input  wire              clk,
    input  wire              load,
    input  wire              clear,
    input  wire              add,
    input  wire [TERM_W-1:0] term,
    input  wire              carry,
    output wire [ WIDTH-1:0] sum_next,
    output wire [ WIDTH-1:0] sum
);

  reg  [WIDTH-1:0] sum_reg;

  wire             extension = (SIGNED != 0) & term[TERM_W-1];
  wire [WIDTH-1:0] base = clear ? {WIDTH{1'b0}} : sum_reg;
  wire [WIDTH-1:0] addend = add ? {{(WIDTH - TERM_W) {extension}}, term} : {WIDTH{1'b0}};

  // (v + 128) >> 8 is (v >> 8) plus bit 7 of v, which enters as the carry-in
  assign sum_next = base + addend + {{(WIDTH - 1) {1'b0}}, add & carry};
  assign sum = sum_reg;

  always @(posedge clk) begin
    if (load) sum_reg <= sum_next;
  end

endmodule
