// ============================================================================
// mrx_ctl_antsel.v : antenna ranking by fitted SNR, hysteresis and probes
// ============================================================================

module mrx_ctl_antsel #(
    parameter integer NUM_ANT = 4
) (
    input wire clk,
    input wire rst_n,

    // Firmware settings
    input wire               sel_enable,
    input wire [        2:0] min_active,
    input wire [        3:0] hyst,
    input wire [       15:0] probe_interval,
    input wire [       15:0] probe_period,
    input wire [NUM_ANT-1:0] allowed,

    // Symbol starts of mrx_cp
    input wire sym_start,

    // SNR link from mrx_tfit
    input wire        snr_valid,
    input wire [ 1:0] snr_ant,
    input wire [31:0] snr_signal,
    input wire [31:0] snr_resid,

    output wire [   NUM_ANT-1:0] request,
    output wire [   NUM_ANT-1:0] selected,
    output wire                  probing,
    output wire [32*NUM_ANT-1:0] signal_words,
    output wire [32*NUM_ANT-1:0] resid_words
);

  // --------------------------------------------------------------------------
  // Geometry and schedule of a decision
  // --------------------------------------------------------------------------
  // Every decision runs the six antenna pairs of the large build, so its
  // length does not depend on the build
  localparam integer MAX_ANT = 4;
  localparam integer PAIRS = 6;
  localparam integer SLOTS = 2 * PAIRS;
  localparam [4:0] T_BOOST = 5'd1;
  localparam [4:0] T_FIRST_SLOT = 5'd2;
  localparam [4:0] T_RANK = 5'd25;
  localparam [4:0] T_KEEP = 5'd26;
  localparam [4:0] T_APPLY = 5'd31;
  localparam [4:0] T_LAST_SLOT = T_FIRST_SLOT + SLOTS[4:0] - 5'd1;

  // Pair p compares antenna PAIR_A[p] with antenna PAIR_B[p]
  localparam [2*PAIRS-1:0] PAIR_A = {2'd2, 2'd1, 2'd1, 2'd0, 2'd0, 2'd0};
  localparam [2*PAIRS-1:0] PAIR_B = {2'd3, 2'd3, 2'd2, 2'd3, 2'd2, 2'd1};

  // --------------------------------------------------------------------------
  // Last SNR of every antenna
  // --------------------------------------------------------------------------
  // Absent antennas read as a zero pair
  wire [31:0] signal_now[0:MAX_ANT-1];
  wire [31:0] resid_now [0:MAX_ANT-1];

  genvar ant;
  generate
    for (ant = 0; ant < MAX_ANT; ant = ant + 1) begin : g_snr
      if (ant < NUM_ANT) begin : g_present
        reg [31:0] signal_reg;
        reg [31:0] resid_reg;

        always @(posedge clk) begin
          if (!rst_n) begin
            signal_reg <= 32'd0;
            resid_reg  <= 32'd0;
          end else if (snr_valid && snr_ant == ant) begin
            signal_reg <= snr_signal;
            resid_reg  <= snr_resid;
          end
        end

        assign signal_now[ant] = signal_reg;
        assign resid_now[ant] = resid_reg;
        assign signal_words[32*ant+:32] = signal_reg;
        assign resid_words[32*ant+:32] = resid_reg;
      end else begin : g_absent
        assign signal_now[ant] = 32'd0;
        assign resid_now[ant]  = 32'd0;
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Selection state
  // --------------------------------------------------------------------------
  reg  [NUM_ANT-1:0] keep_reg;
  reg                probing_reg;
  reg                due_reg;
  reg  [       15:0] count_reg;

  reg                busy_reg;
  reg  [        4:0] timer_reg;
  reg                pend_probing_reg;
  reg                pend_due_reg;
  reg  [       15:0] pend_count_reg;
  reg                pend_select_reg;

  wire               start = sel_enable & sym_start & ~busy_reg;
  wire [       16:0] count_next = {1'b0, count_reg} + 17'd1;

  // Timer runs 0 to 31 from the pulse, and the state changes on its last tick
  always @(posedge clk) begin
    if (!rst_n || !sel_enable) begin
      busy_reg  <= 1'b0;
      timer_reg <= 5'd0;
    end else if (start) begin
      busy_reg  <= 1'b1;
      timer_reg <= 5'd1;
    end else if (busy_reg) begin
      timer_reg <= timer_reg + 5'd1;
      if (timer_reg == T_APPLY) busy_reg <= 1'b0;
    end
  end

  // Probe steps decided on the pulse and held until applied
  always @(posedge clk) begin
    if (start) begin
      pend_due_reg <= due_reg;
      if (probing_reg) begin
        pend_probing_reg <= (count_next[15:0] != probe_period);
        pend_count_reg   <= (count_next[15:0] != probe_period) ? count_next[15:0] : 16'd0;
        pend_select_reg  <= (count_next[15:0] == probe_period);
      end else if ((probe_period != 16'd0) && (due_reg || count_next >= {1'b0, probe_interval}))
      begin
        pend_probing_reg <= 1'b1;
        pend_count_reg   <= 16'd0;
        pend_due_reg     <= 1'b0;
        pend_select_reg  <= 1'b0;
      end else begin
        pend_probing_reg <= 1'b0;
        pend_count_reg   <= count_next[15:0];
        pend_select_reg  <= 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Snapshot and hysteresis boost
  // --------------------------------------------------------------------------
  // The snapshot signal is boosted in place, so it holds E after T_BOOST
  reg [31:0] eff_reg[0:MAX_ANT-1];
  reg [31:0] snap_resid_reg[0:MAX_ANT-1];
  reg [3:0] snap_shift_reg;
  reg [MAX_ANT-1:0] snap_boost_reg;
  reg [MAX_ANT-1:0] snap_allowed_reg;
  reg [2:0] snap_keep_n_reg;

  wire [3:0] hyst_shift = hyst - 4'd1;
  // Masks are padded to four antennas, the upper pad bits are unused
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MAX_ANT+NUM_ANT-1:0] allowed_pad = {{MAX_ANT{1'b0}}, allowed};
  wire [MAX_ANT+NUM_ANT-1:0] keep_pad = {{MAX_ANT{1'b0}}, keep_reg};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [MAX_ANT-1:0] allowed_four = allowed_pad[MAX_ANT-1:0];
  wire [MAX_ANT-1:0] keep_four = keep_pad[MAX_ANT-1:0];
  wire [             2:0] allowed_count = {2'd0, allowed_four[0]} + {2'd0, allowed_four[1]} +
      {2'd0, allowed_four[2]} + {2'd0, allowed_four[3]};
  wire [2:0] min_kept = (min_active == 3'd0) ? 3'd1 : min_active;

  integer s;

  reg [32:0] boosted[0:MAX_ANT-1];

  always @(*) begin
    for (s = 0; s < MAX_ANT; s = s + 1) begin
      boosted[s] = {1'b0, eff_reg[s]} + {1'b0, eff_reg[s] >> snap_shift_reg};
    end
  end

  // A pair of (0, 0) counts as zero SNR
  always @(posedge clk) begin
    if (start) begin
      for (s = 0; s < MAX_ANT; s = s + 1) begin
        eff_reg[s] <= signal_now[s];
        snap_resid_reg[s] <= (signal_now[s] == 32'd0 && resid_now[s] == 32'd0) ?
            32'd1 : resid_now[s];
      end
      snap_shift_reg   <= hyst_shift;
      snap_boost_reg   <= keep_four & {MAX_ANT{hyst != 4'd0}};
      snap_allowed_reg <= allowed_four;
      snap_keep_n_reg  <= (min_kept < allowed_count) ? min_kept : allowed_count;
    end else if (busy_reg && timer_reg == T_BOOST) begin
      for (s = 0; s < MAX_ANT; s = s + 1) begin
        if (snap_boost_reg[s]) eff_reg[s] <= boosted[s][32] ? 32'hFFFF_FFFF : boosted[s][31:0];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Cross products, one per slot
  // --------------------------------------------------------------------------
  // Slot 2p multiplies E of the first antenna of pair p by R of the second,
  // and slot 2p+1 the reverse
  wire        slot_valid = busy_reg & (timer_reg >= T_FIRST_SLOT) & (timer_reg <= T_LAST_SLOT);
  wire [ 3:0] slot = timer_reg[3:0] - T_FIRST_SLOT[3:0];
  wire [ 2:0] slot_pair = slot[3:1];
  wire [ 1:0] first_ant = PAIR_A[2*slot_pair+:2];
  wire [ 1:0] second_ant = PAIR_B[2*slot_pair+:2];
  wire [ 1:0] signal_ant = slot[0] ? second_ant : first_ant;
  wire [ 1:0] resid_ant = slot[0] ? first_ant : second_ant;

  reg         op_valid_reg;
  reg         op_second_reg;
  reg  [ 2:0] op_pair_reg;
  reg  [31:0] op_x_reg;
  reg  [31:0] op_y_reg;

  always @(posedge clk) begin
    if (!rst_n) op_valid_reg <= 1'b0;
    else op_valid_reg <= slot_valid;
    op_second_reg <= slot[0];
    op_pair_reg   <= slot_pair;
    op_x_reg      <= eff_reg[signal_ant];
    op_y_reg      <= snap_resid_reg[resid_ant];
  end

  // Partial products
  reg        pp_valid_reg;
  reg        pp_second_reg;
  reg [ 2:0] pp_pair_reg;
  reg [31:0] pp_low_reg;
  reg [31:0] pp_cross_a_reg;
  reg [31:0] pp_cross_b_reg;
  reg [31:0] pp_high_reg;

  always @(posedge clk) begin
    if (!rst_n) pp_valid_reg <= 1'b0;
    else pp_valid_reg <= op_valid_reg;
    pp_second_reg  <= op_second_reg;
    pp_pair_reg    <= op_pair_reg;
    pp_low_reg     <= op_x_reg[15:0] * op_y_reg[15:0];
    pp_cross_a_reg <= op_x_reg[15:0] * op_y_reg[31:16];
    pp_cross_b_reg <= op_x_reg[31:16] * op_y_reg[15:0];
    pp_high_reg    <= op_x_reg[31:16] * op_y_reg[31:16];
  end

  // Middle terms
  reg        mid_valid_reg;
  reg        mid_second_reg;
  reg [ 2:0] mid_pair_reg;
  reg [32:0] mid_reg;
  reg [31:0] mid_low_reg;
  reg [31:0] mid_high_reg;

  always @(posedge clk) begin
    if (!rst_n) mid_valid_reg <= 1'b0;
    else mid_valid_reg <= pp_valid_reg;
    mid_second_reg <= pp_second_reg;
    mid_pair_reg   <= pp_pair_reg;
    mid_reg        <= {1'b0, pp_cross_a_reg} + {1'b0, pp_cross_b_reg};
    mid_low_reg    <= pp_low_reg;
    mid_high_reg   <= pp_high_reg;
  end

  // Bits 47:16 less the carry into the top word
  reg        sum_valid_reg;
  reg        sum_second_reg;
  reg [ 2:0] sum_pair_reg;
  reg [33:0] sum_reg;
  reg [15:0] sum_low_reg;
  reg [31:0] sum_high_reg;

  always @(posedge clk) begin
    if (!rst_n) sum_valid_reg <= 1'b0;
    else sum_valid_reg <= mid_valid_reg;
    sum_second_reg <= mid_second_reg;
    sum_pair_reg   <= mid_pair_reg;
    sum_reg        <= {1'b0, mid_reg} + {18'd0, mid_low_reg[31:16]};
    sum_low_reg    <= mid_low_reg[15:0];
    sum_high_reg   <= mid_high_reg;
  end

  // Full product
  reg        prod_valid_reg;
  reg        prod_second_reg;
  reg [ 2:0] prod_pair_reg;
  reg [63:0] prod_reg;

  always @(posedge clk) begin
    if (!rst_n) prod_valid_reg <= 1'b0;
    else prod_valid_reg <= sum_valid_reg;
    prod_second_reg <= sum_second_reg;
    prod_pair_reg   <= sum_pair_reg;
    prod_reg        <= {sum_high_reg + {14'd0, sum_reg[33:16]}, sum_reg[15:0], sum_low_reg};
  end

  // --------------------------------------------------------------------------
  // Pair comparison
  // --------------------------------------------------------------------------
  reg [     63:0] first_prod_reg;
  reg             cmp_valid_reg;
  reg [      2:0] cmp_pair_reg;
  reg             cmp_high_gt_reg;
  reg             cmp_high_eq_reg;
  reg             cmp_low_ge_reg;
  reg [PAIRS-1:0] beats_reg;

  always @(posedge clk) begin
    if (prod_valid_reg && !prod_second_reg) first_prod_reg <= prod_reg;
  end

  always @(posedge clk) begin
    if (!rst_n) cmp_valid_reg <= 1'b0;
    else cmp_valid_reg <= prod_valid_reg & prod_second_reg;
    cmp_pair_reg    <= prod_pair_reg;
    cmp_high_gt_reg <= first_prod_reg[63:32] > prod_reg[63:32];
    cmp_high_eq_reg <= first_prod_reg[63:32] == prod_reg[63:32];
    cmp_low_ge_reg  <= first_prod_reg[31:0] >= prod_reg[31:0];
  end

  // The lower antenna of a pair wins a tie
  always @(posedge clk) begin
    if (cmp_valid_reg)
      beats_reg[cmp_pair_reg] <= cmp_high_gt_reg | (cmp_high_eq_reg & cmp_low_ge_reg);
  end

  // --------------------------------------------------------------------------
  // Ranks and the kept set
  // --------------------------------------------------------------------------
  reg [2:0] rank_reg[0:MAX_ANT-1];
  reg [MAX_ANT-1:0] keep_next_reg;
  reg [2:0] rank[0:MAX_ANT-1];
  integer r, p;

  // The first antenna of a pair that won it beats the second, and the second
  // beats the first otherwise
  always @(*) begin
    for (r = 0; r < MAX_ANT; r = r + 1) rank[r] = 3'd0;
    for (p = 0; p < PAIRS; p = p + 1) begin
      if (beats_reg[p]) begin
        if (snap_allowed_reg[PAIR_A[2*p+:2]]) rank[PAIR_B[2*p+:2]] = rank[PAIR_B[2*p+:2]] + 3'd1;
      end else begin
        if (snap_allowed_reg[PAIR_B[2*p+:2]]) rank[PAIR_A[2*p+:2]] = rank[PAIR_A[2*p+:2]] + 3'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (busy_reg && timer_reg == T_RANK) begin
      for (r = 0; r < MAX_ANT; r = r + 1) rank_reg[r] <= rank[r];
    end
  end

  always @(posedge clk) begin
    if (busy_reg && timer_reg == T_KEEP) begin
      for (r = 0; r < MAX_ANT; r = r + 1) begin
        keep_next_reg[r] <= snap_allowed_reg[r] & (rank_reg[r] < snap_keep_n_reg);
      end
    end
  end

  // --------------------------------------------------------------------------
  // State update
  // --------------------------------------------------------------------------
  wire apply = busy_reg & (timer_reg == T_APPLY);

  always @(posedge clk) begin
    if (!rst_n || !sel_enable) begin
      keep_reg    <= {NUM_ANT{1'b1}};
      probing_reg <= 1'b0;
      due_reg     <= 1'b1;
      count_reg   <= 16'd0;
    end else if (apply) begin
      probing_reg <= pend_probing_reg;
      due_reg     <= pend_due_reg;
      count_reg   <= pend_count_reg;
      if (pend_select_reg) keep_reg <= keep_next_reg[NUM_ANT-1:0];
    end
  end

  assign request  = (sel_enable & ~probing_reg) ? (allowed & keep_reg) : allowed;
  assign selected = keep_reg;
  assign probing  = probing_reg;

  // Ranks of absent antennas are never read in the small build
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_keep = ^keep_next_reg;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
