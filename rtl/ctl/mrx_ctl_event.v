// ============================================================================
// mrx_ctl_event.v : event status, interrupt, event and gate counters
// ============================================================================

`include "mrx_defs.vh"

module mrx_ctl_event #(
    parameter integer NUM_ANT = 4
) (
    input wire clk,
    input wire rst_n,

    input wire [`MRX_NUM_EVENTS-1:0] events,
    input wire [ `MRX_NUM_GATES-1:0] gate_en,

    // Register access
    input  wire                    wr_en,
    input  wire [`MRX_PADDR_W-1:0] wr_addr,
    input  wire [            31:0] wr_data,
    input  wire [`MRX_PADDR_W-1:0] rd_addr,
    output reg  [            31:0] rd_data,
    output reg                     rd_hit,

    output wire irq
);

  localparam integer NUM_EVENTS = `MRX_NUM_EVENTS;
  localparam integer NUM_GATES = `MRX_NUM_GATES;
  localparam integer LANES = 4;
  localparam [4:0] LAST_GATE = 5'd19;

  localparam [`MRX_PADDR_W-1:0] EVENT_STATUS_ADDR = 24'h000020;
  localparam [`MRX_PADDR_W-1:0] EVENT_MASK_ADDR = 24'h000024;
  localparam [`MRX_PADDR_W-1:0] COUNTER_CLEAR_ADDR = 24'h000028;
  localparam [`MRX_PADDR_W-1:0] EVENT_COUNT_BASE = 24'h000100;
  localparam [`MRX_PADDR_W-1:0] GATE_COUNT_BASE = 24'h000180;

  // --------------------------------------------------------------------------
  // Gates present in this build
  // --------------------------------------------------------------------------
  reg [NUM_GATES-1:0] gate_present;
  integer lane;

  always @(*) begin
    gate_present = {NUM_GATES{1'b1}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (lane >= NUM_ANT) begin
        gate_present[`MRX_GATE_FE_LANE0+lane] = 1'b0;
        gate_present[`MRX_GATE_CP_LANE0+lane] = 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Status, mask and interrupt
  // --------------------------------------------------------------------------
  reg  [NUM_EVENTS-1:0] status_reg;
  reg  [NUM_EVENTS-1:0] mask_reg;
  reg                   irq_reg;
  reg  [ NUM_GATES-1:0] gate_reg;

  wire                  status_clear = wr_en & (wr_addr == EVENT_STATUS_ADDR);
  wire                  mask_write = wr_en & (wr_addr == EVENT_MASK_ADDR);
  wire                  event_clear = wr_en & (wr_addr == COUNTER_CLEAR_ADDR) & wr_data[0];
  wire                  gate_clear = wr_en & (wr_addr == COUNTER_CLEAR_ADDR) & wr_data[1];

  // An event in the same cycle as its write-one-to-clear leaves the bit set
  always @(posedge clk) begin
    if (!rst_n) begin
      status_reg <= {NUM_EVENTS{1'b0}};
      mask_reg   <= {NUM_EVENTS{1'b0}};
      irq_reg    <= 1'b0;
      gate_reg   <= {NUM_GATES{1'b0}};
    end else begin
      status_reg <= (status_reg & ~({NUM_EVENTS{status_clear}} & wr_data)) | events;
      if (mask_write) mask_reg <= wr_data;
      irq_reg  <= |(status_reg & mask_reg);
      gate_reg <= gate_en & gate_present;
    end
  end

  assign irq = irq_reg;

  // --------------------------------------------------------------------------
  // Counters
  // --------------------------------------------------------------------------
  reg [31:0] event_count_reg[0:NUM_EVENTS-1];
  reg [31:0] gate_count_reg [ 0:NUM_GATES-1];
  integer e, g;

  // A clear and an event in the same cycle leave the counter at one
  always @(posedge clk) begin
    if (!rst_n) begin
      for (e = 0; e < NUM_EVENTS; e = e + 1) event_count_reg[e] <= 32'd0;
    end else begin
      for (e = 0; e < NUM_EVENTS; e = e + 1) begin
        if (event_clear) event_count_reg[e] <= {31'd0, events[e]};
        else if (events[e]) event_count_reg[e] <= event_count_reg[e] + 32'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (g = 0; g < NUM_GATES; g = g + 1) gate_count_reg[g] <= 32'd0;
    end else begin
      for (g = 0; g < NUM_GATES; g = g + 1) begin
        if (gate_clear) gate_count_reg[g] <= {31'd0, gate_reg[g]};
        else if (gate_reg[g]) gate_count_reg[g] <= gate_count_reg[g] + 32'd1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Read port
  // --------------------------------------------------------------------------
  wire [4:0] count_index = rd_addr[6:2];

  always @(*) begin
    rd_hit  = 1'b1;
    rd_data = 32'd0;
    if (rd_addr == EVENT_STATUS_ADDR) begin
      rd_data = status_reg;
    end else if (rd_addr == EVENT_MASK_ADDR) begin
      rd_data = mask_reg;
    end else if (rd_addr == COUNTER_CLEAR_ADDR) begin
      rd_data = 32'd0;
    end else if (rd_addr[23:7] == EVENT_COUNT_BASE[23:7] && rd_addr[1:0] == 2'd0) begin
      rd_data = event_count_reg[count_index];
    end else if (rd_addr[23:7] == GATE_COUNT_BASE[23:7] && rd_addr[1:0] == 2'd0 &&
                 count_index <= LAST_GATE) begin
      rd_data = gate_count_reg[count_index];
    end else begin
      rd_hit = 1'b0;
    end
  end

endmodule
