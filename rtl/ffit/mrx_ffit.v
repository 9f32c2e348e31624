// ============================================================================
// mrx_ffit.v : frequency line fit and equalizer feed
// ============================================================================

`include "mrx_defs.vh"

module mrx_ffit #(
    parameter integer NUM_ANT      = 4,
    parameter integer NUM_LAYER    = 2,
    parameter integer FFT_LOG2_MAX = 12
) (
    input  wire                            clk,
    input  wire                            rst_n,
    input  wire                            scan_enable,
    output wire [        `MRX_COUNT_W-1:0] sts_symbols,
    output wire [        `MRX_COUNT_W-1:0] sts_erased,
    output wire [        `MRX_COUNT_W-1:0] sts_ml_passes,
    output wire [        `MRX_COUNT_W-1:0] sts_ml_drops,
    output wire [       `MRX_ML_BANKS-1:0] sts_ml_owned,
    output wire [        `MRX_NOISE_W-1:0] sts_ml_noise,
    output wire [     `MRX_NUM_EVENTS-1:0] events,
    output wire [                     0:0] gate_en,
    // table bus
    input  wire                            tbl_req_valid,
    input  wire                            tbl_req_write,
    input  wire                            tbl_req_bank,
    input  wire [                     5:0] tbl_req_id,
    input  wire [                    13:0] tbl_req_addr,
    input  wire [                    31:0] tbl_req_wdata,
    output wire                            tbl_rsp_valid,
    output wire [                    31:0] tbl_rsp_rdata,
    // stream buffer link from mrx_tfit
    input  wire                            tfit_ffit_valid,
    output wire                            ffit_tfit_ready,
    input  wire [         `MRX_DESC_W-1:0] tfit_ffit_desc,
    input  wire [                    24:0] tfit_ffit_info,
    input  wire [                    19:0] tfit_ffit_done,
    input  wire [                     1:0] tfit_ffit_final,
    input  wire                            tfit_ffit_progress,
    output wire                            ffit_tfit_rd_en,
    output wire                            ffit_tfit_rd_slot,
    output wire [        FFT_LOG2_MAX-2:0] ffit_tfit_rd_addr,
    input  wire [          32*NUM_ANT-1:0] tfit_ffit_rd_data,
    output wire                            ffit_tfit_crd_en,
    output wire                            ffit_tfit_crd_slot,
    output wire [        FFT_LOG2_MAX-4:0] ffit_tfit_crd_addr,
    input  wire [                    40:0] tfit_ffit_crd_data,
    output reg                             ffit_tfit_free,
    // equalizer link
    output wire                            ffit_eq_valid,
    input  wire                            eq_ffit_ready,
    output wire                            ffit_eq_sos,
    output wire                            ffit_eq_eos,
    output wire                            ffit_eq_marker,
    output wire [         `MRX_DESC_W-1:0] ffit_eq_desc,
    output wire [                     8:0] ffit_eq_cluster,
    output wire                            ffit_eq_soc,
    output wire                            ffit_eq_eoc,
    output wire [                    11:0] ffit_eq_sc,
    output wire [32*NUM_ANT*NUM_LAYER-1:0] ffit_eq_h,
    output wire [                    31:0] ffit_eq_noise,
    output wire                            ffit_eq_erase,
    output wire                            ffit_dma_first,
    // ML link from mrx_ls and CPE sums back
    input  wire                            ls_ffit_valid,
    input  wire [                     1:0] ls_ffit_type,
    input  wire [                     1:0] ls_ffit_ant,
    input  wire                            ls_ffit_first,
    input  wire                            ls_ffit_layer,
    input  wire [         `MRX_DESC_W-1:0] ls_ffit_desc,
    input  wire [                    31:0] ls_ffit_raw,
    output wire                            ffit_ls_cpe_valid,
    output wire [                    36:0] ffit_ls_cpe_x,
    output wire [                    36:0] ffit_ls_cpe_y,
    // frame-start check of ML_TAPS
    input  wire                            chk_bank,
    output wire                            ffit_chk_ok
);

  localparam integer PAIRS = NUM_ANT * NUM_LAYER;
  localparam integer CLUSTER_W = FFT_LOG2_MAX - 3;
  localparam integer COEF_W = 128 * PAIRS;
  // Cycles from a cluster's count in tfit_ffit_done to the first read of its word
  localparam integer NOISE_LAG = 16;

  wire gated_clk;

  // --------------------------------------------------------------------------
  // Pattern snoop
  // --------------------------------------------------------------------------
  reg [255:0] pattern_reg[0:1];
  wire pattern_write = tbl_req_valid & tbl_req_write & (tbl_req_id == `MRX_TBL_PATTERN) &
      (tbl_req_addr[13:7] == 7'd0);

  always @(posedge gated_clk) begin
    if (!rst_n) begin
      pattern_reg[0] <= 256'd0;
      pattern_reg[1] <= 256'd0;
    end else if (pattern_write) begin
      pattern_reg[tbl_req_bank][{tbl_req_addr[6:0], 1'b0}+:2] <= tbl_req_wdata[1:0];
    end
  end

  // --------------------------------------------------------------------------
  // Cluster snoop for ML
  // --------------------------------------------------------------------------
  reg [511:0] allocation_reg[0:1];
  wire cluster_write = tbl_req_valid & tbl_req_write & (tbl_req_id == `MRX_TBL_CLUSTER) &
      (tbl_req_addr[13:9] == 5'd0);

  always @(posedge gated_clk) begin
    if (!rst_n) begin
      allocation_reg[0] <= 512'd0;
      allocation_reg[1] <= 512'd0;
    end else if (cluster_write) begin
      allocation_reg[tbl_req_bank][tbl_req_addr[8:0]] <= tbl_req_wdata[0];
    end
  end

  // --------------------------------------------------------------------------
  // Tables
  // --------------------------------------------------------------------------
  wire        mask_rd_en;
  wire [ 9:0] mask_rd_addr;
  wire        mask_rd_grant;
  wire [ 6:0] mask_data;
  wire        weight_rd_en;
  wire [10:0] weight_rd_addr;
  wire        weight_rd_grant;
  wire [31:0] weight_data;
  wire        busy_tables;

  wire        fit_rsp_valid;
  wire [31:0] fit_rsp_rdata;
  wire        ml_rsp_valid;
  wire [31:0] ml_rsp_rdata;

  assign tbl_rsp_valid = fit_rsp_valid | ml_rsp_valid;
  assign tbl_rsp_rdata = fit_rsp_rdata | ml_rsp_rdata;

  mrx_ffit_tables u_tables (
      .clk            (gated_clk),
      .rst_n          (rst_n),
      .tbl_req_valid  (tbl_req_valid),
      .tbl_req_write  (tbl_req_write),
      .tbl_req_bank   (tbl_req_bank),
      .tbl_req_id     (tbl_req_id),
      .tbl_req_addr   (tbl_req_addr),
      .tbl_req_wdata  (tbl_req_wdata),
      .tbl_rsp_valid  (fit_rsp_valid),
      .tbl_rsp_rdata  (fit_rsp_rdata),
      .mask_rd_en     (mask_rd_en),
      .mask_rd_addr   (mask_rd_addr),
      .mask_rd_grant  (mask_rd_grant),
      .mask_data      (mask_data),
      .weight_rd_en   (weight_rd_en),
      .weight_rd_addr (weight_rd_addr),
      .weight_rd_grant(weight_rd_grant),
      .weight_data    (weight_data),
      .busy           (busy_tables)
  );

  // --------------------------------------------------------------------------
  // Symbol control
  // --------------------------------------------------------------------------
  localparam [2:0] SYM_IDLE = 3'd0, SYM_DECIDE = 3'd1, SYM_SETUP = 3'd2, SYM_RUN = 3'd3,
      SYM_DRAIN = 3'd4, SYM_MARKER = 3'd5, SYM_ML_WAIT = 3'd6;

  reg  [            2:0] sym_state_reg;
  reg  [`MRX_DESC_W-1:0] desc_reg;
  reg  [           24:0] info_reg;
  reg  [           31:0] data_mask_reg;
  reg                    erase_reg;
  reg                    mask_invalid_reg;
  reg  [           31:0] symbols_sent_reg;

  wire                   info_marker = info_reg[0];
  wire                   info_erase = info_reg[1];
  wire                   info_slot = info_reg[2];
  wire [            1:0] info_row = info_reg[4:3];
  wire [            3:0] info_streams = info_reg[8:5];
  wire [            7:0] info_present = info_reg[16:9];
  wire [            7:0] info_layer1 = info_reg[24:17];
  wire                   desc_bank = desc_reg[`MRX_DESC_BANK];
  wire [            5:0] cluster_size = desc_reg[`MRX_DESC_CLUSTER_SIZE];
  wire [    NUM_ANT-1:0] ant_mask = desc_reg[65+NUM_ANT-1:65];
  reg  [           19:0] link_done_reg;
  reg  [            1:0] link_final_reg;
  wire [            9:0] link_done = info_slot ? link_done_reg[19:10] : link_done_reg[9:0];
  wire                   link_final = link_final_reg[info_slot];
  wire                   slot_released;
  wire [            9:0] released_count;
  wire [            9:0] slot_done;
  wire [            9:0] noise_done;
  wire                   slot_final;
  wire [           19:0] lag_done;

  // Once the slot is freed, mrx_tfit can give it to a later symbol and clear its progress
  // while the last clusters are still sent. The count held at the free is used instead.
  assign slot_done  = slot_released ? released_count : link_done;
  assign noise_done = slot_released ? released_count : info_slot ? lag_done[19:10] : lag_done[9:0];
  assign slot_final = slot_released | link_final;

  // Counts of NOISE_LAG - 1 cycles ago
  // A stage keeps the least count seen over its span, so a slot cleared for
  // a later symbol reads zero at once and the lag is never shortened.
  genvar lag_slot;
  generate
    for (lag_slot = 0; lag_slot < 2; lag_slot = lag_slot + 1) begin : g_lag
      wire [9:0] done_now = tfit_ffit_done[lag_slot*10+:10];
      reg  [9:0] stage_reg [1:NOISE_LAG-1];
      integer    stage;

      always @(posedge clk) begin
        if (!rst_n) begin
          for (stage = 1; stage < NOISE_LAG; stage = stage + 1) stage_reg[stage] <= 10'd0;
        end else begin
          stage_reg[1] <= done_now;
          for (stage = 2; stage < NOISE_LAG; stage = stage + 1)
          stage_reg[stage] <= (stage_reg[stage-1] < done_now) ? stage_reg[stage-1] : done_now;
        end
      end

      assign lag_done[lag_slot*10+:10] = stage_reg[NOISE_LAG-1];
    end
  endgenerate

  // Progress levels of mrx_tfit
  // The levels are registered on the free-running clock, because they carry
  // no valid and a slot can be cleared while the gate is closed. The register
  // keeps the issue logic of the RE beats off the input ports.
  always @(posedge clk) begin
    if (!rst_n) begin
      link_done_reg  <= 20'd0;
      link_final_reg <= 2'b00;
    end else begin
      link_done_reg  <= tfit_ffit_done;
      link_final_reg <= tfit_ffit_final;
    end
  end

  // Data positions of the symbol's row inside the cluster
  reg     [31:0] data_mask_now;
  integer        position;
  always @(*) begin
    for (position = 0; position < 32; position = position + 1) begin
      data_mask_now[position] = (pattern_reg[desc_bank][{info_row, position[4:0], 1'b0}+:2] ==
                                 `MRX_RE_DATA) && (position < cluster_size);
    end
  end

  // --------------------------------------------------------------------------
  // ML bursts: a data symbol waits for its bank, and a burst's record is
  // popped once its last symbol that was not dropped has left
  // --------------------------------------------------------------------------
  wire        ml_record_valid;
  wire [ 2:0] ml_record;
  wire        ml_record_pop;
  wire        ml_end_valid;
  wire [ 7:0] ml_end_count;
  wire [ 7:0] ml_seen_count;
  wire [ 1:0] ml_bank_ready;
  wire [63:0] ml_bank_noise;
  reg  [ 7:0] ml_done_count_reg;
  wire        ml_symbol = (desc_reg[`MRX_DESC_FIT_MODE] == `MRX_FIT_ML);
  wire        ml_live = ml_symbol & !desc_reg[`MRX_DESC_DROP];
  wire        ml_data = ml_symbol & !info_marker;
  wire        ml_usable = ml_record[2] & !ml_record[0];
  // A DROP marker from mrx_tfit carries the descriptor of the first marker of
  // its run, so burst ends are counted in symbols that were not dropped
  wire        ml_ended = ml_end_valid & (ml_end_count == ml_done_count_reg);
  // A bank is never released while a pass still writes it
  wire        ml_bank_free = !ml_record[2] | ml_bank_ready[ml_record[1]];
  wire        ml_order = (ml_seen_count != ml_done_count_reg) & !ml_ended;
  wire        ml_go = ml_order & (!ml_data | (ml_record_valid & ml_bank_free));
  reg         ml_read_reg;
  reg         ml_bank_reg;
  reg  [31:0] ml_noise_reg;

  always @(posedge gated_clk) begin
    if (!rst_n) begin
      ml_read_reg  <= 1'b0;
      ml_bank_reg  <= 1'b0;
      ml_noise_reg <= 32'd0;
    end else if (sym_state_reg == SYM_DECIDE) begin
      ml_read_reg <= 1'b0;
    end else if ((sym_state_reg == SYM_ML_WAIT) && ml_go) begin
      ml_read_reg  <= ml_data & ml_usable;
      ml_bank_reg  <= ml_record[1];
      ml_noise_reg <= ml_usable ? (ml_record[1] ? ml_bank_noise[63:32] : ml_bank_noise[31:0]) : 32'd0;
    end
  end

  wire setup_done;
  wire run_done;
  wire marker_taken;
  wire free_now;

  // Ready does not wait for valid, so the port is driven from flops alone
  assign ffit_tfit_ready = rst_n & (sym_state_reg == SYM_IDLE);

  always @(posedge gated_clk) begin
    if (!rst_n) begin
      sym_state_reg    <= SYM_IDLE;
      desc_reg         <= {`MRX_DESC_W{1'b0}};
      info_reg         <= 25'd0;
      data_mask_reg    <= 32'd0;
      symbols_sent_reg <= 32'd0;
    end else begin
      case (sym_state_reg)
        SYM_IDLE: begin
          if (tfit_ffit_valid) begin
            desc_reg      <= tfit_ffit_desc;
            info_reg      <= tfit_ffit_info;
            sym_state_reg <= SYM_DECIDE;
          end
        end
        SYM_DECIDE: begin
          data_mask_reg <= data_mask_now;
          if (ml_live) sym_state_reg <= SYM_ML_WAIT;
          else if (info_marker) sym_state_reg <= SYM_MARKER;
          else if (data_mask_now == 32'd0) sym_state_reg <= SYM_DRAIN;
          else sym_state_reg <= SYM_SETUP;
        end
        SYM_ML_WAIT: begin
          if (ml_go) begin
            if (info_marker) sym_state_reg <= SYM_MARKER;
            else if (data_mask_reg == 32'd0) sym_state_reg <= SYM_DRAIN;
            else sym_state_reg <= SYM_SETUP;
          end
        end
        SYM_SETUP: if (setup_done) sym_state_reg <= SYM_RUN;
        SYM_RUN: begin
          if (run_done) begin
            sym_state_reg    <= SYM_IDLE;
            symbols_sent_reg <= symbols_sent_reg + 32'd1;
          end else if (free_now && (slot_done == 10'd0)) begin
            sym_state_reg <= SYM_MARKER;
          end
        end
        SYM_DRAIN: if (slot_final) sym_state_reg <= SYM_MARKER;
        SYM_MARKER: begin
          if (marker_taken) begin
            sym_state_reg    <= SYM_IDLE;
            symbols_sent_reg <= symbols_sent_reg + 32'd1;
          end
        end
        default:   sym_state_reg <= SYM_IDLE;
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Weight set of each layer
  // --------------------------------------------------------------------------
  localparam [1:0] SET_MASK = 2'd0, SET_WEIGHT = 2'd1, SET_END = 2'd2;

  reg [1:0] set_phase_reg;
  reg [5:0] set_issue_reg;
  reg [5:0] set_return_reg;
  reg [2:0] set_valid_reg;
  reg [5:0] set_tag_reg[0:2];
  reg [5:0] layer_set_reg[0:1];
  reg [1:0] layer_valid_reg;
  reg [31:0] weight_reg[0:31];
  reg setup_done_reg;

  wire in_setup = (sym_state_reg == SYM_SETUP);
  wire [5:0] mask_total = NUM_LAYER[5:0];
  wire [5:0] weight_total = 6'd16 * NUM_LAYER[5:0];
  wire [5:0] set_total = (set_phase_reg == SET_MASK) ? mask_total : weight_total;
  wire set_want = in_setup & (set_phase_reg != SET_END) & (set_issue_reg < set_total) & !info_erase;
  wire set_layer = (set_phase_reg == SET_MASK) ? set_issue_reg[0] : set_issue_reg[4];
  wire [7:0] layer_mask = info_present & (set_layer ? info_layer1 : ~info_layer1);

  assign mask_rd_en     = set_want & (set_phase_reg == SET_MASK);
  assign mask_rd_addr   = {desc_bank, set_layer, layer_mask};
  assign weight_rd_en   = set_want & (set_phase_reg == SET_WEIGHT);
  assign weight_rd_addr = {desc_bank, layer_set_reg[set_layer], set_issue_reg[3:0]};

  wire set_issue = (mask_rd_en & mask_rd_grant) | (weight_rd_en & weight_rd_grant);
  wire set_drained = (set_issue_reg == set_total) & (set_return_reg == set_total);
  wire [4:0] return_tag = set_tag_reg[2][4:0];
  integer index;

  always @(posedge gated_clk) begin
    if (!rst_n) begin
      set_phase_reg <= SET_MASK;
      set_issue_reg <= 6'd0;
      set_return_reg <= 6'd0;
      set_valid_reg <= 3'b000;
      set_tag_reg[0] <= 6'd0;
      set_tag_reg[1] <= 6'd0;
      set_tag_reg[2] <= 6'd0;
      layer_set_reg[0] <= 6'd0;
      layer_set_reg[1] <= 6'd0;
      layer_valid_reg <= 2'b00;
      setup_done_reg <= 1'b0;
      for (index = 0; index < 32; index = index + 1) weight_reg[index] <= 32'd0;
    end else begin
      set_valid_reg  <= {set_valid_reg[1:0], set_issue};
      set_tag_reg[0] <= set_issue_reg;
      set_tag_reg[1] <= set_tag_reg[0];
      set_tag_reg[2] <= set_tag_reg[1];
      setup_done_reg <= 1'b0;
      if (!in_setup) begin
        set_phase_reg  <= SET_MASK;
        set_issue_reg  <= 6'd0;
        set_return_reg <= 6'd0;
      end else if (info_erase) begin
        if (!setup_done_reg) setup_done_reg <= 1'b1;
      end else begin
        if (set_issue) set_issue_reg <= set_issue_reg + 6'd1;
        if (set_valid_reg[2]) begin
          set_return_reg <= set_return_reg + 6'd1;
          if (set_phase_reg == SET_MASK) begin
            layer_set_reg[return_tag[0]]   <= mask_data[5:0];
            layer_valid_reg[return_tag[0]] <= mask_data[6];
          end else begin
            weight_reg[return_tag[4:0]] <= weight_data;
          end
        end
        if (set_phase_reg == SET_END) begin
          if (!setup_done_reg) setup_done_reg <= 1'b1;
        end else if (set_drained) begin
          set_phase_reg  <= set_phase_reg + 2'd1;
          set_issue_reg  <= 6'd0;
          set_return_reg <= 6'd0;
        end
      end
    end
  end

  assign setup_done = setup_done_reg;

  always @(posedge gated_clk) begin
    if (!rst_n) begin
      erase_reg        <= 1'b0;
      mask_invalid_reg <= 1'b0;
    end else if (setup_done_reg) begin
      mask_invalid_reg <= !info_erase & ((NUM_LAYER > 1) ? !(&layer_valid_reg) : !layer_valid_reg[0]);
      erase_reg <= ml_symbol ? !ml_read_reg :
          info_erase | ((NUM_LAYER > 1) ? !(&layer_valid_reg) : !layer_valid_reg[0]);
    end
  end

  // --------------------------------------------------------------------------
  // Cluster coefficients
  // --------------------------------------------------------------------------
  wire [       1023:0] weights;
  wire                 entry_valid;
  wire [   COEF_W-1:0] entry_coef;
  wire [          8:0] entry_cluster;
  wire [         31:0] entry_noise;
  wire [CLUSTER_W-1:0] entry_ordinal;
  wire [         11:0] entry_sc;
  wire                 buffer_pop;
  wire                 coef_write;
  wire                 coef_blocked;
  wire [         31:0] erased_count;

  genvar weight_index;
  generate
    for (weight_index = 0; weight_index < 32; weight_index = weight_index + 1) begin : g_weights
      assign weights[weight_index*32+:32] = weight_reg[weight_index];
    end
  endgenerate

  mrx_ffit_coef #(
      .NUM_ANT     (NUM_ANT),
      .NUM_LAYER   (NUM_LAYER),
      .FFT_LOG2_MAX(FFT_LOG2_MAX)
  ) u_coef (
      .clk               (gated_clk),
      .rst_n             (rst_n),
      .run               (sym_state_reg == SYM_RUN),
      .drain_done        ((sym_state_reg == SYM_DRAIN) && slot_final),
      .info_streams      (info_streams),
      .info_slot         (info_slot),
      .slot_done         (slot_done),
      .noise_done        (noise_done),
      .slot_final        (slot_final),
      .weights           (weights),
      .first_sc          (desc_reg[`MRX_DESC_FIRST_SC]),
      .cluster_size      (cluster_size),
      .mask_invalid      (mask_invalid_reg),
      .ffit_tfit_rd_en   (ffit_tfit_rd_en),
      .ffit_tfit_rd_slot (ffit_tfit_rd_slot),
      .ffit_tfit_rd_addr (ffit_tfit_rd_addr),
      .tfit_ffit_rd_data (tfit_ffit_rd_data),
      .ffit_tfit_crd_en  (ffit_tfit_crd_en),
      .ffit_tfit_crd_slot(ffit_tfit_crd_slot),
      .ffit_tfit_crd_addr(ffit_tfit_crd_addr),
      .tfit_ffit_crd_data(tfit_ffit_crd_data),
      .ffit_tfit_free    (ffit_tfit_free),
      .buffer_pop        (buffer_pop),
      .entry_valid       (entry_valid),
      .entry_coef        (entry_coef),
      .entry_cluster     (entry_cluster),
      .entry_noise       (entry_noise),
      .entry_ordinal     (entry_ordinal),
      .entry_sc          (entry_sc),
      .coef_write        (coef_write),
      .released          (slot_released),
      .released_count    (released_count),
      .erased_count      (erased_count),
      .blocked           (coef_blocked)
  );

  assign free_now = ffit_tfit_free;

  // --------------------------------------------------------------------------
  // RE beats
  // --------------------------------------------------------------------------
  wire [FFT_LOG2_MAX-3:0] ml_issue_addr;
  wire                    ml_issue;
  wire [   152*PAIRS-1:0] ml_rd_data;
  wire                    ml_free;
  wire                    emit_waiting;
  wire                    ml_reading;

  mrx_ffit_emit #(
      .NUM_ANT     (NUM_ANT),
      .NUM_LAYER   (NUM_LAYER),
      .FFT_LOG2_MAX(FFT_LOG2_MAX)
  ) u_emit (
      .clk            (gated_clk),
      .rst_n          (rst_n),
      .run            (sym_state_reg == SYM_RUN),
      .marker         (sym_state_reg == SYM_MARKER),
      .data_mask      (data_mask_reg),
      .slot_done      (slot_done),
      .slot_final     (slot_final),
      .erase          (erase_reg),
      .ant_mask       (ant_mask),
      .ml_symbol      (ml_symbol),
      .ml_read        (ml_read_reg),
      .ml_noise       (ml_noise_reg),
      .entry_valid    (entry_valid),
      .entry_coef     (entry_coef),
      .entry_cluster  (entry_cluster),
      .entry_noise    (entry_noise),
      .entry_ordinal  (entry_ordinal),
      .entry_sc       (entry_sc),
      .buffer_pop     (buffer_pop),
      .ml_free        (ml_free),
      .ml_issue       (ml_issue),
      .ml_issue_addr  (ml_issue_addr),
      .ml_rd_data     (ml_rd_data),
      .ffit_eq_valid  (ffit_eq_valid),
      .eq_ffit_ready  (eq_ffit_ready),
      .ffit_eq_sos    (ffit_eq_sos),
      .ffit_eq_eos    (ffit_eq_eos),
      .ffit_eq_marker (ffit_eq_marker),
      .ffit_eq_cluster(ffit_eq_cluster),
      .ffit_eq_soc    (ffit_eq_soc),
      .ffit_eq_eoc    (ffit_eq_eoc),
      .ffit_eq_sc     (ffit_eq_sc),
      .ffit_eq_h      (ffit_eq_h),
      .ffit_eq_noise  (ffit_eq_noise),
      .ffit_eq_erase  (ffit_eq_erase),
      .dma_first      (ffit_dma_first),
      .run_done       (run_done),
      .marker_taken   (marker_taken),
      .waiting        (emit_waiting),
      .reading        (ml_reading)
  );

  assign ffit_eq_desc = desc_reg;

  // --------------------------------------------------------------------------
  // Events and status
  // --------------------------------------------------------------------------
  reg erase_event_reg;
  always @(posedge gated_clk) begin
    if (!rst_n) erase_event_reg <= 1'b0;
    else erase_event_reg <= coef_write & mask_invalid_reg;
  end

  // --------------------------------------------------------------------------
  // ML smoothing
  // --------------------------------------------------------------------------
  wire [        1:0] ml_owned;
  wire               ml_drop;
  wire [       31:0] ml_passes;
  wire [       31:0] ml_drops;
  wire [       31:0] ml_last_noise;
  wire               ml_busy;
  /* verilator lint_off UNUSEDSIGNAL */
  // Observed by the bound checker
  wire [        4:0] ml_errors;
  wire [2*PAIRS-1:0] ml_ram_write;
  wire [2*PAIRS-1:0] ml_ram_read;
  wire [        1:0] ml_write_request;
  /* verilator lint_on UNUSEDSIGNAL */

  assign ml_record_pop = ml_ended & ml_record_valid & ml_bank_free;

  wire symbol_left = (sym_state_reg == SYM_RUN) & run_done | (sym_state_reg == SYM_MARKER) & marker_taken;

  always @(posedge gated_clk) begin
    if (!rst_n) ml_done_count_reg <= 8'd0;
    else if (symbol_left && ml_live) ml_done_count_reg <= ml_done_count_reg + 8'd1;
  end

  mrx_ffit_ml #(
      .NUM_ANT     (NUM_ANT),
      .NUM_LAYER   (NUM_LAYER),
      .FFT_LOG2_MAX(FFT_LOG2_MAX)
  ) u_ml (
      .clk              (gated_clk),
      .rst_n            (rst_n),
      .tbl_req_valid    (tbl_req_valid),
      .tbl_req_write    (tbl_req_write),
      .tbl_req_bank     (tbl_req_bank),
      .tbl_req_id       (tbl_req_id),
      .tbl_req_addr     (tbl_req_addr),
      .tbl_req_wdata    (tbl_req_wdata),
      .tbl_rsp_valid    (ml_rsp_valid),
      .tbl_rsp_rdata    (ml_rsp_rdata),
      .check_clk        (clk),
      .chk_bank         (chk_bank),
      .chk_ok           (ffit_chk_ok),
      .allocation       ({allocation_reg[1], allocation_reg[0]}),
      .pattern          ({pattern_reg[1], pattern_reg[0]}),
      .ls_ffit_valid    (ls_ffit_valid),
      .ls_ffit_type     (ls_ffit_type),
      .ls_ffit_ant      (ls_ffit_ant),
      .ls_ffit_first    (ls_ffit_first),
      .ls_ffit_layer    (ls_ffit_layer),
      .ls_ffit_desc     (ls_ffit_desc),
      .ls_ffit_raw      (ls_ffit_raw),
      .ffit_ls_cpe_valid(ffit_ls_cpe_valid),
      .ffit_ls_cpe_x    (ffit_ls_cpe_x),
      .ffit_ls_cpe_y    (ffit_ls_cpe_y),
      .record_valid     (ml_record_valid),
      .record_data      (ml_record),
      .record_pop       (ml_record_pop),
      .end_valid        (ml_end_valid),
      .end_count        (ml_end_count),
      .seen_count       (ml_seen_count),
      .bank_ready       (ml_bank_ready),
      .bank_noise       (ml_bank_noise),
      .eq_free          (ml_free),
      .eq_req_valid     (ml_issue),
      .eq_req_bank      (ml_bank_reg),
      .eq_req_addr      (ml_issue_addr),
      .eq_rd_data       (ml_rd_data),
      .owned            (ml_owned),
      .ml_drop          (ml_drop),
      .passes_count     (ml_passes),
      .drops_count      (ml_drops),
      .last_noise       (ml_last_noise),
      .errors           (ml_errors),
      .ram_write        (ml_ram_write),
      .ram_read         (ml_ram_read),
      .write_request    (ml_write_request),
      .busy             (ml_busy)
  );

  reg ml_drop_event_reg;
  always @(posedge gated_clk) begin
    if (!rst_n) ml_drop_event_reg <= 1'b0;
    else ml_drop_event_reg <= ml_drop;
  end

  assign events = {
    {(`MRX_NUM_EVENTS - `MRX_EVT_ERASE - 1) {1'b0}},
    erase_event_reg,
    ml_drop_event_reg,
    {`MRX_EVT_ML_DROP{1'b0}}
  };
  assign sts_symbols = symbols_sent_reg;
  assign sts_erased = erased_count;
  assign sts_ml_passes = ml_passes;
  assign sts_ml_drops = ml_drops;
  assign sts_ml_owned = ml_owned;
  assign sts_ml_noise = ml_last_noise;

  // --------------------------------------------------------------------------
  // Clock gate
  // --------------------------------------------------------------------------
  wire waiting_tfit = ((sym_state_reg == SYM_RUN) & coef_blocked & emit_waiting) |
      ((sym_state_reg == SYM_DRAIN) & !slot_final);
  wire gate_enable;

  // Pulses of the unit's own flops wake the gate like the link valids
  wire gate_wake = tfit_ffit_valid | tfit_ffit_progress | tbl_req_valid | ls_ffit_valid |
      ffit_tfit_free | erase_event_reg | ml_drop_event_reg | ffit_ls_cpe_valid;

  // tfit_ffit_done and tfit_ffit_final are levels with no valid, so the wait
  // is judged here on clk, and tfit_ffit_progress opens the gate in the cycle
  // a new level arrives. A beat held for the equalizer is a busy term,
  // because eq_ffit_ready is not registered.
  wire gate_busy = ((sym_state_reg != SYM_IDLE) & !waiting_tfit) | busy_tables | ml_busy | ml_reading |
      ml_record_pop;

  mrx_clock_gate_hold u_gate (
      .clk        (clk),
      .rst_n      (rst_n),
      .wake       (gate_wake),
      .pulse      (1'b0),
      .busy       (gate_busy),
      .test_enable(scan_enable),
      .gated_clk  (gated_clk),
      .enable     (gate_enable)
  );

  assign gate_en = gate_enable;

endmodule
