// ============================================================================
// mrx_ffit_ml_intake.v : ML bursts, preamble accumulation and CPE pilots
// ============================================================================

`include "mrx_defs.vh"

module mrx_ffit_ml_intake #(
    parameter integer NUM_LAYER = 2,
    parameter integer SUB_W     = 3,
    parameter integer ADDR_W    = 10,
    parameter integer WORD_W    = 152
) (
    input  wire                   clk,
    input  wire                   rst_n,
    // link from mrx_ls
    input  wire                   ls_ffit_valid,
    input  wire [            1:0] ls_ffit_type,
    input  wire [            1:0] ls_ffit_ant,
    input  wire                   ls_ffit_first,
    input  wire                   ls_ffit_layer,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the fields packed into the queue are used
    input  wire [`MRX_DESC_W-1:0] ls_ffit_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [           31:0] ls_ffit_raw,
    // snooped tables and ML_TAPS of both banks
    input  wire [         1023:0] allocation,
    input  wire [          511:0] pattern,
    input  wire [           31:0] ramp_both,
    input  wire [            1:0] loaded_both,
    // bank ownership
    input  wire [            1:0] owned,
    output reg                    claim_valid,
    output reg                    claim_bank,
    output reg  [           35:0] claim_params,
    // burst record, burst end and symbol count for the equalizer side
    output reg                    record_valid,
    output reg  [            2:0] record_data,
    output reg                    end_valid,
    output reg  [            7:0] end_count,
    output reg  [            7:0] seen_count,
    // accumulation port
    output wire                   acc_req_valid,
    output wire                   acc_req_write,
    output wire                   acc_req_bank,
    output wire [      SUB_W-1:0] acc_req_sub,
    output wire [     ADDR_W-1:0] acc_req_addr,
    output wire [     WORD_W-1:0] acc_req_wdata,
    input  wire [     WORD_W-1:0] acc_rd_data,
    // pass requests, announced when the last preamble frame ends
    output reg                    announce_valid,
    output reg                    announce_bank,
    output reg  [      SUB_W-1:0] announce_sub,
    output wire                   trigger_valid,
    output wire                   trigger_bank,
    output wire [      SUB_W-1:0] trigger_sub,
    // CPE pilots and symbol ends
    output reg                    cpe_valid,
    output reg  [           49:0] cpe_data,
    // events and observation
    output reg                    ml_drop,
    output wire                   busy,
    output wire                   accumulating,
    output wire                   overflow
);

  localparam [1:0] BEAT_PILOT = 2'd0, BEAT_START = 2'd1, BEAT_END = 2'd2, BEAT_MARKER = 2'd3;
  localparam [1:0] ROLE_NONE = 2'd0, ROLE_ACC = 2'd1, ROLE_CPE = 2'd2;
  localparam integer FIELDS_W = 50;
  localparam integer ENTRY_W = 6 + FIELDS_W;

  // --------------------------------------------------------------------------
  // Input queue, symbol fields packed on control beats
  // --------------------------------------------------------------------------
  function automatic [1:0] pattern_row(input [7:0] symbol, input [1:0] period);
    reg [3:0] digits;
    begin
      digits = {2'd0, symbol[1:0]} + {2'd0, symbol[3:2]} + {2'd0, symbol[5:4]} + {2'd0, symbol[7:6]};
      case (period)
        2'd0: pattern_row = 2'd0;
        2'd1: pattern_row = {1'b0, symbol[0]};
        2'd3: pattern_row = symbol[1:0];
        default: begin
          case (digits)
            4'd0, 4'd3, 4'd6, 4'd9, 4'd12: pattern_row = 2'd0;
            4'd1, 4'd4, 4'd7, 4'd10: pattern_row = 2'd1;
            default: pattern_row = 2'd2;
          endcase
        end
      endcase
    end
  endfunction

  wire [FIELDS_W-1:0] fields_in = {
    ls_ffit_desc[`MRX_DESC_KIND],
    ls_ffit_desc[`MRX_DESC_DROP],
    ls_ffit_desc[`MRX_DESC_PRE_LAYER],
    ls_ffit_desc[`MRX_DESC_BURST_START],
    ls_ffit_desc[`MRX_DESC_BURST_END] | ls_ffit_desc[`MRX_DESC_FRAME_LAST],
    ls_ffit_desc[`MRX_DESC_BANK],
    ls_ffit_desc[`MRX_DESC_FFT_LOG2],
    ls_ffit_desc[`MRX_DESC_CLUSTER_SIZE],
    ls_ffit_desc[`MRX_DESC_FIRST_SC],
    ls_ffit_desc[`MRX_DESC_NUM_CLUSTERS],
    ls_ffit_desc[`MRX_DESC_ANT_MASK],
    ls_ffit_desc[`MRX_DESC_ML_M],
    pattern_row(ls_ffit_desc[`MRX_DESC_BURST_SYM], ls_ffit_desc[`MRX_DESC_PERIOD]),
    2'b00
  };

  wire queue_ready;
  wire head_valid;
  wire [ENTRY_W-1:0] head;
  wire head_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [5:0] queue_level;
  /* verilator lint_on UNUSEDSIGNAL */

  mrx_fifo #(
      .DATA_W (ENTRY_W),
      .DEPTH  (32),
      .LEVEL_W(6)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(ls_ffit_valid),
      .s_ready(queue_ready),
      .s_data({
        ls_ffit_type,
        ls_ffit_ant,
        ls_ffit_first,
        ls_ffit_layer,
        (ls_ffit_type == BEAT_PILOT) ? {{(FIELDS_W - 32) {1'b0}}, ls_ffit_raw} : fields_in
      }),
      .m_valid(head_valid),
      .m_ready(head_pop),
      .m_data(head),
      .level(queue_level)
  );

  wire [ 1:0] head_type = head[ENTRY_W-1-:2];
  wire [ 1:0] head_ant = head[ENTRY_W-3-:2];
  wire        head_first = head[ENTRY_W-5];
  wire        head_layer = (NUM_LAYER > 1) ? head[ENTRY_W-6] : 1'b0;
  wire [31:0] head_raw = head[31:0];
  wire [ 1:0] h_kind = head[49:48];
  wire        h_drop = head[47];
  wire        h_pre_layer = (NUM_LAYER > 1) ? head[46] : 1'b0;
  wire        h_burst_start = head[45];
  wire        h_burst_end = head[44];
  wire        h_bank = head[43];
  wire [ 3:0] h_fft_log2 = head[42:39];
  wire [ 5:0] h_cluster_size = head[38:33];
  wire [11:0] h_first_sc = head[32:21];
  wire [ 9:0] h_num_clusters = head[20:11];
  wire [ 3:0] h_ant_mask = head[10:7];
  wire [ 2:0] h_ml_m = head[6:4];
  wire [ 1:0] h_row = head[3:2];

  // --------------------------------------------------------------------------
  // Burst state
  // --------------------------------------------------------------------------
  reg         in_burst_reg;
  reg         has_bank_reg;
  reg         bank_reg;
  reg         last_claim_reg;
  reg         erased_reg;
  reg         loaded_reg;
  reg  [ 3:0] count_reg                                             [0:1];
  reg  [ 3:0] preambles_reg;
  reg         record_sent_reg;
  reg  [15:0] ramp_reg;

  // Symbol and frame state
  reg  [ 1:0] symbol_role_reg;
  reg         symbol_first_reg;
  reg         symbol_last_reg;
  reg         symbol_layer_reg;
  reg  [ 3:0] symbol_mask_reg;
  reg         symbol_erased_reg;
  reg  [ 1:0] frame_role_reg;
  reg  [ 1:0] frame_ant_reg;
  reg  [ 5:0] frame_size_reg;
  reg         frame_preamble_reg;
  reg         frame_bank_reg;
  reg  [ 1:0] frame_row_reg;

  /* verilator lint_off UNUSEDSIGNAL */
  // Bit 0 of the mask only selects the default
  function automatic [1:0] highest(input [3:0] mask);
    begin
      if (mask[3]) highest = 2'd3;
      else if (mask[2]) highest = 2'd2;
      else if (mask[1]) highest = 2'd1;
      else highest = 2'd0;
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Claim and per-symbol decisions, evaluated on the symbol's first beat
  wire symbol_beat = head_valid & ((head_type == BEAT_MARKER) | ((head_type == BEAT_START) & head_first));
  wire burst_begin = symbol_beat & (h_burst_start | !in_burst_reg);
  wire claim_bank_next = !last_claim_reg;
  wire claim_ok = !owned[claim_bank_next];
  wire now_has_bank = burst_begin ? claim_ok : has_bank_reg;
  wire now_bank = burst_begin ? claim_bank_next : bank_reg;
  wire now_loaded = burst_begin ? loaded_both[h_bank] : loaded_reg;
  wire now_erased = burst_begin ? 1'b0 : erased_reg;
  wire [3:0] now_count0 = burst_begin ? 4'd0 : count_reg[0];
  wire [3:0] now_count1 = burst_begin ? 4'd0 : count_reg[1];
  wire [3:0] now_target = burst_begin ? {1'b0, h_ml_m} + 4'd1 : preambles_reg;
  wire [3:0] now_index = h_pre_layer ? now_count1 : now_count0;
  wire now_record_sent = burst_begin ? 1'b0 : record_sent_reg;
  wire is_preamble = (h_kind == `MRX_KIND_PREAMBLE);
  wire is_data = (h_kind == `MRX_KIND_DATA);
  wire missing = (now_count0 < now_target) | ((NUM_LAYER > 1) & (now_count1 < now_target));
  wire usable = now_has_bank & now_loaded;
  // A burst without a bank needs a record only for a data symbol that reaches
  // the equalizer, so a run of dropped bursts queues nothing
  wire needs_record = now_has_bank | (is_data & !h_drop);
  wire send_record = symbol_beat & !now_record_sent & (!is_preamble | h_burst_end) & needs_record;
  wire send_end = symbol_beat & h_burst_end & (now_record_sent | send_record);
  // A preamble after the burst's record (after a data symbol, or ending the
  // burst) is not accumulated, because the bank may already be read or released
  wire late = now_record_sent | h_burst_end;
  wire       accumulate = is_preamble & !h_drop & (head_type == BEAT_START) & usable & !now_erased & !late &
      (now_index < now_target);
  wire [1:0] role_decided = accumulate ? ROLE_ACC :
      (is_data & !h_drop & (head_type == BEAT_START)) ? ROLE_CPE : ROLE_NONE;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_burst_reg      <= 1'b0;
      has_bank_reg      <= 1'b0;
      bank_reg          <= 1'b0;
      last_claim_reg    <= 1'b1;
      erased_reg        <= 1'b0;
      loaded_reg        <= 1'b0;
      count_reg[0]      <= 4'd0;
      count_reg[1]      <= 4'd0;
      preambles_reg     <= 4'd1;
      record_sent_reg   <= 1'b0;
      ramp_reg          <= 16'd0;
      claim_valid       <= 1'b0;
      claim_bank        <= 1'b0;
      claim_params      <= 36'd0;
      record_valid      <= 1'b0;
      record_data       <= 3'd0;
      end_valid         <= 1'b0;
      end_count         <= 8'd0;
      seen_count        <= 8'd0;
      ml_drop           <= 1'b0;
      symbol_role_reg   <= ROLE_NONE;
      symbol_first_reg  <= 1'b0;
      symbol_last_reg   <= 1'b0;
      symbol_layer_reg  <= 1'b0;
      symbol_mask_reg   <= 4'd0;
      symbol_erased_reg <= 1'b0;
    end else begin
      claim_valid  <= 1'b0;
      record_valid <= 1'b0;
      end_valid    <= 1'b0;
      ml_drop      <= 1'b0;
      if (symbol_beat && head_pop) begin
        if (!h_drop) seen_count <= seen_count + 8'd1;
        end_valid        <= send_end;
        end_count        <= seen_count + {7'd0, !h_drop};
        in_burst_reg     <= !h_burst_end;
        has_bank_reg     <= now_has_bank;
        bank_reg         <= now_bank;
        loaded_reg       <= now_loaded;
        preambles_reg    <= now_target;
        count_reg[0]     <= now_count0;
        count_reg[1]     <= now_count1;
        erased_reg       <= now_erased;
        record_sent_reg  <= now_record_sent | send_record;
        symbol_mask_reg  <= h_ant_mask;
        symbol_layer_reg <= h_pre_layer;
        symbol_role_reg  <= role_decided;
        if (burst_begin) begin
          ramp_reg <= h_bank ? ramp_both[31:16] : ramp_both[15:0];
          if (claim_ok) begin
            claim_valid    <= 1'b1;
            claim_bank     <= claim_bank_next;
            claim_params   <= {h_bank, h_fft_log2, h_cluster_size, h_first_sc, h_num_clusters, h_ml_m};
            last_claim_reg <= claim_bank_next;
          end
        end
        if (is_preamble && h_drop) begin
          erased_reg <= 1'b1;
        end else if (is_preamble && (head_type == BEAT_START)) begin
          if (!usable) begin
            ml_drop <= 1'b1;
          end else if (!now_erased && !late && (now_index < now_target)) begin
            symbol_first_reg <= (now_index == 4'd0);
            symbol_last_reg  <= (now_index == now_target - 4'd1);
            if (h_pre_layer) count_reg[1] <= now_count1 + 4'd1;
            else count_reg[0] <= now_count0 + 4'd1;
          end
        end else if (is_data && !h_drop && (head_type == BEAT_START)) begin
          symbol_erased_reg <= now_erased | !usable | missing;
        end
        if (send_record) begin
          record_valid <= 1'b1;
          record_data  <= {now_has_bank, now_bank, now_erased | !usable | missing};
          if (!is_preamble) erased_reg <= now_erased | !usable | missing;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Subcarrier of every pilot
  // --------------------------------------------------------------------------
  wire           walk_restart = head_valid & (head_type == BEAT_START) & head_pop;
  wire           walk_valid;
  wire    [11:0] walk_base;
  reg            cluster_valid_reg;
  reg     [11:0] cluster_base_reg;
  reg     [ 5:0] pointer_reg;
  wire           is_pilot = head_valid & (head_type == BEAT_PILOT);
  wire           pilot_active = (frame_role_reg != ROLE_NONE);
  wire           need_cluster = !cluster_valid_reg;
  wire    [11:0] base_now = need_cluster ? walk_base : cluster_base_reg;

  // Pilot positions of the frame's row at or above the pointer
  reg     [31:0] remaining;
  reg     [ 5:0] pilot_position;
  reg            more_after;
  integer        position;

  always @(*) begin
    for (position = 0; position < 32; position = position + 1) begin
      remaining[position] = pattern[{frame_bank_reg, frame_row_reg, position[4:0], 1'b1}] &&
          (position < frame_size_reg) && (position >= pointer_reg);
    end
    pilot_position = 6'd0;
    for (position = 31; position >= 0; position = position - 1)
    if (remaining[position]) pilot_position = position[5:0];
    more_after = 1'b0;
    for (position = 0; position < 32; position = position + 1)
    if (remaining[position] && (position > pilot_position)) more_after = 1'b1;
  end

  wire [5:0] position_now = frame_preamble_reg ? pointer_reg : pilot_position;
  wire       cluster_end = frame_preamble_reg ? (pointer_reg == frame_size_reg - 6'd1) : !more_after;
  wire       pilot_go = !pilot_active | !need_cluster | walk_valid;
  wire       pilot_use = is_pilot & pilot_active & pilot_go;

  assign head_pop = head_valid & ((head_type != BEAT_PILOT) | pilot_go);

  mrx_ffit_ml_walk u_walk (
      .clk         (clk),
      .rst_n       (rst_n),
      .restart     (walk_restart),
      .bank        (h_bank),
      .first_sc    (h_first_sc),
      .cluster_size(h_cluster_size),
      .num_clusters(h_num_clusters),
      .allocation  (allocation),
      .pop         (pilot_use & need_cluster),
      .head_valid  (walk_valid),
      .head_base   (walk_base)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      frame_role_reg    <= ROLE_NONE;
      cluster_valid_reg <= 1'b0;
      pointer_reg       <= 6'd0;
    end else if (walk_restart) begin
      frame_role_reg    <= head_first ? role_decided : symbol_role_reg;
      cluster_valid_reg <= 1'b0;
      pointer_reg       <= 6'd0;
    end else if (pilot_use) begin
      cluster_valid_reg <= !cluster_end;
      pointer_reg       <= cluster_end ? 6'd0 : position_now + 6'd1;
    end else if (head_valid && head_pop && (head_type == BEAT_MARKER)) begin
      frame_role_reg <= ROLE_NONE;
    end
  end

  always @(posedge clk) begin
    if (walk_restart) begin
      frame_ant_reg      <= head_ant;
      frame_size_reg     <= h_cluster_size;
      frame_bank_reg     <= h_bank;
      frame_row_reg      <= h_row;
      frame_preamble_reg <= (h_kind == `MRX_KIND_PREAMBLE);
    end
    if (pilot_use && need_cluster) cluster_base_reg <= walk_base;
  end

  // --------------------------------------------------------------------------
  // Pilot stage: CPE pilots leave here, preamble pilots enter the ramp
  // --------------------------------------------------------------------------
  wire        frame_end = head_valid & head_pop & (head_type == BEAT_END);
  wire [11:0] pilot_sc = base_now + {6'd0, position_now};
  wire [ 2:0] pilot_sub = (NUM_LAYER > 1) ? {frame_ant_reg, head_layer} : {1'b0, frame_ant_reg};
  wire [ 1:0] last_ant = highest(symbol_mask_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      cpe_valid <= 1'b0;
      cpe_data  <= 50'd0;
    end else begin
      cpe_valid <= (pilot_use & (frame_role_reg == ROLE_CPE)) |
          (frame_end & (frame_role_reg == ROLE_CPE) & (frame_ant_reg == last_ant));
      cpe_data <= {frame_end, has_bank_reg & !symbol_erased_reg, bank_reg, pilot_sub, pilot_sc, head_raw};
    end
  end

  // A pass is announced before its trigger leaves the accumulation, so a CPE
  // pilot of the next frame already finds its sub-bank pending
  wire [2:0] acc_sub = (NUM_LAYER > 1) ? {frame_ant_reg, symbol_layer_reg} : {1'b0, frame_ant_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      announce_valid <= 1'b0;
      announce_bank  <= 1'b0;
      announce_sub   <= {SUB_W{1'b0}};
    end else begin
      announce_valid <= frame_end & symbol_last_reg & (frame_role_reg == ROLE_ACC);
      announce_bank  <= bank_reg;
      announce_sub   <= acc_sub[SUB_W-1:0];
    end
  end

  reg        s1_valid_reg;
  reg        s1_flush_reg;
  reg        s1_trigger_reg;
  reg [11:0] s1_sc_reg;
  reg [31:0] s1_raw_reg;
  reg [ 2:0] s1_sub_reg;
  reg        s1_first_reg;
  reg        s1_bank_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= (pilot_use | frame_end) & (frame_role_reg == ROLE_ACC);
    end
  end

  always @(posedge clk) begin
    if ((pilot_use | frame_end) && (frame_role_reg == ROLE_ACC)) begin
      s1_flush_reg   <= frame_end;
      s1_trigger_reg <= frame_end & symbol_last_reg;
      s1_sc_reg      <= pilot_sc;
      s1_raw_reg     <= head_raw;
      s1_sub_reg     <= acc_sub;
      s1_first_reg   <= symbol_first_reg;
      s1_bank_reg    <= bank_reg;
    end
  end

  // Ramp angle (sc * RAMP) mod 2^16
  reg         s2_valid_reg;
  reg         s2_flush_reg;
  reg         s2_trigger_reg;
  reg  [11:0] s2_sc_reg;
  reg  [31:0] s2_raw_reg;
  reg  [ 2:0] s2_sub_reg;
  reg  [11:0] s2_angle_reg;
  reg         s2_first_reg;
  reg         s2_bank_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [27:0] angle_full = s1_sc_reg * ramp_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (!rst_n) s2_valid_reg <= 1'b0;
    else s2_valid_reg <= s1_valid_reg;
  end

  always @(posedge clk) begin
    if (s1_valid_reg) begin
      s2_flush_reg   <= s1_flush_reg;
      s2_trigger_reg <= s1_trigger_reg;
      s2_sc_reg      <= s1_sc_reg;
      s2_raw_reg     <= s1_raw_reg;
      s2_sub_reg     <= s1_sub_reg;
      s2_angle_reg   <= angle_full[15:4];
      s2_first_reg   <= s1_first_reg;
      s2_bank_reg    <= s1_bank_reg;
    end
  end

  wire    [31:0] ramped;
  reg     [ 3:0] rotate_valid_reg;
  reg     [ 6:0] rotate_side_reg  [0:3];
  integer        stage;

  mrx_ffit_ml_rotate u_rotate (
      .clk        (clk),
      .enable     (s2_valid_reg),
      .conjugate  (1'b0),
      .angle_index(s2_angle_reg),
      .data_in    (s2_raw_reg),
      .data_out   (ramped)
  );

  always @(posedge clk) begin
    if (!rst_n) rotate_valid_reg <= 4'd0;
    else rotate_valid_reg <= {rotate_valid_reg[2:0], s2_valid_reg};
  end

  always @(posedge clk) begin
    rotate_side_reg[0] <= {s2_first_reg, s2_bank_reg, s2_flush_reg, s2_trigger_reg, s2_sub_reg};
    for (stage = 1; stage < 4; stage = stage + 1) rotate_side_reg[stage] <= rotate_side_reg[stage-1];
  end

  reg [11:0] rotate_sc_reg[0:3];
  always @(posedge clk) begin
    rotate_sc_reg[0] <= s2_sc_reg;
    for (stage = 1; stage < 4; stage = stage + 1) rotate_sc_reg[stage] <= rotate_sc_reg[stage-1];
  end

  wire        x_valid = rotate_valid_reg[3];
  wire        x_first = rotate_side_reg[3][6];
  wire        x_bank = rotate_side_reg[3][5];
  wire        x_flush = rotate_side_reg[3][4];
  wire        x_trigger = rotate_side_reg[3][3];
  wire [ 2:0] x_sub = rotate_side_reg[3][2:0];
  wire [11:0] x_sc = rotate_sc_reg[3];

  // --------------------------------------------------------------------------
  // Accumulation into the bank
  // --------------------------------------------------------------------------
  wire        accumulate_busy;
  wire        accumulate_overflow;

  mrx_ffit_ml_accumulate #(
      .SUB_W (SUB_W),
      .ADDR_W(ADDR_W),
      .WORD_W(WORD_W)
  ) u_accumulate (
      .clk          (clk),
      .rst_n        (rst_n),
      .x_valid      (x_valid),
      .x_first      (x_first),
      .x_bank       (x_bank),
      .x_flush      (x_flush),
      .x_trigger    (x_trigger),
      .x_sub        (x_sub),
      .x_sc         (x_sc),
      .ramped       (ramped),
      .acc_req_valid(acc_req_valid),
      .acc_req_write(acc_req_write),
      .acc_req_bank (acc_req_bank),
      .acc_req_sub  (acc_req_sub),
      .acc_req_addr (acc_req_addr),
      .acc_req_wdata(acc_req_wdata),
      .acc_rd_data  (acc_rd_data),
      .trigger_valid(trigger_valid),
      .trigger_bank (trigger_bank),
      .trigger_sub  (trigger_sub),
      .busy         (accumulate_busy),
      .overflow     (accumulate_overflow)
  );

  assign busy = head_valid | s1_valid_reg | s2_valid_reg | (|rotate_valid_reg) | accumulate_busy |
      claim_valid | record_valid | end_valid | cpe_valid | ml_drop;
  assign overflow = (ls_ffit_valid & !queue_ready) | accumulate_overflow;

  // Preamble words and pass requests still on their way to the pass queue
  assign accumulating = s1_valid_reg | s2_valid_reg | (|rotate_valid_reg) | accumulate_busy;

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused = ^{s2_sc_reg, head[1:0], queue_level};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
