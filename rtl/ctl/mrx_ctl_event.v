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
  localparam integer DEFINED_EVENTS = 20;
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
  wire [NUM_GATES-1:0] gate_present;

  genvar present;
  generate
    for (present = 0; present < NUM_GATES; present = present + 1) begin : g_present
      localparam integer FE_LANE = present - `MRX_GATE_FE_LANE0;
      localparam integer CP_LANE = present - `MRX_GATE_CP_LANE0;
      localparam ABSENT = (FE_LANE >= NUM_ANT && FE_LANE < LANES) ||
          (CP_LANE >= NUM_ANT && CP_LANE < LANES);
      assign gate_present[present] = !ABSENT;
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Status, mask and interrupt
  // --------------------------------------------------------------------------
  reg  [DEFINED_EVENTS-1:0] status_reg;
  reg  [DEFINED_EVENTS-1:0] mask_reg;
  reg                       irq_reg;
  reg  [     NUM_GATES-1:0] gate_reg;

  wire                      status_clear = wr_en & (wr_addr == EVENT_STATUS_ADDR);
  wire                      mask_write = wr_en & (wr_addr == EVENT_MASK_ADDR);
  wire                      event_clear = wr_en & (wr_addr == COUNTER_CLEAR_ADDR) & wr_data[0];
  wire                      gate_clear = wr_en & (wr_addr == COUNTER_CLEAR_ADDR) & wr_data[1];

  // An event in the same cycle as its write-one-to-clear leaves the bit set
  always @(posedge clk) begin
    if (!rst_n) begin
      status_reg <= {DEFINED_EVENTS{1'b0}};
      mask_reg   <= {DEFINED_EVENTS{1'b0}};
      irq_reg    <= 1'b0;
      gate_reg   <= {NUM_GATES{1'b0}};
    end else begin
      status_reg <= (status_reg & ~({DEFINED_EVENTS{status_clear}} &
          wr_data[DEFINED_EVENTS-1:0])) | events[DEFINED_EVENTS-1:0];
      if (mask_write) mask_reg <= wr_data[DEFINED_EVENTS-1:0];
      irq_reg  <= |(status_reg & mask_reg);
      gate_reg <= gate_en & gate_present;
    end
  end

  assign irq = irq_reg;

  // Events 20 to 31 and absent lanes keep no state
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_bits = ^{events[NUM_EVENTS-1:DEFINED_EVENTS], wr_data[31:DEFINED_EVENTS], gate_reg};
  /* verilator lint_on UNUSEDSIGNAL */

  // --------------------------------------------------------------------------
  // Counters
  // --------------------------------------------------------------------------
  // Undefined events and absent lanes keep no counter and read zero
  wire [32*NUM_EVENTS-1:0] event_counts;
  wire [32*NUM_GATES-1:0] gate_counts;

  genvar count;
  generate
    for (count = 0; count < NUM_EVENTS; count = count + 1) begin : g_event_count
      if (count < DEFINED_EVENTS) begin : g_held
        reg [31:0] count_reg;

        // A clear and an event in the same cycle leave the counter at one
        always @(posedge clk) begin
          if (!rst_n) count_reg <= 32'd0;
          else if (event_clear) count_reg <= {31'd0, events[count]};
          else if (events[count]) count_reg <= count_reg + 32'd1;
        end

        assign event_counts[32*count+:32] = count_reg;
      end else begin : g_none
        assign event_counts[32*count+:32] = 32'd0;
      end
    end

    for (count = 0; count < NUM_GATES; count = count + 1) begin : g_gate_count
      localparam integer FE_LANE = count - `MRX_GATE_FE_LANE0;
      localparam integer CP_LANE = count - `MRX_GATE_CP_LANE0;
      localparam ABSENT = (FE_LANE >= NUM_ANT && FE_LANE < LANES) ||
          (CP_LANE >= NUM_ANT && CP_LANE < LANES);
      if (!ABSENT) begin : g_held
        reg [31:0] count_reg;

        always @(posedge clk) begin
          if (!rst_n) count_reg <= 32'd0;
          else if (gate_clear) count_reg <= {31'd0, gate_reg[count]};
          else if (gate_reg[count]) count_reg <= count_reg + 32'd1;
        end

        assign gate_counts[32*count+:32] = count_reg;
      end else begin : g_none
        assign gate_counts[32*count+:32] = 32'd0;
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Read port
  // --------------------------------------------------------------------------
  wire [4:0] count_index = rd_addr[6:2];

  always @(*) begin
    rd_hit  = 1'b1;
    rd_data = 32'd0;
    if (rd_addr == EVENT_STATUS_ADDR) begin
      rd_data[DEFINED_EVENTS-1:0] = status_reg;
    end else if (rd_addr == EVENT_MASK_ADDR) begin
      rd_data[DEFINED_EVENTS-1:0] = mask_reg;
    end else if (rd_addr == COUNTER_CLEAR_ADDR) begin
      rd_data = 32'd0;
    end else if (rd_addr[23:7] == EVENT_COUNT_BASE[23:7] && rd_addr[1:0] == 2'd0) begin
      rd_data = event_counts[32*count_index+:32];
    end else if (rd_addr[23:7] == GATE_COUNT_BASE[23:7] && rd_addr[1:0] == 2'd0 &&
                 count_index <= LAST_GATE) begin
      rd_data = gate_counts[32*count_index+:32];
    end else begin
      rd_hit = 1'b0;
    end
  end

endmodule
