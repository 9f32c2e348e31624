// ============================================================================
// mrx_fft_delay.v : fixed delay line in flops or RAM
// ============================================================================

module mrx_fft_delay #(
    parameter integer WIDTH   = 36,
    parameter integer DELAY   = 127,
    parameter integer USE_RAM = 0
) (
    input  wire             clk,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the RAM variant has a reset
    input  wire             rst_n,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [WIDTH-1:0] in_data,
    output wire [WIDTH-1:0] out_data
);

  generate
    if (DELAY == 0) begin : g_wire
      assign out_data = in_data;

    end else if (USE_RAM == 0) begin : g_flops
      reg [WIDTH-1:0] taps[0:DELAY-1];
      integer tap;

      always @(posedge clk) begin
        taps[0] <= in_data;
        for (tap = 1; tap < DELAY; tap = tap + 1) begin
          taps[tap] <= taps[tap-1];
        end
      end

      assign out_data = taps[DELAY-1];

    end else begin : g_ram
      // --------------------------------------------------------------------
      // Two samples per word, one port
      // --------------------------------------------------------------------
      // Even cycles write the pair collected in the previous two cycles and
      // odd cycles read the pair three words ahead. The read word lands on
      // an even cycle, and the output register adds the last clock of the
      // delay. DELAY must be odd and at least 7, and DELAY + 1 a power of two.
      localparam integer WORDS = (DELAY + 1) / 2;
      localparam integer WORD_ADDR_W = $clog2(WORDS);
      localparam integer COUNT_W = WORD_ADDR_W + 1;

      reg  [    COUNT_W-1:0] count_reg;
      reg  [      WIDTH-1:0] even_hold_reg;
      reg  [    2*WIDTH-1:0] word_reg;
      reg  [      WIDTH-1:0] out_reg;
      wire                   odd_cycle = count_reg[0];
      wire [WORD_ADDR_W-1:0] pair = count_reg[COUNT_W-1:1];
      wire [WORD_ADDR_W-1:0] write_addr = pair - 1'b1;
      wire [WORD_ADDR_W-1:0] read_addr = pair + {{(WORD_ADDR_W - 2) {1'b0}}, 2'd3};
      wire [    2*WIDTH-1:0] read_word;

      always @(posedge clk) begin
        if (!rst_n) count_reg <= {COUNT_W{1'b0}};
        else count_reg <= count_reg + 1'b1;
      end

      always @(posedge clk) begin
        if (!odd_cycle) even_hold_reg <= in_data;
        else word_reg <= {in_data, even_hold_reg};
      end

      mrx_ram_sp #(
          .DATA_W(2 * WIDTH),
          .DEPTH (WORDS),
          .ADDR_W(WORD_ADDR_W)
      ) u_ram (
          .clk   (clk),
          .enable(1'b1),
          .write (~odd_cycle),
          .addr  (odd_cycle ? read_addr : write_addr),
          .wdata (word_reg),
          .rdata (read_word)
      );

      // Even sample first
      always @(posedge clk) begin
        out_reg <= odd_cycle ? read_word[2*WIDTH-1:WIDTH] : read_word[WIDTH-1:0];
      end

      assign out_data = out_reg;
    end
  endgenerate

endmodule
