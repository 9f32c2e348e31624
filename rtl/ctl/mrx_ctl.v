// ============================================================================
// mrx_ctl.v : control unit, registers, tables, frames and events
// ============================================================================

`include "mrx_defs.vh"

module mrx_ctl #(
    parameter integer NUM_ANT      = 4,
    parameter integer NUM_LAYER    = 2,
    parameter integer FFT_LOG2_MAX = 12
) (
    // APB
    input  wire                    pclk,
    input  wire                    presetn,
    input  wire                    presetn_quiet_n,
    input  wire [`MRX_PADDR_W-1:0] s_apb_paddr,
    input  wire                    s_apb_psel,
    input  wire                    s_apb_penable,
    input  wire                    s_apb_pwrite,
    input  wire [            31:0] s_apb_pwdata,
    input  wire [             3:0] s_apb_pstrb,
    /* verilator lint_off UNUSEDSIGNAL */
    // Protection attributes are accepted and ignored
    input  wire [             2:0] s_apb_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [            31:0] s_apb_prdata,
    output wire                    s_apb_pready,
    output wire                    s_apb_pslverr,

    // Core, with the quiet resets of the port-facing outputs
    input wire clk,
    input wire rst_n,
    input wire rst_quiet_n,
    input wire rf_gain_quiet_n,
    input wire rf_ant_quiet_n,
    input wire scan_enable,

    // RF and power
    output wire               irq,
    output wire [        7:0] rf_gain,
    output wire [NUM_ANT-1:0] rf_ant_en,
    output wire [NUM_ANT-1:0] pm_ant_request,
    output wire [NUM_ANT-1:0] pm_ant_active,
    input  wire [NUM_ANT-1:0] cp_ant_hold,
    input  wire               cp_sym_start,
    output wire               frame_enable,

    // Antenna SNR from mrx_tfit
    input wire        tfit_snr_valid,
    input wire [ 1:0] tfit_snr_ant,
    input wire [31:0] tfit_snr_signal,
    input wire [31:0] tfit_snr_resid,

    // Table bus
    output wire                       tbl_req_valid,
    output wire                       tbl_req_write,
    output wire                       tbl_req_bank,
    output wire [  `MRX_TBL_ID_W-1:0] tbl_req_id,
    output wire [`MRX_TBL_ADDR_W-1:0] tbl_req_addr,
    output wire [               31:0] tbl_req_wdata,
    input  wire                       tbl_rsp_valid,
    input  wire [               31:0] tbl_rsp_rdata,

    // Unit control and status fields, mrx_fe
    output wire                            cfg_fe_dc_enable,
    output wire [  `MRX_FE_DC_SHIFT_W-1:0] cfg_fe_dc_shift,
    output wire [`MRX_FE_POWER_LOG2_W-1:0] cfg_fe_power_log2,
    output wire [     `MRX_NCO_FREQ_W-1:0] cfg_fe_nco_freq,
    input  wire [          32*NUM_ANT-1:0] sts_fe_power,
    input  wire [          32*NUM_ANT-1:0] sts_fe_dc,
    input  wire [          32*NUM_ANT-1:0] sts_fe_accepted,
    input  wire [        `MRX_INDEX_W-1:0] sts_fe_index,
    input  wire [     `MRX_NCO_FREQ_W-1:0] sts_fe_freq,
    input  wire [                    31:0] sts_fe_phase,
    input  wire [             NUM_ANT-1:0] sts_fe_running,
    input  wire [             NUM_ANT-1:0] sts_fe_joining,
    input  wire [             NUM_ANT-1:0] sts_fe_powered,

    // mrx_sync
    output wire                            cfg_sync_framing_en,
    output wire                            cfg_sync_track_en,
    output wire [   `MRX_SYNC_SHIFT_W-1:0] cfg_sync_cp_shift,
    output wire [   `MRX_SYNC_SHIFT_W-1:0] cfg_sync_cp_metric_shift,
    output wire [   `MRX_SYNC_SHIFT_W-1:0] cfg_sync_xc_shift,
    output wire [             NUM_ANT-1:0] cfg_sync_ant_mask,
    output wire [ `MRX_SYNC_PERIODS_W-1:0] cfg_sync_cp_window,
    output wire [ `MRX_SYNC_SYMBOLS_W-1:0] cfg_sync_cp_symbols,
    output wire [  `MRX_SYNC_THRESH_W-1:0] cfg_sync_cp_thresh,
    output wire [ `MRX_SYNC_PERIODS_W-1:0] cfg_sync_xc_start,
    output wire [ `MRX_SYNC_PERIODS_W-1:0] cfg_sync_xc_window,
    output wire [  `MRX_SYNC_THRESH_W-1:0] cfg_sync_xc_thresh,
    output wire [ `MRX_SYNC_PERIODS_W-1:0] cfg_sync_frame_timeout,
    output wire [    `MRX_SYNC_HALF_W-1:0] cfg_sync_track_cp_window,
    output wire [    `MRX_SYNC_HALF_W-1:0] cfg_sync_track_xc_window,
    output wire [    `MRX_SYNC_GAIN_W-1:0] cfg_sync_freq_p,
    output wire [    `MRX_SYNC_GAIN_W-1:0] cfg_sync_freq_i,
    output wire [   `MRX_SYNC_LIMIT_W-1:0] cfg_sync_step_limit,
    output wire [   `MRX_SYNC_LIMIT_W-1:0] cfg_sync_track_lost,
    input  wire [   `MRX_SYNC_STATE_W-1:0] sts_sync_state,
    input  wire [`MRX_SYNC_ATTEMPTS_W-1:0] sts_sync_attempts,
    input  wire [        `MRX_INDEX_W-1:0] sts_sync_cp_peak,
    input  wire [        `MRX_ANGLE_W-1:0] sts_sync_cp_magnitude,
    input  wire [        `MRX_ANGLE_W-1:0] sts_sync_cp_angle,
    input  wire [        `MRX_INDEX_W-1:0] sts_sync_xc_peak,
    input  wire [                    31:0] sts_sync_xc_metric,
    input  wire [  `MRX_SYNC_ENERGY_W-1:0] sts_sync_xc_energy,
    input  wire [        `MRX_ANGLE_W-1:0] sts_sync_coarse_angle,
    input  wire [                    15:0] sts_sync_integer_offset,
    input  wire [     `MRX_NCO_FREQ_W-1:0] sts_sync_correction,
    input  wire [        `MRX_INDEX_W-1:0] sts_sync_start,
    input  wire [                    31:0] sts_sync_track_time,
    input  wire [   `MRX_SYNC_TRACK_W-1:0] sts_sync_track_count,
    input  wire [                    31:0] sts_sync_track_freq,
    input  wire [        `MRX_INDEX_W-1:0] sts_sync_track_symbol,
    input  wire [                    31:0] sts_sync_track_xc,

    // mrx_cp
    input wire                        sts_cp_framing,
    input wire                        sts_cp_window_open,
    input wire [`MRX_CP_QUEUE_LOG2:0] sts_cp_queue_level,
    input wire [ `MRX_CP_COUNT_W-1:0] sts_cp_late_starts,
    input wire [ `MRX_CP_COUNT_W-1:0] sts_cp_dropped,
    input wire [ `MRX_CP_COUNT_W-1:0] sts_cp_lost,
    input wire [    `MRX_COUNT_W-1:0] sts_cp_windows,
    input wire [ `MRX_CP_COUNT_W-1:0] sts_cp_markers,

    // mrx_fft
    input wire [    `MRX_COUNT_W-1:0] sts_fft_frames,
    input wire [    `MRX_COUNT_W-1:0] sts_fft_clips,
    input wire [    `MRX_COUNT_W-1:0] sts_fft_markers,
    input wire [`MRX_FFT_SLOTS_W-1:0] sts_fft_slots,
    input wire [    `MRX_COUNT_W-1:0] sts_fft_waits,

    // mrx_map
    input wire [FFT_LOG2_MAX+3:0] sts_map_rebuf_wr_ptr,
    input wire [FFT_LOG2_MAX-3:0] sts_map_slots_used,
    input wire [FFT_LOG2_MAX-4:0] sts_map_next_slot,
    input wire [FFT_LOG2_MAX+2:0] sts_map_pilots_used,
    input wire [`MRX_COUNT_W-1:0] sts_map_frames,
    input wire [`MRX_COUNT_W-1:0] sts_map_drops,

    // mrx_ls
    input wire [     `MRX_COUNT_W-1:0] sts_ls_pilots,
    input wire [     `MRX_COUNT_W-1:0] sts_ls_cpes,
    input wire [`MRX_LS_WAITING_W-1:0] sts_ls_waiting,

    // mrx_tfit
    input wire [     `MRX_COUNT_W-1:0] sts_tfit_fitted,
    input wire [     `MRX_COUNT_W-1:0] sts_tfit_slot_waits,
    input wire                         sts_tfit_queue_overflow,
    input wire [`MRX_TFIT_QUEUE_W-1:0] sts_tfit_queue_level,

    // mrx_ffit
    input wire [ `MRX_COUNT_W-1:0] sts_ffit_symbols,
    input wire [ `MRX_COUNT_W-1:0] sts_ffit_erased,
    input wire [ `MRX_COUNT_W-1:0] sts_ffit_ml_passes,
    input wire [ `MRX_COUNT_W-1:0] sts_ffit_ml_drops,
    input wire [`MRX_ML_BANKS-1:0] sts_ffit_ml_owned,
    input wire [ `MRX_NOISE_W-1:0] sts_ffit_ml_noise,

    // mrx_eq
    output wire [`MRX_EQ_RANK_LOG2_W-1:0] cfg_eq_rank_log2,
    output wire                           cfg_eq_rank_own,
    input  wire [       `MRX_COUNT_W-1:0] sts_eq_res,

    // mrx_llr
    input wire [`MRX_COUNT_W-1:0] sts_llr_beats,
    input wire [`MRX_COUNT_W-1:0] sts_llr_packets,

    // Events and gates
    input wire [`MRX_NUM_EVENTS-1:0] unit_events,
    input wire [ `MRX_NUM_GATES-1:0] gate_en,

    // Frame link to mrx_cp
    input  wire                   cp_frame_req,
    output wire                   ctl_frame_ack,
    output wire                   ctl_frame_ok,
    output wire [`MRX_DESC_W-1:0] act_tmpl,
    output wire [            8:0] act_num_symbols,
    output wire                   act_continue,
    input  wire                   sched_rd_en,
    input  wire                   sched_rd_bank,
    input  wire [            7:0] sched_rd_addr,
    output wire [           15:0] sched_rd_data,
    input  wire                   desc_capture_valid,
    input  wire                   desc_capture_bank,
    input  wire                   retire_valid,
    input  wire                   retire_bank,

    // Search set to mrx_sync
    output wire [ 3:0] srch_fft_log2,
    output wire [ 1:0] srch_guard,
    output wire        srch_bank,
    output wire [15:0] srch_frame_offset,
    output wire [ 8:0] srch_seq_len,

    // Layout check with mrx_map
    output wire       chk_bank,
    output wire [5:0] chk_cluster_size,
    input  wire       map_chk_ok,

    // Report DMA taps
    input wire                            ffit_eq_valid,
    input wire                            eq_ffit_ready,
    input wire                            ffit_eq_sos,
    input wire                            ffit_eq_eos,
    input wire                            ffit_eq_marker,
    input wire [         `MRX_DESC_W-1:0] ffit_eq_desc,
    input wire [                     8:0] ffit_eq_cluster,
    input wire                            ffit_eq_soc,
    input wire                            ffit_eq_erase,
    input wire                            ffit_dma_first,
    input wire [                    31:0] ffit_eq_noise,
    input wire [32*NUM_ANT*NUM_LAYER-1:0] ffit_eq_h,
    input wire                            eq_llr_valid,
    input wire                            llr_eq_ready,
    input wire                            eq_llr_sos,
    input wire                            eq_llr_eos,
    input wire                            eq_llr_marker,
    input wire [         `MRX_DESC_W-1:0] eq_llr_desc,
    input wire [                     8:0] eq_llr_cluster,
    input wire                            eq_llr_soc,
    input wire                            eq_llr_eoc,
    input wire                            eq_llr_erase,
    input wire [        16*NUM_LAYER-1:0] eq_llr_sinr,
    input wire                            eq_dma_sinr_pending,

    // Report master
    output wire [  3:0] m_axi_awid,
    output wire [ 31:0] m_axi_awaddr,
    output wire [  7:0] m_axi_awlen,
    output wire [  2:0] m_axi_awsize,
    output wire [  1:0] m_axi_awburst,
    output wire         m_axi_awlock,
    output wire [  3:0] m_axi_awcache,
    output wire [  2:0] m_axi_awprot,
    output wire         m_axi_awvalid,
    input  wire         m_axi_awready,
    output wire [127:0] m_axi_wdata,
    output wire [ 15:0] m_axi_wstrb,
    output wire         m_axi_wlast,
    output wire         m_axi_wvalid,
    input  wire         m_axi_wready,
    input  wire [  3:0] m_axi_bid,
    input  wire [  1:0] m_axi_bresp,
    input  wire         m_axi_bvalid,
    output wire         m_axi_bready,
    output wire [  3:0] m_axi_arid,
    output wire [ 31:0] m_axi_araddr,
    output wire [  7:0] m_axi_arlen,
    output wire [  2:0] m_axi_arsize,
    output wire [  1:0] m_axi_arburst,
    output wire         m_axi_arlock,
    output wire [  3:0] m_axi_arcache,
    output wire [  2:0] m_axi_arprot,
    output wire         m_axi_arvalid,
    input  wire         m_axi_arready,
    input  wire [  3:0] m_axi_rid,
    input  wire [127:0] m_axi_rdata,
    input  wire [  1:0] m_axi_rresp,
    input  wire         m_axi_rlast,
    input  wire         m_axi_rvalid,
    output wire         m_axi_rready,
    output wire         gate_en_dma
);

  // --------------------------------------------------------------------------
  // Interconnect
  // --------------------------------------------------------------------------
  wire                       core_req_valid;
  wire [   `MRX_PADDR_W-1:0] core_req_addr;
  wire                       core_req_write;
  wire [               31:0] core_req_wdata;
  wire                       core_req_strb_ok;
  wire                       core_rsp_valid;
  wire [               31:0] core_rsp_rdata;
  wire                       core_rsp_error;
  wire                       core_apb_error;

  wire                       wr_en;
  wire [   `MRX_PADDR_W-1:0] wr_addr;
  wire [               31:0] wr_data;
  wire [   `MRX_PADDR_W-1:0] rd_addr;
  wire [               31:0] frame_rd_data;
  wire                       frame_rd_hit;
  wire                       frame_wr_error;
  wire [               31:0] event_rd_data;
  wire                       event_rd_hit;
  wire [               31:0] power_rd_data;
  wire                       power_rd_hit;
  wire [               31:0] dma_rd_data;
  wire                       dma_rd_hit;
  wire                       evt_report_drop;
  wire                       evt_axi_error;

  wire                       committed;
  wire                       running;
  wire                       active_bank;
  wire [                7:0] frame_count;
  wire [                1:0] bank_busy;
  wire [                1:0] bank_busy_now;
  wire [                9:0] inflight0;
  wire [                9:0] inflight1;
  wire [                8:0] lead_skip0;
  wire [                8:0] lead_skip1;
  wire                       evt_frame_start;
  wire                       evt_reject;

  wire                       sched_valid;
  wire                       sched_hold;
  wire                       sched_granted;
  wire                       sched_write;
  wire                       sched_bank;
  wire [                7:0] sched_index;
  wire [               15:0] sched_wdata;
  wire                       sched_done;
  wire [               15:0] sched_rdata;

  wire [               31:0] unit_rd_data;
  wire                       unit_rd_hit;

  reg  [`MRX_NUM_EVENTS-1:0] unit_events_reg;
  reg  [`MRX_NUM_EVENTS-1:0] ctl_events;
  wire [`MRX_NUM_EVENTS-1:0] all_events;

  // Unit events are registered on entry and applied one cycle later
  always @(posedge clk) begin
    if (!rst_n) unit_events_reg <= {`MRX_NUM_EVENTS{1'b0}};
    else unit_events_reg <= unit_events;
  end

  always @(*) begin
    ctl_events                       = {`MRX_NUM_EVENTS{1'b0}};
    ctl_events[`MRX_EVT_REJECT]      = evt_reject;
    ctl_events[`MRX_EVT_FRAME_START] = evt_frame_start;
    ctl_events[`MRX_EVT_APB_ERROR]   = core_apb_error;
    ctl_events[`MRX_EVT_REPORT_DROP] = evt_report_drop;
    ctl_events[`MRX_EVT_AXI_ERROR]   = evt_axi_error;
  end

  assign all_events = unit_events_reg | ctl_events;

  // Port outputs take their reset values with the quiet resets
  wire               event_irq;
  wire [        7:0] power_rf_gain;
  wire [NUM_ANT-1:0] power_rf_ant_en;

  assign irq       = event_irq & rst_quiet_n;
  assign rf_gain   = power_rf_gain & {8{rf_gain_quiet_n}};
  assign rf_ant_en = power_rf_ant_en & {NUM_ANT{rf_ant_quiet_n}};


  // --------------------------------------------------------------------------
  // Units
  // --------------------------------------------------------------------------
  mrx_ctl_bridge u_bridge (
      .pclk            (pclk),
      .presetn         (presetn),
      .presetn_quiet_n (presetn_quiet_n),
      .s_apb_paddr     (s_apb_paddr),
      .s_apb_psel      (s_apb_psel),
      .s_apb_penable   (s_apb_penable),
      .s_apb_pwrite    (s_apb_pwrite),
      .s_apb_pwdata    (s_apb_pwdata),
      .s_apb_pstrb     (s_apb_pstrb),
      .s_apb_prdata    (s_apb_prdata),
      .s_apb_pready    (s_apb_pready),
      .s_apb_pslverr   (s_apb_pslverr),
      .clk             (clk),
      .rst_n           (rst_n),
      .rst_quiet_n     (rst_quiet_n),
      .core_req_valid  (core_req_valid),
      .core_req_addr   (core_req_addr),
      .core_req_write  (core_req_write),
      .core_req_wdata  (core_req_wdata),
      .core_req_strb_ok(core_req_strb_ok),
      .core_rsp_valid  (core_rsp_valid),
      .core_rsp_rdata  (core_rsp_rdata),
      .core_rsp_error  (core_rsp_error),
      .core_apb_error  (core_apb_error)
  );

  mrx_ctl_regs #(
      .NUM_ANT     (NUM_ANT),
      .NUM_LAYER   (NUM_LAYER),
      .FFT_LOG2_MAX(FFT_LOG2_MAX)
  ) u_regs (
      .clk           (clk),
      .rst_n         (rst_n),
      .req_valid     (core_req_valid),
      .req_addr      (core_req_addr),
      .req_write     (core_req_write),
      .req_wdata     (core_req_wdata),
      .req_strb_ok   (core_req_strb_ok),
      .rsp_valid     (core_rsp_valid),
      .rsp_rdata     (core_rsp_rdata),
      .rsp_error     (core_rsp_error),
      .wr_en         (wr_en),
      .wr_addr       (wr_addr),
      .wr_data       (wr_data),
      .rd_addr       (rd_addr),
      .frame_rd_data (frame_rd_data),
      .frame_rd_hit  (frame_rd_hit),
      .frame_wr_error(frame_wr_error),
      .event_rd_data (event_rd_data),
      .event_rd_hit  (event_rd_hit),
      .power_rd_data (power_rd_data),
      .power_rd_hit  (power_rd_hit),
      .dma_rd_data   (dma_rd_data),
      .dma_rd_hit    (dma_rd_hit),
      .unit_rd_data  (unit_rd_data),
      .unit_rd_hit   (unit_rd_hit),
      .committed     (committed),
      .running       (running),
      .active_bank   (active_bank),
      .frame_count   (frame_count),
      .bank_busy     (bank_busy),
      .bank_busy_now (bank_busy_now),
      .inflight0     (inflight0),
      .inflight1     (inflight1),
      .lead_skip0    (lead_skip0),
      .lead_skip1    (lead_skip1),
      .sync_lost     (unit_events_reg[`MRX_EVT_SYNC_LOST]),
      .frame_enable  (frame_enable),
      .tbl_req_valid (tbl_req_valid),
      .tbl_req_write (tbl_req_write),
      .tbl_req_bank  (tbl_req_bank),
      .tbl_req_id    (tbl_req_id),
      .tbl_req_addr  (tbl_req_addr),
      .tbl_req_wdata (tbl_req_wdata),
      .tbl_rsp_valid (tbl_rsp_valid),
      .tbl_rsp_rdata (tbl_rsp_rdata),
      .sched_valid   (sched_valid),
      .sched_hold    (sched_hold),
      .sched_granted (sched_granted),
      .sched_write   (sched_write),
      .sched_bank    (sched_bank),
      .sched_index   (sched_index),
      .sched_wdata   (sched_wdata),
      .sched_done    (sched_done),
      .sched_rdata   (sched_rdata)
  );

  mrx_ctl_frame #(
      .FFT_LOG2_MAX(FFT_LOG2_MAX)
  ) u_frame (
      .clk               (clk),
      .rst_n             (rst_n),
      .wr_en             (wr_en),
      .wr_addr           (wr_addr),
      .wr_data           (wr_data),
      .wr_error          (frame_wr_error),
      .rd_addr           (rd_addr),
      .rd_data           (frame_rd_data),
      .rd_hit            (frame_rd_hit),
      .frame_enable      (frame_enable),
      .frame_end         (unit_events_reg[`MRX_EVT_FRAME_END]),
      .cp_frame_req      (cp_frame_req),
      .ctl_frame_ack     (ctl_frame_ack),
      .ctl_frame_ok      (ctl_frame_ok),
      .act_tmpl          (act_tmpl),
      .act_num_symbols   (act_num_symbols),
      .act_continue      (act_continue),
      .chk_bank          (chk_bank),
      .chk_cluster_size  (chk_cluster_size),
      .map_chk_ok        (map_chk_ok),
      .lead_skip0        (lead_skip0),
      .lead_skip1        (lead_skip1),
      .evt_frame_start   (evt_frame_start),
      .evt_reject        (evt_reject),
      .srch_fft_log2     (srch_fft_log2),
      .srch_guard        (srch_guard),
      .srch_bank         (srch_bank),
      .srch_frame_offset (srch_frame_offset),
      .srch_seq_len      (srch_seq_len),
      .desc_capture_valid(desc_capture_valid),
      .desc_capture_bank (desc_capture_bank),
      .retire_valid      (retire_valid),
      .retire_bank       (retire_bank),
      .committed         (committed),
      .running           (running),
      .active_bank       (active_bank),
      .frame_count       (frame_count),
      .bank_busy         (bank_busy),
      .bank_busy_now     (bank_busy_now),
      .inflight0         (inflight0),
      .inflight1         (inflight1)
  );

  mrx_ctl_sched u_sched (
      .clk           (clk),
      .rst_n         (rst_n),
      .sched_rd_en   (sched_rd_en),
      .sched_rd_bank (sched_rd_bank),
      .sched_rd_addr (sched_rd_addr),
      .sched_rd_data (sched_rd_data),
      .access_valid  (sched_valid),
      .access_hold   (sched_hold),
      .access_granted(sched_granted),
      .access_write  (sched_write),
      .access_bank   (sched_bank),
      .access_index  (sched_index),
      .access_wdata  (sched_wdata),
      .access_done   (sched_done),
      .access_rdata  (sched_rdata),
      .lead_skip0    (lead_skip0),
      .lead_skip1    (lead_skip1)
  );

  // --------------------------------------------------------------------------
  // Unit control fields and status
  // --------------------------------------------------------------------------
  mrx_ctl_unit #(
      .NUM_ANT     (NUM_ANT),
      .FFT_LOG2_MAX(FFT_LOG2_MAX)
  ) u_unit (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .wr_en                   (wr_en),
      .wr_addr                 (wr_addr),
      .wr_data                 (wr_data),
      .rd_addr                 (rd_addr),
      .rd_data                 (unit_rd_data),
      .rd_hit                  (unit_rd_hit),
      .cfg_fe_dc_enable        (cfg_fe_dc_enable),
      .cfg_fe_dc_shift         (cfg_fe_dc_shift),
      .cfg_fe_power_log2       (cfg_fe_power_log2),
      .cfg_fe_nco_freq         (cfg_fe_nco_freq),
      .sts_fe_power            (sts_fe_power),
      .sts_fe_dc               (sts_fe_dc),
      .sts_fe_accepted         (sts_fe_accepted),
      .sts_fe_index            (sts_fe_index),
      .sts_fe_freq             (sts_fe_freq),
      .sts_fe_phase            (sts_fe_phase),
      .sts_fe_running          (sts_fe_running),
      .sts_fe_joining          (sts_fe_joining),
      .sts_fe_powered          (sts_fe_powered),
      .cfg_sync_framing_en     (cfg_sync_framing_en),
      .cfg_sync_track_en       (cfg_sync_track_en),
      .cfg_sync_cp_shift       (cfg_sync_cp_shift),
      .cfg_sync_cp_metric_shift(cfg_sync_cp_metric_shift),
      .cfg_sync_xc_shift       (cfg_sync_xc_shift),
      .cfg_sync_ant_mask       (cfg_sync_ant_mask),
      .cfg_sync_cp_window      (cfg_sync_cp_window),
      .cfg_sync_cp_symbols     (cfg_sync_cp_symbols),
      .cfg_sync_cp_thresh      (cfg_sync_cp_thresh),
      .cfg_sync_xc_start       (cfg_sync_xc_start),
      .cfg_sync_xc_window      (cfg_sync_xc_window),
      .cfg_sync_xc_thresh      (cfg_sync_xc_thresh),
      .cfg_sync_frame_timeout  (cfg_sync_frame_timeout),
      .cfg_sync_track_cp_window(cfg_sync_track_cp_window),
      .cfg_sync_track_xc_window(cfg_sync_track_xc_window),
      .cfg_sync_freq_p         (cfg_sync_freq_p),
      .cfg_sync_freq_i         (cfg_sync_freq_i),
      .cfg_sync_step_limit     (cfg_sync_step_limit),
      .cfg_sync_track_lost     (cfg_sync_track_lost),
      .sts_sync_state          (sts_sync_state),
      .sts_sync_attempts       (sts_sync_attempts),
      .sts_sync_cp_peak        (sts_sync_cp_peak),
      .sts_sync_cp_magnitude   (sts_sync_cp_magnitude),
      .sts_sync_cp_angle       (sts_sync_cp_angle),
      .sts_sync_xc_peak        (sts_sync_xc_peak),
      .sts_sync_xc_metric      (sts_sync_xc_metric),
      .sts_sync_xc_energy      (sts_sync_xc_energy),
      .sts_sync_coarse_angle   (sts_sync_coarse_angle),
      .sts_sync_integer_offset (sts_sync_integer_offset),
      .sts_sync_correction     (sts_sync_correction),
      .sts_sync_start          (sts_sync_start),
      .sts_sync_track_time     (sts_sync_track_time),
      .sts_sync_track_count    (sts_sync_track_count),
      .sts_sync_track_freq     (sts_sync_track_freq),
      .sts_sync_track_symbol   (sts_sync_track_symbol),
      .sts_sync_track_xc       (sts_sync_track_xc),
      .sts_cp_framing          (sts_cp_framing),
      .sts_cp_window_open      (sts_cp_window_open),
      .sts_cp_queue_level      (sts_cp_queue_level),
      .sts_cp_late_starts      (sts_cp_late_starts),
      .sts_cp_dropped          (sts_cp_dropped),
      .sts_cp_lost             (sts_cp_lost),
      .sts_cp_windows          (sts_cp_windows),
      .sts_cp_markers          (sts_cp_markers),
      .sts_fft_frames          (sts_fft_frames),
      .sts_fft_clips           (sts_fft_clips),
      .sts_fft_markers         (sts_fft_markers),
      .sts_fft_slots           (sts_fft_slots),
      .sts_fft_waits           (sts_fft_waits),
      .sts_map_rebuf_wr_ptr    (sts_map_rebuf_wr_ptr),
      .sts_map_slots_used      (sts_map_slots_used),
      .sts_map_next_slot       (sts_map_next_slot),
      .sts_map_pilots_used     (sts_map_pilots_used),
      .sts_map_frames          (sts_map_frames),
      .sts_map_drops           (sts_map_drops),
      .sts_ls_pilots           (sts_ls_pilots),
      .sts_ls_cpes             (sts_ls_cpes),
      .sts_ls_waiting          (sts_ls_waiting),
      .sts_tfit_fitted         (sts_tfit_fitted),
      .sts_tfit_slot_waits     (sts_tfit_slot_waits),
      .sts_tfit_queue_overflow (sts_tfit_queue_overflow),
      .sts_tfit_queue_level    (sts_tfit_queue_level),
      .sts_ffit_symbols        (sts_ffit_symbols),
      .sts_ffit_erased         (sts_ffit_erased),
      .sts_ffit_ml_passes      (sts_ffit_ml_passes),
      .sts_ffit_ml_drops       (sts_ffit_ml_drops),
      .sts_ffit_ml_owned       (sts_ffit_ml_owned),
      .sts_ffit_ml_noise       (sts_ffit_ml_noise),
      .cfg_eq_rank_log2        (cfg_eq_rank_log2),
      .cfg_eq_rank_own         (cfg_eq_rank_own),
      .sts_eq_res              (sts_eq_res),
      .sts_llr_beats           (sts_llr_beats),
      .sts_llr_packets         (sts_llr_packets)
  );

  // --------------------------------------------------------------------------
  // Power manager
  // --------------------------------------------------------------------------
  mrx_ctl_power #(
      .NUM_ANT(NUM_ANT)
  ) u_power (
      .clk            (clk),
      .rst_n          (rst_n),
      .wr_en          (wr_en),
      .wr_addr        (wr_addr),
      .wr_data        (wr_data),
      .rd_addr        (rd_addr),
      .rd_data        (power_rd_data),
      .rd_hit         (power_rd_hit),
      .running        (running),
      .frame_end      (unit_events_reg[`MRX_EVT_FRAME_END]),
      .power_words    (sts_fe_power),
      .cp_ant_hold    (cp_ant_hold),
      .cp_sym_start   (cp_sym_start),
      .tfit_snr_valid (tfit_snr_valid),
      .tfit_snr_ant   (tfit_snr_ant),
      .tfit_snr_signal(tfit_snr_signal),
      .tfit_snr_resid (tfit_snr_resid),
      .rf_gain        (power_rf_gain),
      .rf_ant_en      (power_rf_ant_en),
      .pm_ant_request (pm_ant_request),
      .pm_ant_active  (pm_ant_active)
  );

  mrx_ctl_event #(
      .NUM_ANT(NUM_ANT)
  ) u_event (
      .clk    (clk),
      .rst_n  (rst_n),
      .events (all_events),
      .gate_en(gate_en),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_addr(rd_addr),
      .rd_data(event_rd_data),
      .rd_hit (event_rd_hit),
      .irq    (event_irq)
  );

  mrx_ctl_dma #(
      .NUM_ANT  (NUM_ANT),
      .NUM_LAYER(NUM_LAYER)
  ) u_dma (
      .clk                (clk),
      .rst_n              (rst_n),
      .rst_quiet_n        (rst_quiet_n),
      .scan_enable        (scan_enable),
      .wr_en              (wr_en),
      .wr_addr            (wr_addr),
      .wr_data            (wr_data),
      .rd_addr            (rd_addr),
      .rd_data            (dma_rd_data),
      .rd_hit             (dma_rd_hit),
      .ffit_eq_valid      (ffit_eq_valid),
      .eq_ffit_ready      (eq_ffit_ready),
      .ffit_eq_sos        (ffit_eq_sos),
      .ffit_eq_eos        (ffit_eq_eos),
      .ffit_eq_marker     (ffit_eq_marker),
      .ffit_eq_desc       (ffit_eq_desc),
      .ffit_eq_cluster    (ffit_eq_cluster),
      .ffit_eq_soc        (ffit_eq_soc),
      .ffit_eq_erase      (ffit_eq_erase),
      .ffit_dma_first     (ffit_dma_first),
      .ffit_eq_noise      (ffit_eq_noise),
      .ffit_eq_h          (ffit_eq_h),
      .eq_llr_valid       (eq_llr_valid),
      .llr_eq_ready       (llr_eq_ready),
      .eq_llr_sos         (eq_llr_sos),
      .eq_llr_eos         (eq_llr_eos),
      .eq_llr_marker      (eq_llr_marker),
      .eq_llr_desc        (eq_llr_desc),
      .eq_llr_cluster     (eq_llr_cluster),
      .eq_llr_soc         (eq_llr_soc),
      .eq_llr_eoc         (eq_llr_eoc),
      .eq_llr_erase       (eq_llr_erase),
      .eq_llr_sinr        (eq_llr_sinr),
      .eq_dma_sinr_pending(eq_dma_sinr_pending),
      .m_axi_awid         (m_axi_awid),
      .m_axi_awaddr       (m_axi_awaddr),
      .m_axi_awlen        (m_axi_awlen),
      .m_axi_awsize       (m_axi_awsize),
      .m_axi_awburst      (m_axi_awburst),
      .m_axi_awlock       (m_axi_awlock),
      .m_axi_awcache      (m_axi_awcache),
      .m_axi_awprot       (m_axi_awprot),
      .m_axi_awvalid      (m_axi_awvalid),
      .m_axi_awready      (m_axi_awready),
      .m_axi_wdata        (m_axi_wdata),
      .m_axi_wstrb        (m_axi_wstrb),
      .m_axi_wlast        (m_axi_wlast),
      .m_axi_wvalid       (m_axi_wvalid),
      .m_axi_wready       (m_axi_wready),
      .m_axi_bid          (m_axi_bid),
      .m_axi_bresp        (m_axi_bresp),
      .m_axi_bvalid       (m_axi_bvalid),
      .m_axi_bready       (m_axi_bready),
      .m_axi_arid         (m_axi_arid),
      .m_axi_araddr       (m_axi_araddr),
      .m_axi_arlen        (m_axi_arlen),
      .m_axi_arsize       (m_axi_arsize),
      .m_axi_arburst      (m_axi_arburst),
      .m_axi_arlock       (m_axi_arlock),
      .m_axi_arcache      (m_axi_arcache),
      .m_axi_arprot       (m_axi_arprot),
      .m_axi_arvalid      (m_axi_arvalid),
      .m_axi_arready      (m_axi_arready),
      .m_axi_rid          (m_axi_rid),
      .m_axi_rdata        (m_axi_rdata),
      .m_axi_rresp        (m_axi_rresp),
      .m_axi_rlast        (m_axi_rlast),
      .m_axi_rvalid       (m_axi_rvalid),
      .m_axi_rready       (m_axi_rready),
      .evt_report_drop    (evt_report_drop),
      .evt_axi_error      (evt_axi_error),
      .gate_en            (gate_en_dma)
  );

endmodule
