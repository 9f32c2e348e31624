// ============================================================================
// mrx_ctl_regs.v : register access engine and control register
// ============================================================================

`include "mrx_defs.vh"

module mrx_ctl_regs #(
    parameter integer NUM_ANT      = 4,
    parameter integer NUM_LAYER    = 2,
    parameter integer FFT_LOG2_MAX = 12
) (
    input wire clk,
    input wire rst_n,

    // Bridge
    input  wire                    req_valid,
    input  wire [`MRX_PADDR_W-1:0] req_addr,
    input  wire                    req_write,
    input  wire [            31:0] req_wdata,
    input  wire                    req_strb_ok,
    output reg                     rsp_valid,
    output reg  [            31:0] rsp_rdata,
    output reg                     rsp_error,

    // Local register bus
    output wire                    wr_en,
    output wire [`MRX_PADDR_W-1:0] wr_addr,
    output wire [            31:0] wr_data,
    output wire [`MRX_PADDR_W-1:0] rd_addr,
    input  wire [            31:0] frame_rd_data,
    input  wire                    frame_rd_hit,
    input  wire                    frame_wr_error,
    input  wire [            31:0] event_rd_data,
    input  wire                    event_rd_hit,
    input  wire [            31:0] power_rd_data,
    input  wire                    power_rd_hit,
    input  wire [            31:0] dma_rd_data,
    input  wire                    dma_rd_hit,
    input  wire [            31:0] unit_rd_data,
    input  wire                    unit_rd_hit,

    // Status sources
    input wire       committed,
    input wire       running,
    input wire       active_bank,
    input wire [7:0] frame_count,
    input wire [1:0] bank_busy,
    input wire [1:0] bank_busy_now,
    input wire [9:0] inflight0,
    input wire [9:0] inflight1,
    input wire [8:0] lead_skip0,
    input wire [8:0] lead_skip1,
    input wire       sync_lost,

    // Control outputs
    output wire frame_enable,

    // Table bus
    output reg                        tbl_req_valid,
    output wire                       tbl_req_write,
    output wire                       tbl_req_bank,
    output wire [  `MRX_TBL_ID_W-1:0] tbl_req_id,
    output wire [`MRX_TBL_ADDR_W-1:0] tbl_req_addr,
    output wire [               31:0] tbl_req_wdata,
    input  wire                       tbl_rsp_valid,
    input  wire [               31:0] tbl_rsp_rdata,

    // Schedule table
    output reg         sched_valid,
    output wire        sched_hold,
    input  wire        sched_granted,
    output wire        sched_write,
    output wire        sched_bank,
    output wire [ 7:0] sched_index,
    output wire [15:0] sched_wdata,
    input  wire        sched_done,
    input  wire [15:0] sched_rdata
);

  // --------------------------------------------------------------------------
  // Address map
  // --------------------------------------------------------------------------
  localparam [`MRX_PADDR_W-1:0] ID_ADDR = 24'h000000;
  localparam [`MRX_PADDR_W-1:0] VERSION_ADDR = 24'h000004;
  localparam [`MRX_PADDR_W-1:0] BUILD_ADDR = 24'h000008;
  localparam [`MRX_PADDR_W-1:0] CONTROL_ADDR = 24'h000010;
  localparam [`MRX_PADDR_W-1:0] STATUS_ADDR = 24'h000014;
  localparam [`MRX_PADDR_W-1:0] INFLIGHT_ADDR = 24'h000018;
  localparam [`MRX_PADDR_W-1:0] SCHED_LEAD_ADDR = 24'h00001C;

  localparam [31:0] ID_VALUE = 32'h4D52_5800;
  localparam [31:0] VERSION_VALUE = 32'h0001_0000;
  localparam [31:0] BUILD_VALUE = {20'd0, FFT_LOG2_MAX[3:0], NUM_LAYER[3:0], NUM_ANT[3:0]};

  localparam [4:0] TABLE_TIMEOUT = 5'd16;

  // --------------------------------------------------------------------------
  // Access engine
  // --------------------------------------------------------------------------
  localparam [2:0] S_IDLE = 3'd0;
  localparam [2:0] S_EXEC = 3'd1;
  localparam [2:0] S_TABLE = 3'd2;
  localparam [2:0] S_SCHED = 3'd3;

  reg [2:0] state_reg;
  reg [4:0] timer_reg;
  reg sched_issued_reg;

  wire is_table = req_addr[23];
  wire table_bank = req_addr[22];
  wire [5:0] table_id = req_addr[21:16];
  wire [13:0] table_index = req_addr[15:2];
  wire is_sched = (table_id == `MRX_TBL_SCHED);
  wire aligned = (req_addr[1:0] == 2'd0);

  wire exec = (state_reg == S_EXEC);
  wire own_hit;
  wire [31:0] own_rd_data;
  wire        mapped = aligned & (own_hit | frame_rd_hit | event_rd_hit | power_rd_hit | dma_rd_hit |
      unit_rd_hit);
  wire table_refused = req_write & bank_busy_now[table_bank];
  wire sched_range = (table_index[13:8] == 6'd0);

  assign wr_en   = exec & ~is_table & req_write & req_strb_ok & mapped;
  assign wr_addr = req_addr;
  assign wr_data = req_wdata;
  assign rd_addr = req_addr;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg        <= S_IDLE;
      timer_reg        <= 5'd0;
      rsp_valid        <= 1'b0;
      rsp_error        <= 1'b0;
      tbl_req_valid    <= 1'b0;
      sched_valid      <= 1'b0;
      sched_issued_reg <= 1'b0;
    end else begin
      rsp_valid     <= 1'b0;
      rsp_error     <= 1'b0;
      tbl_req_valid <= 1'b0;

      case (state_reg)
        S_IDLE: begin
          if (req_valid) state_reg <= S_EXEC;
        end

        S_EXEC: begin
          state_reg <= S_IDLE;
          if (!req_strb_ok) begin
            rsp_valid <= 1'b1;
            rsp_error <= 1'b1;
          end else if (is_table) begin
            if (!aligned || table_refused || (is_sched && !sched_range)) begin
              rsp_valid <= 1'b1;
              rsp_error <= 1'b1;
            end else begin
              tbl_req_valid <= 1'b1;
              timer_reg     <= 5'd0;
              if (is_sched) begin
                sched_valid      <= 1'b1;
                sched_issued_reg <= 1'b0;
                state_reg        <= S_SCHED;
              end else begin
                state_reg <= S_TABLE;
              end
            end
          end else begin
            rsp_valid <= 1'b1;
            rsp_error <= ~mapped | (req_write & frame_wr_error);
          end
        end

        S_TABLE: begin
          timer_reg <= timer_reg + 5'd1;
          if (tbl_rsp_valid) begin
            rsp_valid <= 1'b1;
            state_reg <= S_IDLE;
          end else if (timer_reg == TABLE_TIMEOUT - 5'd1) begin
            rsp_valid <= 1'b1;
            rsp_error <= 1'b1;
            state_reg <= S_IDLE;
          end
        end

        // A write still waiting for the RAM is refused if its bank has
        // become busy meanwhile
        S_SCHED: begin
          if (sched_granted) sched_issued_reg <= 1'b1;
          if (sched_done) begin
            sched_valid <= 1'b0;
            rsp_valid   <= 1'b1;
            state_reg   <= S_IDLE;
          end else if (sched_hold && !sched_issued_reg) begin
            sched_valid <= 1'b0;
            rsp_valid   <= 1'b1;
            rsp_error   <= 1'b1;
            state_reg   <= S_IDLE;
          end
        end

        default: state_reg <= S_IDLE;
      endcase
    end
  end

  // Response data
  always @(posedge clk) begin
    if (exec) begin
      if (own_hit) rsp_rdata <= own_rd_data;
      else if (frame_rd_hit) rsp_rdata <= frame_rd_data;
      else if (power_rd_hit) rsp_rdata <= power_rd_data;
      else if (dma_rd_hit) rsp_rdata <= dma_rd_data;
      else if (unit_rd_hit) rsp_rdata <= unit_rd_data;
      else rsp_rdata <= event_rd_data;
    end else if (state_reg == S_TABLE && tbl_rsp_valid) begin
      rsp_rdata <= req_write ? 32'd0 : tbl_rsp_rdata;
    end else if (state_reg == S_SCHED && sched_done) begin
      rsp_rdata <= req_write ? 32'd0 : {16'd0, sched_rdata};
    end
  end

  assign tbl_req_write = req_write;
  assign tbl_req_bank  = table_bank;
  assign tbl_req_id    = table_id;
  assign tbl_req_addr  = table_index;
  assign tbl_req_wdata = req_wdata;

  assign sched_hold    = req_write & bank_busy_now[table_bank];
  assign sched_write   = req_write;
  assign sched_bank    = table_bank;
  assign sched_index   = table_index[7:0];
  assign sched_wdata   = req_wdata[15:0];

  // --------------------------------------------------------------------------
  // Control register
  // --------------------------------------------------------------------------
  reg  frame_enable_reg;
  reg  lost_continue_reg;

  wire control_write = wr_en & (req_addr == CONTROL_ADDR);

  // Sync lost stops framing even against a CONTROL write in the same cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      frame_enable_reg  <= 1'b0;
      lost_continue_reg <= 1'b0;
    end else begin
      if (control_write) lost_continue_reg <= wr_data[1];

      if (sync_lost && !lost_continue_reg) frame_enable_reg <= 1'b0;
      else if (control_write) frame_enable_reg <= wr_data[0];
    end
  end

  assign frame_enable = frame_enable_reg;

  // --------------------------------------------------------------------------
  // Own read port
  // --------------------------------------------------------------------------
  reg [31:0] own_data;
  reg        own_match;

  always @(*) begin
    own_match = 1'b1;
    own_data  = 32'd0;
    case (req_addr)
      ID_ADDR: own_data = ID_VALUE;
      VERSION_ADDR: own_data = VERSION_VALUE;
      BUILD_ADDR: own_data = BUILD_VALUE;
      CONTROL_ADDR: own_data = {30'd0, lost_continue_reg, frame_enable_reg};
      STATUS_ADDR:
      own_data = {16'd0, frame_count, 2'd0, bank_busy, 1'b0, active_bank, running, committed};
      INFLIGHT_ADDR: own_data = {6'd0, inflight1, 6'd0, inflight0};
      SCHED_LEAD_ADDR: own_data = {7'd0, lead_skip1, 7'd0, lead_skip0};
      default: own_match = 1'b0;
    endcase
  end

  assign own_hit     = own_match;
  assign own_rd_data = own_data;

endmodule
