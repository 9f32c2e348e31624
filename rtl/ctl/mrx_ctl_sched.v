// ============================================================================
// mrx_ctl_sched.v : symbol schedule table and leading-skip counts
// ============================================================================

`include "mrx_defs.vh"

module mrx_ctl_sched (
    input wire clk,
    input wire rst_n,

    // mrx_cp read port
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
  localparam integer GROUPS = 16;
  localparam integer GROUP_W = 16;

  // --------------------------------------------------------------------------
  // Access arbitration
  // --------------------------------------------------------------------------
  reg        issued_reg;
  reg        read_wait_reg;
  reg        access_bank_reg;
  reg  [1:0] cp_bank_pipe_reg;

  wire       cp_conflict = sched_rd_en & (sched_rd_bank == access_bank);
  wire       grant = access_valid & ~access_hold & ~issued_reg & ~cp_conflict;

  // A read is done in the cycle its data leaves the RAM, before a later
  // mrx_cp read of the same bank can replace it
  always @(posedge clk) begin
    if (!rst_n) begin
      issued_reg    <= 1'b0;
      read_wait_reg <= 1'b0;
      access_done   <= 1'b0;
    end else begin
      access_done   <= 1'b0;
      read_wait_reg <= 1'b0;
      if (grant) begin
        issued_reg <= 1'b1;
        if (access_write) access_done <= 1'b1;
        else read_wait_reg <= 1'b1;
      end else if (read_wait_reg) begin
        access_done <= 1'b1;
      end else if (access_done) begin
        issued_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (grant) access_bank_reg <= access_bank;
    cp_bank_pipe_reg <= {cp_bank_pipe_reg[0], sched_rd_bank};
  end

  // --------------------------------------------------------------------------
  // Table banks
  // --------------------------------------------------------------------------
  wire [15:0] bank_rdata[0:1];

  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      wire cp_hit = sched_rd_en & (sched_rd_bank == bank);
      wire apb_hit = grant & (access_bank == bank);

      mrx_ram_sp #(
          .DATA_W(16),
          .DEPTH (ENTRIES),
          .ADDR_W(8)
      ) u_ram (
          .clk   (clk),
          .enable(cp_hit | apb_hit),
          .write (apb_hit & access_write),
          .addr  (cp_hit ? sched_rd_addr : access_index),
          .wdata (access_wdata),
          .rdata (bank_rdata[bank])
      );
    end
  endgenerate

  assign access_granted = grant;
  assign sched_rd_data  = bank_rdata[cp_bank_pipe_reg[1]];
  assign access_rdata   = bank_rdata[access_bank_reg];

  // --------------------------------------------------------------------------
  // Skip vectors and leading-skip counts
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

  // Vector follows every granted write
  always @(posedge clk) begin
    if (!rst_n) begin
      skip_reg[0] <= {ENTRIES{1'b0}};
      skip_reg[1] <= {ENTRIES{1'b0}};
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
        group_full_reg[rb] <= {GROUPS{1'b0}};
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
      lead_reg[0] <= 9'd0;
      lead_reg[1] <= 9'd0;
    end else begin
      lead_reg[0] <= lead[0];
      lead_reg[1] <= lead[1];
    end
  end

  assign lead_skip0 = lead_reg[0];
  assign lead_skip1 = lead_reg[1];

endmodule
