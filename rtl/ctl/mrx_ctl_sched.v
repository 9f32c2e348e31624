// ============================================================================
// mrx_ctl_sched.v : symbol schedule table and leading-skip counts
// ============================================================================

`include "mrx_defs.vh"

module mrx_ctl_sched (
    input wire clk,
    input wire rst_n,

    // mrx_cp read port, data three cycles after the request
    input  wire        sched_rd_en,
    input  wire        sched_rd_bank,
    input  wire [ 7:0] sched_rd_addr,
    output wire [15:0] sched_rd_data,

    // Register access, held until done
    input  wire        access_valid,
    input  wire        access_hold,
    input  wire        access_write,
    input  wire        access_bank,
    input  wire [ 7:0] access_index,
    input  wire [15:0] access_wdata,
    output wire        access_granted,
    output reg         access_done,
    output wire [15:0] access_rdata,

    output wire [8:0] lead_skip0,
    output wire [8:0] lead_skip1
);

  localparam integer ENTRIES = 256;
  localparam integer WORDS = 2 * ENTRIES;
  localparam integer ADDR_W = 9;
  localparam integer GROUPS = 16;
  localparam integer GROUP_W = 16;

  // --------------------------------------------------------------------------
  // Reset clear
  // --------------------------------------------------------------------------
  // A core reset clears the table, so the skip flags set by the same reset
  // agree with the RAM from the first cycle on
  reg  [ADDR_W:0] clear_ptr_reg;
  wire            clearing = ~clear_ptr_reg[ADDR_W];
  wire            clear_slot = clearing & ~sched_rd_en;

  always @(posedge clk) begin
    if (!rst_n) clear_ptr_reg <= {(ADDR_W + 1) {1'b0}};
    else if (clear_slot) clear_ptr_reg <= clear_ptr_reg + 1'b1;
  end

  // --------------------------------------------------------------------------
  // Port arbitration: mrx_cp, then the clear, then APB
  // --------------------------------------------------------------------------
  reg issued_reg;
  reg [1:0] read_pipe_reg;

  wire grant = access_valid & ~access_hold & ~issued_reg & ~sched_rd_en & ~clearing;
  wire [ADDR_W-1:0] cp_addr = {sched_rd_bank, sched_rd_addr};
  wire [ADDR_W-1:0] access_addr = {access_bank, access_index};
  wire cp_stale = clearing & (cp_addr >= clear_ptr_reg[ADDR_W-1:0]);

  // A read is done in the cycle its data leaves the RAM
  always @(posedge clk) begin
    if (!rst_n) begin
      issued_reg    <= 1'b0;
      read_pipe_reg <= 2'b00;
      access_done   <= 1'b0;
    end else begin
      read_pipe_reg <= {read_pipe_reg[0], grant & ~access_write};
      access_done   <= (grant & access_write) | read_pipe_reg[1];
      if (grant) issued_reg <= 1'b1;
      else if (access_done) issued_reg <= 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // RAM request, registered inside the wrapper
  // --------------------------------------------------------------------------
  reg  [       2:0] stale_pipe_reg;
  wire              ram_enable = sched_rd_en | clear_slot | grant;
  wire              ram_write = ~sched_rd_en & (clear_slot | (grant & access_write));
  wire [ADDR_W-1:0] ram_addr = sched_rd_en ? cp_addr :
                               clearing ? clear_ptr_reg[ADDR_W-1:0] : access_addr;
  wire [      15:0] ram_wdata = clearing ? 16'd0 : access_wdata;
  wire [      15:0] ram_rdata;

  always @(posedge clk) begin
    if (!rst_n) stale_pipe_reg <= 3'b000;
    else stale_pipe_reg <= {stale_pipe_reg[1:0], sched_rd_en & cp_stale};
  end

  mrx_ram_sp #(
      .DATA_W(16),
      .DEPTH (WORDS),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk   (clk),
      .enable(ram_enable),
      .write (ram_write),
      .addr  (ram_addr),
      .wdata (ram_wdata),
      .rdata (ram_rdata)
  );

  assign access_granted = grant;
  assign sched_rd_data  = ram_rdata & {16{~stale_pipe_reg[2]}};
  assign access_rdata   = ram_rdata;

  // --------------------------------------------------------------------------
  // Skip flags and leading-skip counts
  // --------------------------------------------------------------------------
  reg [ENTRIES-1:0] skip_reg      [0:1];
  reg [ GROUPS-1:0] group_full    [0:1];
  reg [        3:0] group_lead    [0:1] [0:GROUPS-1];
  reg [ GROUPS-1:0] group_full_reg[0:1];
  reg [        3:0] group_lead_reg[0:1] [0:GROUPS-1];
  reg [        8:0] lead          [0:1];
  reg [        8:0] lead_reg      [0:1];
  reg               found;

  integer b, g, i, rb, rg, pb, pg;

  // Flags follow every granted write and start all set with the cleared table
  always @(posedge clk) begin
    if (!rst_n) begin
      skip_reg[0] <= {ENTRIES{1'b1}};
      skip_reg[1] <= {ENTRIES{1'b1}};
    end else if (grant && access_write) begin
      skip_reg[access_bank][access_index] <= (access_wdata[1:0] == `MRX_KIND_SKIP);
    end
  end

  // Group stage, leading skips inside each group of 16
  always @(*) begin
    for (b = 0; b < 2; b = b + 1) begin
      for (g = 0; g < GROUPS; g = g + 1) begin
        found = 1'b0;
        group_lead[b][g] = 4'd0;
        for (i = 0; i < GROUP_W; i = i + 1) begin
          if (!found && skip_reg[b][g*GROUP_W+i]) group_lead[b][g] = group_lead[b][g] + 4'd1;
          else found = 1'b1;
        end
        group_full[b][g] = ~found;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (rb = 0; rb < 2; rb = rb + 1) begin
        group_full_reg[rb] <= {GROUPS{1'b1}};
        for (rg = 0; rg < GROUPS; rg = rg + 1) group_lead_reg[rb][rg] <= 4'd0;
      end
    end else begin
      for (rb = 0; rb < 2; rb = rb + 1) begin
        group_full_reg[rb] <= group_full[rb];
        for (rg = 0; rg < GROUPS; rg = rg + 1) group_lead_reg[rb][rg] <= group_lead[rb][rg];
      end
    end
  end

  // Priority stage, first group that is not all skip
  always @(*) begin
    for (pb = 0; pb < 2; pb = pb + 1) begin
      lead[pb] = {1'b1, 8'd0};
      for (pg = GROUPS - 1; pg >= 0; pg = pg - 1) begin
        if (!group_full_reg[pb][pg]) lead[pb] = {1'b0, pg[3:0], group_lead_reg[pb][pg]};
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      lead_reg[0] <= {1'b1, 8'd0};
      lead_reg[1] <= {1'b1, 8'd0};
    end else begin
      lead_reg[0] <= lead[0];
      lead_reg[1] <= lead[1];
    end
  end

  assign lead_skip0 = lead_reg[0];
  assign lead_skip1 = lead_reg[1];

endmodule
