// ============================================================================
// mrx_fifo_once_harness.sv : exactly-once proof harness for mrx_fifo
// ============================================================================

module mrx_fifo_once_harness (
    input wire       clk,
    input wire       s_valid,
    input wire [7:0] s_data,
    input wire       m_ready,
    input wire       track_now
);

  localparam integer DATA_W = 8;
  localparam integer DEPTH = 4;
  localparam integer LEVEL_W = 3;

  // --------------------------------------------------------------------------
  // Reset in the first cycle
  // --------------------------------------------------------------------------
  reg  init_reg = 1'b1;
  wire rst_n = ~init_reg;

  always @(posedge clk) init_reg <= 1'b0;

  // --------------------------------------------------------------------------
  // Design under proof
  // --------------------------------------------------------------------------
  wire               s_ready;
  wire               m_valid;
  wire [ DATA_W-1:0] m_data;
  wire [LEVEL_W-1:0] level;

  mrx_fifo #(
      .DATA_W (DATA_W),
      .DEPTH  (DEPTH),
      .LEVEL_W(LEVEL_W)
  ) u_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_valid),
      .s_ready(s_ready),
      .s_data (s_data),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (m_data),
      .level  (level)
  );

  // --------------------------------------------------------------------------
  // Reference occupancy and one tracked word
  // --------------------------------------------------------------------------
  wire               push = s_valid & s_ready;
  wire               pop = m_valid & m_ready;

  reg  [LEVEL_W-1:0] count_reg;
  reg                tracked_reg;
  reg                done_reg;
  reg  [ DATA_W-1:0] tracked_data_reg;
  reg  [LEVEL_W-1:0] ahead_reg;

  wire [LEVEL_W-1:0] ahead_at_push = count_reg - {{(LEVEL_W - 1) {1'b0}}, pop};
  wire               tracked_pop = tracked_reg & pop & (ahead_reg == {LEVEL_W{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg <= {LEVEL_W{1'b0}};
      tracked_reg <= 1'b0;
      done_reg <= 1'b0;
      ahead_reg <= {LEVEL_W{1'b0}};
      tracked_data_reg <= {DATA_W{1'b0}};
    end else begin
      count_reg <= count_reg + {{(LEVEL_W - 1) {1'b0}}, push} - {{(LEVEL_W - 1) {1'b0}}, pop};
      if (tracked_pop) begin
        tracked_reg <= 1'b0;
        done_reg <= 1'b1;
      end else if (tracked_reg && pop) begin
        ahead_reg <= ahead_reg - 1'b1;
      end
      if (push && track_now && !tracked_reg && !done_reg) begin
        tracked_reg <= 1'b1;
        tracked_data_reg <= s_data;
        ahead_reg <= ahead_at_push;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Output held while stalled
  // --------------------------------------------------------------------------
  reg                stalled_reg;
  reg  [ DATA_W-1:0] stalled_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      stalled_reg <= 1'b0;
      stalled_data_reg <= {DATA_W{1'b0}};
    end else begin
      stalled_reg <= m_valid & ~m_ready;
      stalled_data_reg <= m_data;
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n) begin
      // AXI-Stream stability of the output, which is the LLR port's
      if (stalled_reg) assert (m_valid && m_data == stalled_data_reg);

      // Nothing is invented or lost
      assert (level == count_reg);
      assert (m_valid == (count_reg != {LEVEL_W{1'b0}}));
      assert (s_ready == (count_reg != DEPTH[LEVEL_W-1:0]));

      // The tracked word stays inside and leaves once, with its data
      if (tracked_reg) assert (ahead_reg < count_reg);
      if (tracked_pop) assert (m_data == tracked_data_reg);
      if (done_reg) assert (!tracked_reg);
    end
  end

endmodule
