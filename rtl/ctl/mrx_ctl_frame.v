// ============================================================================
// mrx_ctl_frame.v : frame sets, commit, frame-start checks and bank busy
// ============================================================================

`include "mrx_defs.vh"

module mrx_ctl_frame #(
    parameter integer FFT_LOG2_MAX = 12
) (
    input wire clk,
    input wire rst_n,

    // Register access
    input  wire                    wr_en,
    input  wire [`MRX_PADDR_W-1:0] wr_addr,
    input  wire [            31:0] wr_data,
    output wire                    wr_error,
    input  wire [`MRX_PADDR_W-1:0] rd_addr,
    output reg  [            31:0] rd_data,
    output reg                     rd_hit,

    // Frame start
    input  wire                   frame_enable,
    input  wire                   frame_end,
    input  wire                   cp_frame_req,
    output reg                    ctl_frame_ack,
    output reg                    ctl_frame_ok,
    output wire [`MRX_DESC_W-1:0] act_tmpl,
    output wire [            8:0] act_num_symbols,
    output wire                   act_continue,
    output wire                   chk_bank,
    output wire [            5:0] chk_cluster_size,
    input  wire                   map_chk_ok,
    input  wire [            8:0] lead_skip0,
    input  wire [            8:0] lead_skip1,
    output reg                    evt_frame_start,
    output reg                    evt_reject,

    // Search set
    output reg [ 3:0] srch_fft_log2,
    output reg [ 1:0] srch_guard,
    output reg        srch_bank,
    output reg [15:0] srch_frame_offset,
    output reg [ 8:0] srch_seq_len,

    // Symbols in flight
    input wire desc_capture_valid,
    input wire desc_capture_bank,
    input wire retire_valid,
    input wire retire_bank,

    // Status
    output wire       committed,
    output wire       running,
    output wire       active_bank,
    output wire [7:0] frame_count,
    output wire [1:0] bank_busy,
    output wire [1:0] bank_busy_now,
    output wire [9:0] inflight0,
    output wire [9:0] inflight1
);

  // --------------------------------------------------------------------------
  // Register layout
  // --------------------------------------------------------------------------
  localparam integer SET_WORDS = 8;
  localparam [`MRX_PADDR_W-1:0] SHADOW_BASE = 24'h000200;
  localparam [`MRX_PADDR_W-1:0] ACTIVE_BASE = 24'h000300;
  localparam [`MRX_PADDR_W-1:0] COMMIT_ADDR = 24'h000240;

  localparam integer W_FFT = 0;
  localparam integer W_CTRL = 1;
  localparam integer W_CLUSTER = 2;
  localparam integer W_FIT = 3;
  localparam integer W_SCALE = 4;
  localparam integer W_RBOOST = 5;
  localparam integer W_NOISE = 6;
  localparam integer W_SYNC = 7;

  localparam [32*SET_WORDS-1:0] WORD_MASKS = {
    32'h01FF_FFFF,  // FRAME_SYNC
    32'h00FF_FFFF,  // FRAME_NOISE
    32'hFFFF_FFFF,  // FRAME_RBOOST
    32'h0000_0F0F,  // FRAME_SCALE
    32'h0007_37F3,  // FRAME_FIT
    32'h3FFF_FF3F,  // FRAME_CLUSTER
    32'h01FF_0101,  // FRAME_CTRL
    32'h07FF_030F  // FRAME_FFT
  };

  localparam [3:0] FFT_LOG2_MIN = 4'd7;
  localparam [3:0] FFT_LOG2_TOP = FFT_LOG2_MAX[3:0];
  localparam [5:0] CLUSTER_MIN = 6'd8;
  localparam [5:0] CLUSTER_MAX = 6'd32;
  localparam [4:0] WINDOW_MAX = 5'd14;
  localparam [2:0] LA_MAX = 3'd6;

  wire [31:0] shadow_word[0:SET_WORDS-1];
  wire [31:0] active_word[0:SET_WORDS-1];
  reg [31:0] cand_word[0:SET_WORDS-1];
  reg committed_reg;

  // --------------------------------------------------------------------------
  // Register access
  // --------------------------------------------------------------------------
  wire wr_shadow = wr_en & (wr_addr[23:5] == SHADOW_BASE[23:5]);
  wire wr_commit = wr_en & (wr_addr == COMMIT_ADDR);
  wire [2:0] wr_word = wr_addr[4:2];

  reg eval_pending;
  reg cand_committed_reg;

  wire withdraw_locked = eval_pending & cand_committed_reg;
  wire shadow_locked = wr_shadow & committed_reg;
  wire withdraw_refused = wr_commit & wr_data[1] & ~wr_data[0] & withdraw_locked;

  assign wr_error = shadow_locked | withdraw_refused;

  integer c;

  always @(*) begin
    rd_hit  = 1'b0;
    rd_data = 32'd0;
    if (rd_addr[23:5] == SHADOW_BASE[23:5]) begin
      rd_hit  = 1'b1;
      rd_data = shadow_word[rd_addr[4:2]];
    end else if (rd_addr[23:5] == ACTIVE_BASE[23:5]) begin
      rd_hit  = 1'b1;
      rd_data = active_word[rd_addr[4:2]];
    end else if (rd_addr == COMMIT_ADDR) begin
      rd_hit  = 1'b1;
      rd_data = {31'd0, committed_reg};
    end
  end

  // --------------------------------------------------------------------------
  // Candidate set
  // --------------------------------------------------------------------------
  always @(*) begin
    for (c = 0; c < SET_WORDS; c = c + 1) begin
      cand_word[c] = cand_committed_reg ? shadow_word[c] : active_word[c];
    end
  end

  wire [ 3:0] cand_fft_log2 = cand_word[W_FFT][3:0];
  wire [ 1:0] cand_guard = cand_word[W_FFT][9:8];
  wire [10:0] cand_win_offset = cand_word[W_FFT][26:16];
  wire        cand_bank = cand_word[W_CTRL][0];
  wire [ 8:0] cand_num_symbols = cand_word[W_CTRL][24:16];
  wire [ 5:0] cand_cluster_size = cand_word[W_CLUSTER][5:0];
  wire [11:0] cand_first_sc = cand_word[W_CLUSTER][19:8];
  wire [ 9:0] cand_num_clusters = cand_word[W_CLUSTER][29:20];
  wire [ 3:0] cand_lb = cand_word[W_FIT][7:4];
  wire [ 2:0] cand_la = cand_word[W_FIT][10:8];
  wire [ 2:0] prev_la = active_word[W_FIT][10:8];
  wire        search_bank = committed_reg ? shadow_word[W_CTRL][0] : active_word[W_CTRL][0];
  wire        take_request = cp_frame_req & ~eval_pending;

  // The chk_* ports are loaded at the request from the selection that also
  // loads cand_committed_reg, so they leave a flop rather than the set
  // multiplexer. Loading once is enough because the candidate set cannot
  // change while it is checked.
  wire [ 5:0] search_cluster_size;
  reg         chk_bank_reg;
  reg  [ 5:0] chk_cluster_size_reg;

  assign search_cluster_size = committed_reg ? shadow_word[W_CLUSTER][5:0] : active_word[W_CLUSTER][5:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      chk_bank_reg         <= 1'b0;
      chk_cluster_size_reg <= 6'd0;
    end else if (take_request) begin
      chk_bank_reg         <= search_bank;
      chk_cluster_size_reg <= search_cluster_size;
    end
  end

  assign chk_bank         = chk_bank_reg;
  assign chk_cluster_size = chk_cluster_size_reg;

  // --------------------------------------------------------------------------
  // Frame-start checks
  // --------------------------------------------------------------------------
  reg  [ 2:0] stage_reg;
  reg         r1_bad_reg;
  reg         r5_bad_reg;
  reg         r7_bad_reg;
  reg         size_bad_reg;
  reg  [15:0] span_reg;
  reg  [11:0] first_sc_reg;
  reg  [ 3:0] fft_log2_reg;
  reg         early_bad_reg;
  reg         r2_bad_reg;

  wire [ 3:0] guard_shift = cand_fft_log2 - 4'd2 - {2'd0, cand_guard};
  wire [11:0] guard_len = 12'd1 << guard_shift;
  wire [ 8:0] cand_lead = cand_bank ? lead_skip1 : lead_skip0;
  wire [ 8:0] lead_in_frame = (cand_lead < cand_num_symbols) ? cand_lead : cand_num_symbols;
  wire [ 2:0] la_drop = prev_la - cand_la;
  wire [16:0] span_end = {5'd0, first_sc_reg} + {1'b0, span_reg};
  wire [16:0] fft_size = 17'd1 << fft_log2_reg;

  always @(*) eval_pending = |stage_reg;

  // Stage 1: field rules and cluster span product
  always @(posedge clk) begin
    if (!rst_n) begin
      r1_bad_reg   <= 1'b0;
      r5_bad_reg   <= 1'b0;
      r7_bad_reg   <= 1'b0;
      size_bad_reg <= 1'b0;
      span_reg     <= 16'd0;
      first_sc_reg <= 12'd0;
      fft_log2_reg <= 4'd0;
    end else if (stage_reg[0]) begin
      r1_bad_reg <= (cand_fft_log2 < FFT_LOG2_MIN) | (cand_fft_log2 > FFT_LOG2_TOP) |
          ({1'b0, cand_win_offset} > guard_len);
      r5_bad_reg <= ({1'b0, cand_lb} + {2'd0, cand_la} + 5'd1 > WINDOW_MAX) | (cand_la > LA_MAX);
      r7_bad_reg <= (cand_num_symbols == 9'd0);
      size_bad_reg <= (cand_cluster_size < CLUSTER_MIN) | (cand_cluster_size > CLUSTER_MAX) |
          (cand_num_clusters == 10'd0);
      span_reg <= cand_num_clusters * cand_cluster_size;
      first_sc_reg <= cand_first_sc;
      fft_log2_reg <= cand_fft_log2;
    end
  end

  // Stage 2: cluster span against N, and R6. The leading-skip count trails a
  // schedule write by three cycles, and writes to the candidate bank are
  // refused from the request cycle on.
  always @(posedge clk) begin
    if (!rst_n) begin
      early_bad_reg <= 1'b0;
      r2_bad_reg    <= 1'b0;
    end else if (stage_reg[1]) begin
      early_bad_reg <= r1_bad_reg | r5_bad_reg | r7_bad_reg |
          ((cand_la < prev_la) & (lead_in_frame < {6'd0, la_drop}));
      r2_bad_reg <= size_bad_reg | (span_end > fft_size);
    end
  end

  wire accept = stage_reg[2] & ~early_bad_reg & ~r2_bad_reg & map_chk_ok & frame_enable;

  // Stage 3: decision, with map_chk_ok sampled two cycles after chk_* settle
  always @(posedge clk) begin
    if (!rst_n) begin
      stage_reg          <= 3'd0;
      cand_committed_reg <= 1'b0;
      ctl_frame_ack      <= 1'b0;
      ctl_frame_ok       <= 1'b0;
      evt_frame_start    <= 1'b0;
      evt_reject         <= 1'b0;
    end else begin
      stage_reg       <= {stage_reg[1:0], take_request};
      ctl_frame_ack   <= stage_reg[2];
      ctl_frame_ok    <= accept;
      evt_frame_start <= accept;
      evt_reject      <= stage_reg[2] & ~accept;
      if (take_request) cand_committed_reg <= committed_reg;
    end
  end

  // --------------------------------------------------------------------------
  // Shadow, commit and active sets
  // --------------------------------------------------------------------------
  reg [7:0] frame_count_reg;
  reg       running_reg;
  reg       successor_reg;

  // Each set word keeps flops only for its defined fields
  genvar word;
  generate
    for (word = 0; word < SET_WORDS; word = word + 1) begin : g_set
      localparam [31:0] MASK = WORD_MASKS[32*word+:32];
      reg [31:0] shadow_word_reg;
      reg [31:0] active_word_reg;

      always @(posedge clk) begin
        if (!rst_n) shadow_word_reg <= 32'd0;
        else if (wr_shadow && !committed_reg && wr_word == word) shadow_word_reg <= wr_data & MASK;
      end

      always @(posedge clk) begin
        if (!rst_n) active_word_reg <= 32'd0;
        else if (accept) active_word_reg <= cand_word[word] & MASK;
      end

      assign shadow_word[word] = shadow_word_reg & MASK;
      assign active_word[word] = active_word_reg & MASK;
    end
  endgenerate

  // A frame start that takes the committed set clears the commit, even
  // against a COMMIT write in the same cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      committed_reg <= 1'b0;
    end else if (accept && cand_committed_reg) begin
      committed_reg <= 1'b0;
    end else if (wr_commit && wr_data[0]) begin
      committed_reg <= 1'b1;
    end else if (wr_commit && wr_data[1] && !withdraw_locked) begin
      committed_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      frame_count_reg <= 8'd0;
      running_reg     <= 1'b0;
      successor_reg   <= 1'b0;
    end else begin
      if (accept) frame_count_reg <= frame_count_reg + 8'd1;

      // A continued frame is accepted before the end of the frame it
      // follows, so that end leaves RUNNING set
      if (accept && !frame_end) begin
        successor_reg <= running_reg;
        running_reg   <= 1'b1;
      end else if (frame_end && !accept) begin
        successor_reg <= 1'b0;
        running_reg   <= successor_reg;
      end else if (accept) begin
        running_reg <= 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Active descriptor template
  // --------------------------------------------------------------------------
  reg [`MRX_DESC_W-1:0] tmpl;

  always @(*) begin
    tmpl                         = {`MRX_DESC_W{1'b0}};
    tmpl[`MRX_DESC_FRAME]        = frame_count_reg;
    tmpl[`MRX_DESC_BANK]         = active_word[W_CTRL][0];
    tmpl[`MRX_DESC_FFT_LOG2]     = active_word[W_FFT][3:0];
    tmpl[`MRX_DESC_GUARD]        = active_word[W_FFT][9:8];
    tmpl[`MRX_DESC_WIN_OFFSET]   = active_word[W_FFT][26:16];
    tmpl[`MRX_DESC_FIT_MODE]     = active_word[W_FIT][1:0];
    tmpl[`MRX_DESC_LB]           = active_word[W_FIT][7:4];
    tmpl[`MRX_DESC_LA]           = active_word[W_FIT][10:8];
    tmpl[`MRX_DESC_PERIOD]       = active_word[W_FIT][13:12];
    tmpl[`MRX_DESC_ML_M]         = active_word[W_FIT][18:16];
    tmpl[`MRX_DESC_CLUSTER_SIZE] = active_word[W_CLUSTER][5:0];
    tmpl[`MRX_DESC_FIRST_SC]     = active_word[W_CLUSTER][19:8];
    tmpl[`MRX_DESC_NUM_CLUSTERS] = active_word[W_CLUSTER][29:20];
    tmpl[`MRX_DESC_FFT_SHIFT]    = active_word[W_SCALE][3:0];
    tmpl[`MRX_DESC_LLR_SHIFT]    = active_word[W_SCALE][11:8];
    tmpl[`MRX_DESC_RBOOST0]      = active_word[W_RBOOST][15:0];
    tmpl[`MRX_DESC_RBOOST1]      = active_word[W_RBOOST][31:16];
    tmpl[`MRX_DESC_NOISE_FLOOR]  = active_word[W_NOISE][23:0];
  end

  assign act_tmpl        = tmpl;
  assign act_num_symbols = active_word[W_CTRL][24:16];
  assign act_continue    = active_word[W_CTRL][8];

  // --------------------------------------------------------------------------
  // Search set
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      srch_fft_log2     <= 4'd0;
      srch_guard        <= 2'd0;
      srch_bank         <= 1'b0;
      srch_frame_offset <= 16'd0;
      srch_seq_len      <= 9'd0;
    end else if (committed_reg) begin
      srch_fft_log2     <= shadow_word[W_FFT][3:0];
      srch_guard        <= shadow_word[W_FFT][9:8];
      srch_bank         <= shadow_word[W_CTRL][0];
      srch_frame_offset <= shadow_word[W_SYNC][15:0];
      srch_seq_len      <= shadow_word[W_SYNC][24:16];
    end else begin
      srch_fft_log2     <= active_word[W_FFT][3:0];
      srch_guard        <= active_word[W_FFT][9:8];
      srch_bank         <= active_word[W_CTRL][0];
      srch_frame_offset <= active_word[W_SYNC][15:0];
      srch_seq_len      <= active_word[W_SYNC][24:16];
    end
  end

  // --------------------------------------------------------------------------
  // Symbols in flight and bank busy
  // --------------------------------------------------------------------------
  reg [9:0] inflight_reg[0:1];
  reg [1:0] busy;
  reg [1:0] busy_now;

  integer b, n;

  always @(posedge clk) begin
    if (!rst_n) begin
      inflight_reg[0] <= 10'd0;
      inflight_reg[1] <= 10'd0;
    end else begin
      for (b = 0; b < 2; b = b + 1) begin
        // A retire against an empty count is ignored unless a capture meets it
        case ({
          desc_capture_valid && (desc_capture_bank == b[0]),
          retire_valid && (retire_bank == b[0]) &&
              ((inflight_reg[b] != 10'd0) || (desc_capture_valid && desc_capture_bank == b[0]))
        })
          2'b10:   inflight_reg[b] <= inflight_reg[b] + 10'd1;
          2'b01:   inflight_reg[b] <= inflight_reg[b] - 10'd1;
          default: inflight_reg[b] <= inflight_reg[b];
        endcase
      end
    end
  end

  // A symbol captured, or a frame start being checked, in the same cycle as
  // a table write already makes its bank busy for that write
  always @(*) begin
    for (n = 0; n < 2; n = n + 1) begin
      busy[n] = (committed_reg && shadow_word[W_CTRL][0] == n[0]) ||
          (running_reg && active_word[W_CTRL][0] == n[0]) || (inflight_reg[n] != 10'd0);
      busy_now[n] = busy[n] || (desc_capture_valid && desc_capture_bank == n[0]) ||
          (eval_pending && cand_bank == n[0]) || (cp_frame_req && search_bank == n[0]);
    end
  end

  assign committed     = committed_reg;
  assign running       = running_reg;
  assign active_bank   = active_word[W_CTRL][0];
  assign frame_count   = frame_count_reg;
  assign bank_busy     = busy;
  assign bank_busy_now = busy_now;
  assign inflight0     = inflight_reg[0];
  assign inflight1     = inflight_reg[1];

endmodule
