// ============================================================================
// mrx_cp_framer.v : frame start, symbol timing and window marking
// ============================================================================

`include "mrx_defs.vh"

module mrx_cp_framer #(
    parameter integer NUM_ANT      = 4,
    parameter integer FFT_LOG2_MAX = 12,
    parameter integer QUEUE_LOG2   = 6
) (
    input wire clk,
    input wire rst_n,

    // fe link
    input wire               fe_valid,
    input wire [        1:0] fe_ant,
    input wire [       31:0] fe_index,
    input wire [       31:0] fe_data,
    input wire [NUM_ANT-1:0] fe_running,

    // sync link
    input  wire        sync_start_valid,
    input  wire [31:0] sync_start_index,
    input  wire        sync_step_valid,
    input  wire [ 1:0] sync_step,
    output wire        cp_framing,
    output wire        cp_frame_end,

    // ctl frame link
    output wire                   cp_frame_req,
    input  wire                   ctl_frame_ack,
    input  wire                   ctl_frame_ok,
    input  wire [`MRX_DESC_W-1:0] act_tmpl,
    input  wire [            8:0] act_num_symbols,
    input  wire                   act_continue,
    output wire                   sched_rd_en,
    output wire                   sched_rd_bank,
    output wire [            7:0] sched_rd_addr,
    input  wire [           15:0] sched_rd_data,
    output wire                   desc_capture_valid,
    output wire                   desc_capture_bank,

    // power manager
    input  wire [NUM_ANT-1:0] pm_ant_request,
    output wire [NUM_ANT-1:0] cp_ant_hold,
    output wire               cp_sym_start,

    // window queue
    input  wire                   queue_full,
    input  wire                   queue_spare,
    input  wire [ QUEUE_LOG2-1:0] queue_tail,
    output wire                   cap_valid,
    output wire [`MRX_DESC_W-1:0] cap_desc,
    output wire [    NUM_ANT-1:0] cap_mask,

    // marked beats to the lanes
    output wire                  beat_valid,
    output wire [           1:0] beat_ant,
    output wire [          31:0] beat_data,
    output wire [          15:0] beat_mag,
    output wire                  beat_wr_old,
    output wire                  beat_close,
    output wire                  beat_wr_new,
    output wire [QUEUE_LOG2-1:0] beat_entry_new,

    // windows with a lane that missed a sample
    output wire [             1:0] miss_valid,
    output wire [2*QUEUE_LOG2-1:0] miss_entry,

    // status
    output wire late_start,
    output wire armed_drop,
    output wire lost_symbol,
    output wire busy
);

  // --------------------------------------------------------------------------
  // Widths and states
  // --------------------------------------------------------------------------
  localparam integer POS_W = FFT_LOG2_MAX + 1;
  localparam integer Q = QUEUE_LOG2;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_CHECK = 3'd1;
  localparam [2:0] ST_REQUEST = 3'd2;
  localparam [2:0] ST_ARMED = 3'd3;
  localparam [2:0] ST_RUN = 3'd4;

  localparam [1:0] CONT_NONE = 2'd0;
  localparam [1:0] CONT_WAIT = 2'd1;
  localparam [1:0] CONT_OK = 2'd2;
  localparam [1:0] CONT_STOP = 2'd3;

  localparam [1:0] STEP_LATE = 2'b11;
  localparam [1:0] STEP_EARLY = 2'b01;

  // --------------------------------------------------------------------------
  // Frame numerology from the template
  // --------------------------------------------------------------------------
  wire [       3:0] tmpl_log2 = act_tmpl[`MRX_DESC_FFT_LOG2];
  wire [       1:0] tmpl_guard = act_tmpl[`MRX_DESC_GUARD];
  wire [      10:0] tmpl_offset = act_tmpl[`MRX_DESC_WIN_OFFSET];
  wire [ POS_W-1:0] tmpl_n = {{(POS_W - 1) {1'b0}}, 1'b1} << tmpl_log2;
  wire [ POS_W-1:0] tmpl_g = tmpl_n >> ({1'b0, tmpl_guard} + 3'd2);
  wire [ POS_W-1:0] tmpl_len_m2 = tmpl_n + tmpl_g - {{(POS_W - 2) {1'b0}}, 2'd2};
  // Upper bits stay unused, the offset never exceeds G
  /* verilator lint_off UNUSEDSIGNAL */
  wire [POS_W+10:0] tmpl_off_ext = {{POS_W{1'b0}}, tmpl_offset};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ POS_W-1:0] tmpl_off_wide = tmpl_off_ext[POS_W-1:0];
  wire [ POS_W-1:0] tmpl_win_pos = tmpl_g - tmpl_off_wide;
  wire [ POS_W-1:0] tmpl_n_m1 = tmpl_n - 1'b1;

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  reg [2:0] state_reg, state_next;
  reg [1:0] cont_reg, cont_next;
  reg [31:0] start_index_reg, start_index_next;
  reg start_seen_reg, start_seen_next;
  reg [31:0] last_index_reg, last_index_next;
  reg seen_reg, seen_next;

  reg [POS_W-1:0] cur_len_m2_reg, cur_len_m2_next;
  reg [POS_W-1:0] cur_win_pos_reg, cur_win_pos_next;
  reg [POS_W-1:0] cur_n_m1_reg, cur_n_m1_next;
  reg [8:0] cur_num_reg, cur_num_next;
  reg cur_continue_reg, cur_continue_next;
  reg [POS_W-1:0] nxt_len_m2_reg, nxt_len_m2_next;
  reg [POS_W-1:0] nxt_win_pos_reg, nxt_win_pos_next;
  reg [POS_W-1:0] nxt_n_m1_reg, nxt_n_m1_next;
  reg [8:0] nxt_num_reg, nxt_num_next;
  reg nxt_continue_reg, nxt_continue_next;

  reg [15:0] sched_entry_reg, sched_entry_next;
  reg sched_ready_reg, sched_ready_next;
  reg sched_pend1_reg, sched_pend2_reg, sched_pend3_reg;
  reg sched_en_reg, sched_en_next;
  reg sched_bank_reg, sched_bank_next;
  reg [7:0] sched_addr_reg, sched_addr_next;

  reg [POS_W-1:0] pos_reg, pos_next;
  reg [POS_W-1:0] sym_last_reg, sym_last_next;
  reg [8:0] sym_index_reg, sym_index_next;
  reg [1:0] step_pending_reg, step_pending_next;
  reg [1:0] step_taken_reg, step_taken_next;
  reg step_seen_reg, step_seen_next;
  reg sym_window_reg, sym_window_next;
  reg [Q-1:0] sym_entry_reg, sym_entry_next;
  reg [NUM_ANT-1:0] sym_mask_reg, sym_mask_next;

  reg [7:0] burst_sym_reg, burst_sym_next;
  reg [3:0] step_acc_reg, step_acc_next;
  reg [NUM_ANT-1:0] prev_mask_reg, prev_mask_next;
  reg lost_prev_reg, lost_prev_next;
  reg burst_open_reg, burst_open_next;

  reg frame_req_reg, frame_req_next;
  reg frame_end_reg, frame_end_next;
  reg capture_reg, capture_next;
  reg capture_bank_reg, capture_bank_next;
  reg [`MRX_DESC_W-1:0] cap_desc_reg, cap_desc_next;
  reg [NUM_ANT-1:0] cap_mask_reg, cap_mask_next;
  reg late_reg, late_next;
  reg lost_reg, lost_next;
  reg armed_drop_reg, armed_drop_next;
  reg sym_start_reg;

  // Input stage
  reg s1_valid_reg;
  reg [1:0] s1_ant_reg;
  reg [31:0] s1_index_reg;
  reg [31:0] s1_data_reg;
  reg [NUM_ANT-1:0] s1_running_reg;

  // --------------------------------------------------------------------------
  // Sample index
  // --------------------------------------------------------------------------
  wire new_sample = s1_valid_reg & (~seen_reg | (s1_index_reg != last_index_reg));
  wire [31:0] start_distance = start_index_reg - last_index_reg;
  wire start_ahead = ~start_distance[31] & (start_distance != 32'd0);
  wire step_legal = (sync_step == STEP_LATE) | (sync_step == STEP_EARLY);

  // Last symbol of a frame, decided from registers ahead of the symbol start
  wire first_is_last = (nxt_num_reg == 9'd1);
  wire next_is_last = (sym_index_reg + 9'd2 == cur_num_reg);

  // --------------------------------------------------------------------------
  // Next-state logic
  // --------------------------------------------------------------------------
  reg do_symbol;
  reg frame_switch;
  reg [8:0] sym_j;
  reg [1:0] step_prev;
  reg [POS_W-1:0] f_len_m2;
  reg [POS_W-1:0] f_win_pos;
  reg [POS_W-1:0] f_n_m1;
  reg [1:0] kind;
  reg burst_start;
  reg [NUM_ANT-1:0] mask;
  reg [3:0] mask4;
  reg take;
  reg leave_open;
  reg close_burst;
  reg [3:0] step_sum;
  reg window_start;
  reg [Q-1:0] window_entry;
  reg [NUM_ANT-1:0] window_mask;
  reg [`MRX_DESC_W-1:0] desc;

  always @* begin
    state_next = state_reg;
    cont_next = cont_reg;
    start_index_next = start_index_reg;
    start_seen_next = start_seen_reg;
    last_index_next = last_index_reg;
    seen_next = seen_reg;
    cur_len_m2_next = cur_len_m2_reg;
    cur_win_pos_next = cur_win_pos_reg;
    cur_n_m1_next = cur_n_m1_reg;
    cur_num_next = cur_num_reg;
    cur_continue_next = cur_continue_reg;
    nxt_len_m2_next = nxt_len_m2_reg;
    nxt_win_pos_next = nxt_win_pos_reg;
    nxt_n_m1_next = nxt_n_m1_reg;
    nxt_num_next = nxt_num_reg;
    nxt_continue_next = nxt_continue_reg;
    sched_entry_next = sched_entry_reg;
    sched_ready_next = sched_ready_reg;
    sched_en_next = 1'b0;
    sched_bank_next = sched_bank_reg;
    sched_addr_next = sched_addr_reg;
    pos_next = pos_reg;
    sym_last_next = sym_last_reg;
    sym_index_next = sym_index_reg;
    step_pending_next = step_pending_reg;
    step_taken_next = step_taken_reg;
    step_seen_next = step_seen_reg;
    sym_window_next = sym_window_reg;
    sym_entry_next = sym_entry_reg;
    sym_mask_next = sym_mask_reg;
    burst_sym_next = burst_sym_reg;
    step_acc_next = step_acc_reg;
    prev_mask_next = prev_mask_reg;
    lost_prev_next = lost_prev_reg;
    burst_open_next = burst_open_reg;
    frame_req_next = 1'b0;
    frame_end_next = 1'b0;
    capture_next = 1'b0;
    capture_bank_next = capture_bank_reg;
    cap_desc_next = cap_desc_reg;
    cap_mask_next = cap_mask_reg;
    late_next = 1'b0;
    lost_next = 1'b0;
    armed_drop_next = 1'b0;

    do_symbol = 1'b0;
    frame_switch = 1'b0;
    sym_j = 9'd0;
    step_prev = 2'b00;
    f_len_m2 = cur_len_m2_reg;
    f_win_pos = cur_win_pos_reg;
    f_n_m1 = cur_n_m1_reg;
    kind = sched_entry_reg[1:0];
    burst_start = sched_entry_reg[3];
    mask = pm_ant_request & s1_running_reg;
    mask4 = 4'd0;
    take = 1'b0;
    leave_open = 1'b0;
    close_burst = 1'b0;
    step_sum = 4'd0;
    window_start = 1'b0;
    window_entry = sym_entry_reg;
    window_mask = sym_mask_reg;
    desc = act_tmpl;

    // Sample index tracking
    if (new_sample) begin
      last_index_next = s1_index_reg;
      seen_next = 1'b1;
      if (s1_index_reg == start_index_reg) start_seen_next = 1'b1;
    end

    // Schedule read return
    if (sched_pend3_reg) begin
      sched_entry_next = sched_rd_data;
      sched_ready_next = 1'b1;
    end

    // Timing step requests
    if (sync_step_valid && step_legal && state_reg == ST_RUN) step_pending_next = sync_step;

    // Frame start and symbol boundaries
    case (state_reg)
      ST_IDLE: begin
        if (sync_start_valid) begin
          start_index_next = sync_start_index;
          start_seen_next = 1'b0;
          state_next = ST_CHECK;
        end
      end

      ST_CHECK: begin
        if (start_seen_reg || (seen_reg && !start_ahead)) begin
          late_next  = 1'b1;
          state_next = ST_IDLE;
        end else begin
          frame_req_next = 1'b1;
          state_next = ST_REQUEST;
        end
      end

      ST_REQUEST: begin
        if (ctl_frame_ack) begin
          if (ctl_frame_ok) begin
            nxt_len_m2_next = tmpl_len_m2;
            nxt_win_pos_next = tmpl_win_pos;
            nxt_n_m1_next = tmpl_n_m1;
            nxt_num_next = act_num_symbols;
            nxt_continue_next = act_continue;
            sched_en_next = 1'b1;
            sched_bank_next = act_tmpl[`MRX_DESC_BANK];
            sched_addr_next = 8'd0;
            sched_ready_next = 1'b0;
            state_next = ST_ARMED;
          end else begin
            state_next = ST_IDLE;
          end
        end
      end

      ST_ARMED: begin
        if (start_seen_reg) begin
          late_next = 1'b1;
          armed_drop_next = 1'b1;
          state_next = ST_IDLE;
        end else if (new_sample && s1_index_reg == start_index_reg) begin
          if (sched_ready_reg) begin
            do_symbol = 1'b1;
            frame_switch = 1'b1;
            sym_j = 9'd0;
            step_prev = 2'b00;
            step_taken_next = 2'b00;
            step_pending_next = 2'b00;
            state_next = ST_RUN;
          end else begin
            late_next = 1'b1;
            armed_drop_next = 1'b1;
            state_next = ST_IDLE;
          end
        end
      end

      ST_RUN: begin
        if (new_sample) begin
          if (pos_reg == sym_last_reg) begin
            step_prev = step_taken_reg;
            if (sym_index_reg + 1'b1 == cur_num_reg) begin
              frame_end_next = 1'b1;
              if (cont_reg == CONT_OK) begin
                do_symbol = 1'b1;
                frame_switch = 1'b1;
                sym_j = 9'd0;
              end else begin
                state_next = ST_IDLE;
                step_pending_next = 2'b00;
              end
              cont_next = CONT_NONE;
            end else begin
              do_symbol = 1'b1;
              sym_j = sym_index_reg + 1'b1;
            end
          end else begin
            pos_next = pos_reg + 1'b1;
            // Step taken on the next-to-last sample of an unstepped symbol
            if (pos_next == cur_len_m2_reg) begin
              sym_last_next = cur_len_m2_reg + 1'b1 + {{(POS_W - 2) {step_pending_reg[1]}},
                                                       step_pending_reg};
              step_taken_next = step_pending_reg;
              step_pending_next = (sync_step_valid && step_legal) ? sync_step : 2'b00;
            end
          end
        end

        // Continuation answer
        if (cont_reg == CONT_WAIT && ctl_frame_ack) begin
          if (ctl_frame_ok) begin
            nxt_len_m2_next = tmpl_len_m2;
            nxt_win_pos_next = tmpl_win_pos;
            nxt_n_m1_next = tmpl_n_m1;
            nxt_num_next = act_num_symbols;
            nxt_continue_next = act_continue;
            sched_en_next = 1'b1;
            sched_bank_next = act_tmpl[`MRX_DESC_BANK];
            sched_addr_next = 8'd0;
            sched_ready_next = 1'b0;
            cont_next = CONT_OK;
          end else begin
            cont_next = CONT_STOP;
          end
        end
      end

      default: state_next = ST_IDLE;
    endcase

    // Symbol start
    if (frame_switch) begin
      cur_len_m2_next = nxt_len_m2_reg;
      cur_win_pos_next = nxt_win_pos_reg;
      cur_n_m1_next = nxt_n_m1_reg;
      cur_num_next = nxt_num_reg;
      cur_continue_next = nxt_continue_reg;
      f_len_m2 = nxt_len_m2_reg;
      f_win_pos = nxt_win_pos_reg;
      f_n_m1 = nxt_n_m1_reg;
    end

    if (do_symbol) begin
      pos_next = {POS_W{1'b0}};
      sym_last_next = f_len_m2 + 1'b1;
      sym_index_next = sym_j;
      sched_ready_next = 1'b0;
      if (step_prev != 2'b00) step_seen_next = 1'b1;

      // Counters that run over every symbol of a burst
      step_sum = step_acc_reg + {{2{step_prev[1]}}, step_prev};
      if (burst_start) begin
        burst_sym_next = 8'd0;
        step_acc_next  = 4'd0;
      end else begin
        burst_sym_next = burst_sym_reg + 1'b1;
        if (step_prev == STEP_EARLY && step_acc_reg == 4'd7) step_acc_next = 4'd7;
        else if (step_prev == STEP_LATE && step_acc_reg == 4'd8) step_acc_next = 4'd8;
        else step_acc_next = step_sum;
      end

      // Descriptor
      desc[`MRX_DESC_SYMBOL] = sym_j[7:0];
      desc[`MRX_DESC_KIND] = kind;
      desc[`MRX_DESC_PRE_LAYER] = sched_entry_reg[2];
      desc[`MRX_DESC_BURST_START] = burst_start;
      desc[`MRX_DESC_BURST_END] = sched_entry_reg[4];
      desc[`MRX_DESC_USER] = sched_entry_reg[8:5];
      desc[`MRX_DESC_MOD0] = sched_entry_reg[10:9];
      desc[`MRX_DESC_MOD1] = sched_entry_reg[12:11];
      desc[`MRX_DESC_REPORT] = sched_entry_reg[15:13];
      desc[`MRX_DESC_BURST_SYM] = burst_sym_next;
      desc[`MRX_DESC_SEG_START] = burst_start | step_seen_next | (mask != prev_mask_reg) |
          lost_prev_reg;
      desc[`MRX_DESC_STEP_ACC] = step_acc_next;
      mask4 = 4'd0;
      mask4[NUM_ANT-1:0] = mask;
      desc[`MRX_DESC_ANT_MASK] = mask4;
      desc[`MRX_DESC_DROP] = 1'b0;
      desc[`MRX_DESC_FRAME_LAST] = frame_switch ? first_is_last : next_is_last;
      desc[`MRX_DESC_RSVD] = 1'b0;

      // A symbol that leaves its burst open takes an entry only if one stays
      // free, so that a skip after it always finds one for the burst-end marker.
      leave_open = !(desc[`MRX_DESC_BURST_END] | desc[`MRX_DESC_FRAME_LAST]);
      take = (kind != `MRX_KIND_SKIP) && (leave_open ? queue_spare : !queue_full);
      close_burst = (kind == `MRX_KIND_SKIP) && burst_open_reg;

      if (take) begin
        capture_next = 1'b1;
        capture_bank_next = act_tmpl[`MRX_DESC_BANK];
        cap_desc_next = desc;
        cap_mask_next = mask;
        prev_mask_next = mask;
        lost_prev_next = 1'b0;
        step_seen_next = 1'b0;
        burst_open_next = leave_open;
      end else if (close_burst) begin
        // A skip after a symbol that left its burst open ends the burst. Skip
        // symbols have no descriptor downstream, so the end travels as a
        // marker with no windows, which every later unit passes in order.
        capture_next = 1'b1;
        capture_bank_next = act_tmpl[`MRX_DESC_BANK];
        cap_desc_next = desc;
        cap_desc_next[`MRX_DESC_BURST_START] = 1'b0;
        cap_desc_next[`MRX_DESC_BURST_END] = 1'b1;
        cap_desc_next[`MRX_DESC_REPORT] = 3'd0;
        cap_desc_next[`MRX_DESC_ANT_MASK] = 4'd0;
        cap_mask_next = {NUM_ANT{1'b0}};
        burst_open_next = 1'b0;
      end else if (kind != `MRX_KIND_SKIP) begin
        lost_next = 1'b1;
        lost_prev_next = 1'b1;
      end
      sym_window_next = take;
      sym_entry_next  = queue_tail;
      sym_mask_next   = mask;

      // Prefetch the next entry, or ask for the next frame
      if (!desc[`MRX_DESC_FRAME_LAST]) begin
        sched_en_next   = 1'b1;
        sched_bank_next = act_tmpl[`MRX_DESC_BANK];
        sched_addr_next = sym_j[7:0] + 1'b1;
      end else if (frame_switch ? nxt_continue_reg : cur_continue_reg) begin
        frame_req_next = 1'b1;
        cont_next = CONT_WAIT;
      end else begin
        cont_next = CONT_STOP;
      end
    end

    // Window of the symbol, opened on its window position
    if (new_sample && (state_next == ST_RUN) && (pos_next == f_win_pos) &&
        (do_symbol ? take : sym_window_reg)) begin
      window_start = 1'b1;
      window_entry = do_symbol ? queue_tail : sym_entry_reg;
      window_mask  = do_symbol ? mask : sym_mask_reg;
    end
  end

  // --------------------------------------------------------------------------
  // State registers
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
      cont_reg <= CONT_NONE;
      start_index_reg <= 32'd0;
      start_seen_reg <= 1'b0;
      last_index_reg <= 32'd0;
      seen_reg <= 1'b0;
      cur_len_m2_reg <= {POS_W{1'b0}};
      cur_win_pos_reg <= {POS_W{1'b0}};
      cur_n_m1_reg <= {POS_W{1'b0}};
      cur_num_reg <= 9'd0;
      cur_continue_reg <= 1'b0;
      nxt_len_m2_reg <= {POS_W{1'b0}};
      nxt_win_pos_reg <= {POS_W{1'b0}};
      nxt_n_m1_reg <= {POS_W{1'b0}};
      nxt_num_reg <= 9'd0;
      nxt_continue_reg <= 1'b0;
      sched_entry_reg <= 16'd0;
      sched_ready_reg <= 1'b0;
      sched_pend1_reg <= 1'b0;
      sched_pend2_reg <= 1'b0;
      sched_pend3_reg <= 1'b0;
      sched_en_reg <= 1'b0;
      sched_bank_reg <= 1'b0;
      sched_addr_reg <= 8'd0;
      pos_reg <= {POS_W{1'b0}};
      sym_last_reg <= {POS_W{1'b0}};
      sym_index_reg <= 9'd0;
      step_pending_reg <= 2'b00;
      step_taken_reg <= 2'b00;
      step_seen_reg <= 1'b0;
      sym_window_reg <= 1'b0;
      sym_entry_reg <= {Q{1'b0}};
      sym_mask_reg <= {NUM_ANT{1'b0}};
      burst_sym_reg <= 8'd0;
      step_acc_reg <= 4'd0;
      prev_mask_reg <= {NUM_ANT{1'b0}};
      lost_prev_reg <= 1'b0;
      burst_open_reg <= 1'b0;
      frame_req_reg <= 1'b0;
      frame_end_reg <= 1'b0;
      capture_reg <= 1'b0;
      capture_bank_reg <= 1'b0;
      cap_desc_reg <= {`MRX_DESC_W{1'b0}};
      cap_mask_reg <= {NUM_ANT{1'b0}};
      late_reg <= 1'b0;
      lost_reg <= 1'b0;
      armed_drop_reg <= 1'b0;
      sym_start_reg <= 1'b0;
    end else begin
      state_reg <= state_next;
      cont_reg <= cont_next;
      start_index_reg <= start_index_next;
      start_seen_reg <= start_seen_next;
      last_index_reg <= last_index_next;
      seen_reg <= seen_next;
      cur_len_m2_reg <= cur_len_m2_next;
      cur_win_pos_reg <= cur_win_pos_next;
      cur_n_m1_reg <= cur_n_m1_next;
      cur_num_reg <= cur_num_next;
      cur_continue_reg <= cur_continue_next;
      nxt_len_m2_reg <= nxt_len_m2_next;
      nxt_win_pos_reg <= nxt_win_pos_next;
      nxt_n_m1_reg <= nxt_n_m1_next;
      nxt_num_reg <= nxt_num_next;
      nxt_continue_reg <= nxt_continue_next;
      sched_entry_reg <= sched_entry_next;
      sched_ready_reg <= sched_ready_next;
      sched_pend1_reg <= sched_en_reg;
      sched_pend2_reg <= sched_pend1_reg;
      sched_pend3_reg <= sched_pend2_reg;
      sched_en_reg <= sched_en_next;
      sched_bank_reg <= sched_bank_next;
      sched_addr_reg <= sched_addr_next;
      pos_reg <= pos_next;
      sym_last_reg <= sym_last_next;
      sym_index_reg <= sym_index_next;
      step_pending_reg <= step_pending_next;
      step_taken_reg <= step_taken_next;
      step_seen_reg <= step_seen_next;
      sym_window_reg <= sym_window_next;
      sym_entry_reg <= sym_entry_next;
      sym_mask_reg <= sym_mask_next;
      burst_sym_reg <= burst_sym_next;
      step_acc_reg <= step_acc_next;
      prev_mask_reg <= prev_mask_next;
      lost_prev_reg <= lost_prev_next;
      burst_open_reg <= burst_open_next;
      frame_req_reg <= frame_req_next;
      frame_end_reg <= frame_end_next;
      capture_reg <= capture_next;
      capture_bank_reg <= capture_bank_next;
      cap_desc_reg <= cap_desc_next;
      cap_mask_reg <= cap_mask_next;
      late_reg <= late_next;
      lost_reg <= lost_next;
      armed_drop_reg <= armed_drop_next;
      sym_start_reg <= do_symbol;
    end
  end

  // --------------------------------------------------------------------------
  // Input stage
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
      s1_ant_reg <= 2'd0;
      s1_index_reg <= 32'd0;
      s1_data_reg <= 32'd0;
      s1_running_reg <= {NUM_ANT{1'b0}};
    end else begin
      s1_valid_reg <= fe_valid;
      s1_ant_reg <= fe_ant;
      s1_index_reg <= fe_index;
      s1_data_reg <= fe_data;
      s1_running_reg <= fe_running;
    end
  end

  // --------------------------------------------------------------------------
  // Window marking
  // --------------------------------------------------------------------------
  wire               open_valid;
  wire [NUM_ANT-1:0] open_mask;
  wire               marker_busy;

  mrx_cp_marker #(
      .NUM_ANT     (NUM_ANT),
      .FFT_LOG2_MAX(FFT_LOG2_MAX),
      .QUEUE_LOG2  (QUEUE_LOG2)
  ) u_marker (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (s1_valid_reg),
      .in_ant        (s1_ant_reg),
      .in_data       (s1_data_reg),
      .new_sample    (new_sample),
      .window_start  (window_start),
      .window_entry  (window_entry),
      .window_mask   (window_mask),
      .window_n_m1   (f_n_m1),
      .open_valid    (open_valid),
      .open_mask     (open_mask),
      .beat_valid    (beat_valid),
      .beat_ant      (beat_ant),
      .beat_data     (beat_data),
      .beat_mag      (beat_mag),
      .beat_wr_old   (beat_wr_old),
      .beat_close    (beat_close),
      .beat_wr_new   (beat_wr_new),
      .beat_entry_new(beat_entry_new),
      .miss_valid    (miss_valid),
      .miss_entry    (miss_entry),
      .busy          (marker_busy)
  );

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  assign cp_framing = (state_reg == ST_RUN) | (state_reg == ST_ARMED);
  assign cp_frame_end = frame_end_reg;
  assign cp_frame_req = frame_req_reg;
  assign sched_rd_en = sched_en_reg;
  assign sched_rd_bank = sched_bank_reg;
  assign sched_rd_addr = sched_addr_reg;
  assign desc_capture_valid = capture_reg;
  assign desc_capture_bank = capture_bank_reg;
  assign cap_valid = capture_reg;
  assign cap_desc = cap_desc_reg;
  assign cap_mask = cap_mask_reg;
  assign late_start = late_reg;
  assign armed_drop = armed_drop_reg;
  assign lost_symbol = lost_reg;
  assign busy = (state_reg != ST_IDLE) | s1_valid_reg | marker_busy | frame_req_reg |
      frame_end_reg | capture_reg | late_reg | armed_drop_reg | lost_reg | sched_en_reg |
      sched_pend1_reg | sched_pend2_reg | sched_pend3_reg | sym_start_reg;

  // The current symbol's antennas and the open window stay powered
  assign cp_ant_hold = ((state_reg == ST_RUN) ? sym_mask_reg : {NUM_ANT{1'b0}}) |
      (open_valid ? open_mask : {NUM_ANT{1'b0}});
  assign cp_sym_start = sym_start_reg;

endmodule
