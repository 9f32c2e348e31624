// ============================================================================
// mrx_ffit_ml.v : ML smoothing, banks, passes and noise
// ============================================================================

`include "mrx_defs.vh"

module mrx_ffit_ml #(
    parameter integer NUM_ANT      = 4,
    parameter integer NUM_LAYER    = 2,
    parameter integer FFT_LOG2_MAX = 12
) (
    input  wire                               clk,
    input  wire                               rst_n,
    // table bus
    input  wire                               tbl_req_valid,
    input  wire                               tbl_req_write,
    input  wire                               tbl_req_bank,
    input  wire [                        5:0] tbl_req_id,
    input  wire [                       13:0] tbl_req_addr,
    input  wire [                       31:0] tbl_req_wdata,
    output wire                               tbl_rsp_valid,
    output wire [                       31:0] tbl_rsp_rdata,
    input  wire                               check_clk,
    input  wire                               chk_bank,
    output wire                               chk_ok,
    // snooped tables
    input  wire [                     1023:0] allocation,
    input  wire [                      511:0] pattern,
    // link from mrx_ls
    input  wire                               ls_ffit_valid,
    input  wire [                        1:0] ls_ffit_type,
    input  wire [                        1:0] ls_ffit_ant,
    input  wire                               ls_ffit_first,
    input  wire                               ls_ffit_layer,
    input  wire [            `MRX_DESC_W-1:0] ls_ffit_desc,
    input  wire [                       31:0] ls_ffit_raw,
    // CPE sums to mrx_ls
    output wire                               ffit_ls_cpe_valid,
    output wire [                       36:0] ffit_ls_cpe_x,
    output wire [                       36:0] ffit_ls_cpe_y,
    // burst records and reads of the equalizer side
    output wire                               record_valid,
    output wire [                        2:0] record_data,
    input  wire                               record_pop,
    output wire                               end_valid,
    output wire [                        7:0] end_count,
    output reg  [                        7:0] seen_count,
    output wire [                        1:0] bank_ready,
    output wire [                       63:0] bank_noise,
    output wire                               eq_free,
    input  wire                               eq_req_valid,
    input  wire                               eq_req_bank,
    input  wire [             FFT_LOG2_MAX-3:0] eq_req_addr,
    output wire [152*NUM_ANT*NUM_LAYER-1:0] eq_rd_data,
    // status, events and observation
    output wire [                        1:0] owned,
    output wire                               ml_drop,
    output reg  [                       31:0] passes_count,
    output reg  [                       31:0] drops_count,
    output wire [                       31:0] last_noise,
    output wire [                        4:0] errors,
    output wire [      2*NUM_ANT*NUM_LAYER-1:0] ram_write,
    output wire [      2*NUM_ANT*NUM_LAYER-1:0] ram_read,
    output wire [                        1:0] write_request,
    output wire                               busy
);

  localparam integer PAIRS = NUM_ANT * NUM_LAYER;
  localparam integer SUB_W = (PAIRS > 4) ? 3 : (PAIRS > 2) ? 2 : 1;
  localparam integer ADDR_W = FFT_LOG2_MAX - 2;
  localparam integer LANES = (NUM_ANT > 2) ? 2 : 1;
  localparam integer NUM_TAPS = 65;
  // Four values of 19-bit I and Q per word, so one word fills four 39-bit macros
  localparam integer WORD_W = 152;

  // --------------------------------------------------------------------------
  // ML_TAPS
  // --------------------------------------------------------------------------
  wire                   set_bank;
  wire [            4:0] set_q;
  wire [            5:0] set_half;
  wire [           15:0] set_ramp;
  wire [16*NUM_TAPS-1:0] set_taps;
  wire [           31:0] ramp_both;
  wire [            1:0] loaded_both;
  wire [           43:0] noise_both;
  wire                   taps_busy;

  mrx_ffit_ml_taps #(
      .NUM_TAPS(NUM_TAPS)
  ) u_taps (
      .clk          (clk),
      .rst_n        (rst_n),
      .tbl_req_valid(tbl_req_valid),
      .tbl_req_write(tbl_req_write),
      .tbl_req_bank (tbl_req_bank),
      .tbl_req_id   (tbl_req_id),
      .tbl_req_addr (tbl_req_addr),
      .tbl_req_wdata(tbl_req_wdata),
      .tbl_rsp_valid(tbl_rsp_valid),
      .tbl_rsp_rdata(tbl_rsp_rdata),
      .check_clk    (check_clk),
      .chk_bank     (chk_bank),
      .chk_ok       (chk_ok),
      .set_bank     (set_bank),
      .set_q        (set_q),
      .set_half     (set_half),
      .set_ramp     (set_ramp),
      .set_taps     (set_taps),
      .ramp_both    (ramp_both),
      .loaded_both  (loaded_both),
      .noise_both   (noise_both),
      .busy         (taps_busy)
  );

  // --------------------------------------------------------------------------
  // Intake
  // --------------------------------------------------------------------------
  wire              claim_valid;
  wire              claim_bank;
  wire [      35:0] claim_params;
  wire              push_record;
  wire [       2:0] push_record_data;
  wire              push_end;
  wire [       7:0] push_end_count;
  wire [       7:0] intake_seen;
  wire              acc_req_valid;
  wire              acc_req_write;
  wire              acc_req_bank;
  wire [ SUB_W-1:0] acc_req_sub;
  wire [ADDR_W-1:0] acc_req_addr;
  wire [WORD_W-1:0] acc_req_wdata;
  wire [WORD_W-1:0] acc_rd_data;
  wire              announce_valid;
  wire              announce_bank;
  wire [ SUB_W-1:0] announce_sub;
  wire              trigger_valid;
  wire              trigger_bank;
  wire [ SUB_W-1:0] trigger_sub;
  wire              cpe_pilot_valid;
  wire [      49:0] cpe_pilot_data;
  wire              intake_busy;
  wire              intake_accumulating;
  wire              intake_overflow;
  reg  [       1:0] owned_reg;

  mrx_ffit_ml_intake #(
      .NUM_LAYER(NUM_LAYER),
      .SUB_W    (SUB_W),
      .ADDR_W   (ADDR_W),
      .WORD_W   (WORD_W)
  ) u_intake (
      .clk          (clk),
      .rst_n        (rst_n),
      .ls_ffit_valid(ls_ffit_valid),
      .ls_ffit_type (ls_ffit_type),
      .ls_ffit_ant  (ls_ffit_ant),
      .ls_ffit_first(ls_ffit_first),
      .ls_ffit_layer(ls_ffit_layer),
      .ls_ffit_desc (ls_ffit_desc),
      .ls_ffit_raw  (ls_ffit_raw),
      .allocation   (allocation),
      .pattern      (pattern),
      .ramp_both    (ramp_both),
      .loaded_both  (loaded_both),
      .owned        (owned_reg),
      .claim_valid  (claim_valid),
      .claim_bank   (claim_bank),
      .claim_params (claim_params),
      .record_valid (push_record),
      .record_data  (push_record_data),
      .end_valid    (push_end),
      .end_count    (push_end_count),
      .seen_count   (intake_seen),
      .acc_req_valid(acc_req_valid),
      .acc_req_write(acc_req_write),
      .acc_req_bank (acc_req_bank),
      .acc_req_sub  (acc_req_sub),
      .acc_req_addr (acc_req_addr),
      .acc_req_wdata(acc_req_wdata),
      .acc_rd_data  (acc_rd_data),
      .announce_valid(announce_valid),
      .announce_bank(announce_bank),
      .announce_sub (announce_sub),
      .trigger_valid(trigger_valid),
      .trigger_bank (trigger_bank),
      .trigger_sub  (trigger_sub),
      .cpe_valid    (cpe_pilot_valid),
      .cpe_data     (cpe_pilot_data),
      .ml_drop      (ml_drop),
      .busy         (intake_busy),
      .accumulating (intake_accumulating),
      .overflow     (intake_overflow)
  );

  // --------------------------------------------------------------------------
  // Bank ownership and burst parameters
  // --------------------------------------------------------------------------
  reg  [35:0] params_reg[0:1];
  reg  [ 1:0] preambles_done_reg;
  wire        release_valid = record_pop & record_valid & record_data[2];
  wire        release_bank = record_data[1];

  always @(posedge clk) begin
    if (!rst_n) begin
      owned_reg          <= 2'b00;
      preambles_done_reg <= 2'b00;
    end else begin
      if (claim_valid) owned_reg[claim_bank] <= 1'b1;
      if (push_record && push_record_data[2]) preambles_done_reg[push_record_data[1]] <= 1'b1;
      if (release_valid) begin
        owned_reg[release_bank]          <= 1'b0;
        preambles_done_reg[release_bank] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (claim_valid) params_reg[claim_bank] <= claim_params;
  end

  assign owned = owned_reg;

  // Records and burst ends leave in burst order and are popped together. A
  // burst queues both only when it holds a bank or sends a data symbol, so
  // the queues take the bursts of up to 132 symbols in flight (127 history
  // slots, four records queued in mrx_tfit and the symbol in the output), the
  // newest burst and two banked ones.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [8:0] record_level;
  wire [8:0] end_level;
  /* verilator lint_on UNUSEDSIGNAL */
  wire record_ready;
  wire end_ready;

  mrx_fifo #(
      .DATA_W (3),
      .DEPTH  (256),
      .LEVEL_W(9)
  ) u_records (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(push_record),
      .s_ready(record_ready),
      .s_data (push_record_data),
      .m_valid(record_valid),
      .m_ready(record_pop),
      .m_data (record_data),
      .level  (record_level)
  );

  mrx_fifo #(
      .DATA_W (8),
      .DEPTH  (256),
      .LEVEL_W(9)
  ) u_ends (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(push_end),
      .s_ready(end_ready),
      .s_data (push_end_count),
      .m_valid(end_valid),
      .m_ready(record_pop),
      .m_data (end_count),
      .level  (end_level)
  );

  // The count is delayed by the FIFO's cycle, so a symbol is never seen
  // before the record or the burst end that its first beat pushed
  always @(posedge clk) begin
    if (!rst_n) seen_count <= 8'd0;
    else seen_count <= intake_seen;
  end

  // --------------------------------------------------------------------------
  // Pass queue, up to two passes of one bank in flight
  // --------------------------------------------------------------------------
  wire             job_valid;
  wire [SUB_W:0]   job;
  wire             job_start;
  wire             pass_ready;
  wire             pass_busy;
  wire             pass_done;
  wire             pass_done_tag;
  wire [     47:0] pass_residual;
  reg  [2*PAIRS-1:0] pending;
  reg  [        1:0] requests_reg [0:2*PAIRS-1];
  reg  [SUB_W:0]   flight_job_reg [0:1];
  reg  [      1:0] flight_reg;
  reg              next_tag_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [      3:0] job_level;
  /* verilator lint_on UNUSEDSIGNAL */
  wire             job_ready;

  mrx_fifo #(
      .DATA_W (SUB_W + 1),
      .DEPTH  (8),
      .LEVEL_W(4)
  ) u_jobs (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(trigger_valid),
      .s_ready(job_ready),
      .s_data ({trigger_bank, trigger_sub}),
      .m_valid(job_valid),
      .m_ready(job_start),
      .m_data (job),
      .level  (job_level)
  );

  // Jobs in flight carry the tag of their start, and the newest is the one
  // before next_tag_reg. A job joins the newest only within its bank, whose
  // burst parameters and taps it shares, and otherwise waits until every
  // pass in flight has ended.
  wire           newest_valid = flight_reg[!next_tag_reg];
  wire [SUB_W:0] newest_job = flight_job_reg[!next_tag_reg];
  wire           same_bank = !newest_valid | (newest_job[SUB_W] == job[SUB_W]);

  assign job_start = job_valid & pass_ready & !flight_reg[next_tag_reg] & same_bank;

  // A pass counts as ended only inside its job. Requests of each sub-bank
  // are counted from their announcement, so a second request is still
  // pending when the first ends.
  wire           pass_end = pass_done & flight_reg[pass_done_tag];
  wire [SUB_W:0] ended_job = flight_job_reg[pass_done_tag];
  integer sub_bank;

  always @(posedge clk) begin
    if (!rst_n) begin
      flight_reg   <= 2'b00;
      next_tag_reg <= 1'b0;
      passes_count <= 32'd0;
    end else begin
      if (job_start) begin
        flight_reg[next_tag_reg] <= 1'b1;
        next_tag_reg             <= !next_tag_reg;
      end
      if (pass_end) begin
        flight_reg[pass_done_tag] <= 1'b0;
        passes_count              <= passes_count + 32'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (job_start) flight_job_reg[next_tag_reg] <= job;
  end

  always @(posedge clk) begin
    for (sub_bank = 0; sub_bank < 2 * PAIRS; sub_bank = sub_bank + 1) begin
      if (!rst_n) begin
        requests_reg[sub_bank] <= 2'd0;
      end else begin
        requests_reg[sub_bank] <= requests_reg[sub_bank] +
            {1'b0, announce_valid && ({announce_bank, announce_sub} == sub_bank[SUB_W:0])} -
            {1'b0, pass_end && (ended_job == sub_bank[SUB_W:0])};
      end
    end
  end

  always @(*) begin
    for (sub_bank = 0; sub_bank < 2 * PAIRS; sub_bank = sub_bank + 1)
      pending[sub_bank] = (requests_reg[sub_bank] != 2'd0);
  end

  // Pass parameters of the job's burst
  wire        job_bank = job_start ? job[SUB_W] : newest_job[SUB_W];
  wire [35:0] job_params = params_reg[job_bank];
  wire        table_bank = job_params[35];
  wire [ 3:0] job_log2 = job_params[34:31];
  wire [ 2:0] job_m = job_params[2:0];
  reg  [15:0] recip_m;

  always @(*) begin
    case (job_m)
      3'd0: recip_m = 16'd32768;
      3'd1: recip_m = 16'd16384;
      3'd2: recip_m = 16'd10923;
      3'd3: recip_m = 16'd8192;
      3'd4: recip_m = 16'd6554;
      3'd5: recip_m = 16'd5461;
      3'd6: recip_m = 16'd4681;
      default: recip_m = 16'd4096;
    endcase
  end

  assign set_bank = table_bank;

  wire              pass_request;
  wire              pass_req_tag;
  wire [   SUB_W:0] pass_req_job;
  wire              pass_req_valid;
  wire              pass_req_write;
  wire [ADDR_W-1:0] pass_req_addr;
  wire [WORD_W-1:0] pass_req_wdata;
  wire              pass_req_grant;
  wire [WORD_W-1:0] pass_rd_data;
  wire              pass_overflow;

  mrx_ffit_ml_pass #(
      .LANES   (LANES),
      .ADDR_W  (ADDR_W),
      .NUM_TAPS(NUM_TAPS),
      .WORD_W  (WORD_W)
  ) u_pass (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (job_start),
      .start_tag    (next_tag_reg),
      .ready        (pass_ready),
      .num_words    ({{ADDR_W{1'b0}}, 1'b1} << (job_log2 - 4'd2)),
      .first_sc     (job_params[24:13]),
      .cluster_size (job_params[30:25]),
      .num_clusters (job_params[12:3]),
      .allocation   (table_bank ? allocation[1023:512] : allocation[511:0]),
      .q            (set_q),
      .half         (set_half),
      .taps         (set_taps),
      .recip_m      (recip_m),
      .ramp         (set_ramp),
      .ram_req_valid(pass_request),
      .ram_req_tag  (pass_req_tag),
      .ram_req_write(pass_req_write),
      .ram_req_addr (pass_req_addr),
      .ram_req_wdata(pass_req_wdata),
      .ram_req_grant(pass_req_grant),
      .ram_rd_data  (pass_rd_data),
      .busy         (pass_busy),
      .done         (pass_done),
      .done_tag     (pass_done_tag),
      .residual     (pass_residual),
      .overflow     (pass_overflow)
  );

  // The bank of a pass is owned from its trigger to its end, so requests are
  // taken only inside a job
  assign pass_req_job   = flight_job_reg[pass_req_tag];
  assign pass_req_valid = pass_request & flight_reg[pass_req_tag];

  // --------------------------------------------------------------------------
  // CPE sums
  // --------------------------------------------------------------------------
  wire              cpe_req_valid;
  wire              cpe_req_bank;
  wire [ SUB_W-1:0] cpe_req_sub;
  wire [ADDR_W-1:0] cpe_req_addr;
  wire              cpe_req_grant;
  wire [WORD_W-1:0] cpe_rd_data;
  wire              cpe_busy;
  wire              cpe_overflow;

  mrx_ffit_ml_cpe #(
      .PAIRS (PAIRS),
      .SUB_W (SUB_W),
      .ADDR_W(ADDR_W),
      .WORD_W(WORD_W)
  ) u_cpe (
      .clk          (clk),
      .rst_n        (rst_n),
      .pilot_valid  (cpe_pilot_valid),
      .pilot_data   (cpe_pilot_data),
      .pending      (pending),
      .ram_req_valid(cpe_req_valid),
      .ram_req_bank (cpe_req_bank),
      .ram_req_sub  (cpe_req_sub),
      .ram_req_addr (cpe_req_addr),
      .ram_req_grant(cpe_req_grant),
      .ram_rd_data  (cpe_rd_data),
      .sums_valid   (ffit_ls_cpe_valid),
      .sums_x       (ffit_ls_cpe_x),
      .sums_y       (ffit_ls_cpe_y),
      .busy         (cpe_busy),
      .overflow     (cpe_overflow)
  );

  // --------------------------------------------------------------------------
  // ML RAM
  // --------------------------------------------------------------------------
  mrx_ffit_ml_bank #(
      .PAIRS (PAIRS),
      .SUB_W (SUB_W),
      .ADDR_W(ADDR_W),
      .WORD_W(WORD_W)
  ) u_bank (
      .clk           (clk),
      .pass_req_valid(pass_req_valid),
      .pass_req_write(pass_req_write),
      .pass_req_bank (pass_req_job[SUB_W]),
      .pass_req_sub  (pass_req_job[SUB_W-1:0]),
      .pass_req_addr (pass_req_addr),
      .pass_req_wdata(pass_req_wdata),
      .pass_req_grant(pass_req_grant),
      .pass_rd_data  (pass_rd_data),
      .acc_req_valid (acc_req_valid),
      .acc_req_write (acc_req_write),
      .acc_req_bank  (acc_req_bank),
      .acc_req_sub   (acc_req_sub),
      .acc_req_addr  (acc_req_addr),
      .acc_req_wdata (acc_req_wdata),
      .acc_rd_data   (acc_rd_data),
      .eq_free       (eq_free),
      .eq_req_valid  (eq_req_valid),
      .eq_req_bank   (eq_req_bank),
      .eq_req_addr   (eq_req_addr),
      .eq_rd_data    (eq_rd_data),
      .cpe_req_valid (cpe_req_valid),
      .cpe_req_bank  (cpe_req_bank),
      .cpe_req_sub   (cpe_req_sub),
      .cpe_req_addr  (cpe_req_addr),
      .cpe_req_grant (cpe_req_grant),
      .cpe_rd_data   (cpe_rd_data),
      .ram_write     (ram_write),
      .ram_read      (ram_read)
  );

  // --------------------------------------------------------------------------
  // Residual sums and noise, once a bank's passes and accumulation are over
  // --------------------------------------------------------------------------
  wire [1:0] bank_quiet;

  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_quiet
      // The record of a burst overtakes its last preamble words, so the intake must drain first
      assign bank_quiet[bank] = preambles_done_reg[bank] & (pending[bank*PAIRS+:PAIRS] == {PAIRS{1'b0}}) &
          !intake_accumulating & !bank_ready[bank];
    end
  endgenerate

  wire noise_busy;

  mrx_ffit_ml_noise u_noise (
      .clk          (clk),
      .rst_n        (rst_n),
      .claim_valid  (claim_valid),
      .claim_bank   (claim_bank),
      .pass_end     (pass_end),
      .done_bank    (ended_job[SUB_W]),
      .pass_residual(pass_residual),
      .bank_quiet   (bank_quiet),
      .release_valid(release_valid),
      .release_bank (release_bank),
      .table_banks  ({params_reg[1][35], params_reg[0][35]}),
      .noise_both   (noise_both),
      .noise_valid  (bank_ready),
      .bank_noise   (bank_noise),
      .last_noise   (last_noise),
      .busy         (noise_busy)
  );

  // --------------------------------------------------------------------------
  // Counters and activity
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) drops_count <= 32'd0;
    else if (ml_drop) drops_count <= drops_count + 32'd1;
  end

  // Writes requested of each bank, by the pass or by accumulation
  genvar request_bank;
  generate
    for (request_bank = 0; request_bank < 2; request_bank = request_bank + 1) begin : g_request
      assign write_request[request_bank] =
          (pass_req_valid & pass_req_write & (pass_req_job[SUB_W] == request_bank)) |
          (acc_req_valid & acc_req_write & (acc_req_bank == request_bank));
    end
  endgenerate

  assign errors = {
    pass_overflow,
    cpe_overflow, intake_overflow, trigger_valid & !job_ready, (push_record & !record_ready) | (push_end & !end_ready)
  };
  assign busy = taps_busy | intake_busy | cpe_busy | pass_busy | (|flight_reg) | job_valid |
      noise_busy | (|bank_quiet) | claim_valid | (seen_count != intake_seen);

endmodule
