// ============================================================================
// mrx_top.v : Malambo-RX inner receiver top level
// ============================================================================

`include "mrx_defs.vh"

module mrx_top #(
    parameter integer NUM_ANT      = 4,
    parameter integer NUM_LAYER    = 2,
    parameter integer FFT_LOG2_MAX = 12
) (
    input wire clk,
    input wire rst_n,
    input wire pclk,
    input wire presetn,
    input wire scan_enable,

    // Antenna streams
    input  wire [32*NUM_ANT-1:0] s_axis_ant_tdata,
    input  wire [   NUM_ANT-1:0] s_axis_ant_tvalid,
    output wire [   NUM_ANT-1:0] s_axis_ant_tready,

    // Registers and tables
    input  wire [`MRX_PADDR_W-1:0] s_apb_paddr,
    input  wire                    s_apb_psel,
    input  wire                    s_apb_penable,
    input  wire                    s_apb_pwrite,
    input  wire [            31:0] s_apb_pwdata,
    input  wire [             3:0] s_apb_pstrb,
    input  wire [             2:0] s_apb_pprot,
    output wire [            31:0] s_apb_prdata,
    output wire                    s_apb_pready,
    output wire                    s_apb_pslverr,

    // Soft bits
    output wire [63:0] m_axis_llr_tdata,
    output wire [ 7:0] m_axis_llr_tkeep,
    output wire        m_axis_llr_tlast,
    output wire [31:0] m_axis_llr_tuser,
    output wire        m_axis_llr_tvalid,
    input  wire        m_axis_llr_tready,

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

    // RF control
    output wire               irq,
    output wire [        7:0] rf_gain,
    output wire [NUM_ANT-1:0] rf_ant_en
);

  localparam integer DESC_W = `MRX_DESC_W;
  localparam integer REBUF_ADDR_W = FFT_LOG2_MAX + 3;
  localparam integer HIST_SLOT_W = FFT_LOG2_MAX - 3;

  // The symbol queue of mrx_tfit holds 127 symbols with history slots and the
  // marker runs between them, so mrx_map admits no more than that.
  localparam integer HIST_SLOT_LIMIT = 127;

  // ==========================================================================
  // Reset trees
  // ==========================================================================
  // Leaves of the core tree, one per unit and antenna lane
  localparam integer LEAF_CTL = 0;
  localparam integer LEAF_FE = 1;
  localparam integer LEAF_FE_LANE = 2;
  localparam integer LEAF_SYNC = LEAF_FE_LANE + NUM_ANT;
  localparam integer LEAF_CP = LEAF_SYNC + 1;
  localparam integer LEAF_CP_LANE = LEAF_CP + 1;
  localparam integer LEAF_FFT = LEAF_CP_LANE + NUM_ANT;
  localparam integer LEAF_MAP = LEAF_FFT + 1;
  localparam integer LEAF_LS = LEAF_MAP + 1;
  localparam integer LEAF_TFIT = LEAF_LS + 1;
  localparam integer LEAF_FFIT = LEAF_TFIT + 1;
  localparam integer LEAF_EQ = LEAF_FFIT + 1;
  localparam integer LEAF_LLR = LEAF_EQ + 1;
  localparam integer CORE_LEAVES = LEAF_LLR + 1;

  // Quiet outputs of the core tree, at most eight masked bits each
  localparam integer QUIET_CTL = 0;
  localparam integer QUIET_GAIN = 1;
  localparam integer QUIET_ANT = 2;
  localparam integer CORE_QUIET = 3;

  wire [CORE_LEAVES-1:0] core_leaf_n;
  wire [ CORE_QUIET-1:0] core_quiet_n;
  wire                   apb_leaf_n;
  wire                   apb_quiet_n;
  wire                   llr_tvalid;

  mrx_reset #(
      .NUM_LEAVES(CORE_LEAVES),
      .NUM_QUIET (CORE_QUIET)
  ) u_core_reset (
      .clk        (clk),
      .rst_in_n   (rst_n),
      .rst_leaf_n (core_leaf_n),
      .rst_quiet_n(core_quiet_n)
  );

  mrx_reset #(
      .NUM_LEAVES(1),
      .NUM_QUIET (1)
  ) u_apb_reset (
      .clk        (pclk),
      .rst_in_n   (presetn),
      .rst_leaf_n (apb_leaf_n),
      .rst_quiet_n(apb_quiet_n)
  );

  // The LLR stream shares the quiet reset of the report master
  assign m_axis_llr_tvalid = llr_tvalid & core_quiet_n[QUIET_CTL];

  // ==========================================================================
  // Control fabric
  // ==========================================================================
  wire                            cfg_fe_dc_enable;
  wire [  `MRX_FE_DC_SHIFT_W-1:0] cfg_fe_dc_shift;
  wire [`MRX_FE_POWER_LOG2_W-1:0] cfg_fe_power_log2;
  wire [     `MRX_NCO_FREQ_W-1:0] cfg_fe_nco_freq;
  wire [          32*NUM_ANT-1:0] sts_fe_power;
  wire [          32*NUM_ANT-1:0] sts_fe_dc;
  wire [          32*NUM_ANT-1:0] sts_fe_accepted;
  wire [        `MRX_INDEX_W-1:0] sts_fe_index;
  wire [     `MRX_NCO_FREQ_W-1:0] sts_fe_freq;
  wire [                    31:0] sts_fe_phase;
  wire [             NUM_ANT-1:0] sts_fe_running;
  wire [             NUM_ANT-1:0] sts_fe_joining;
  wire [             NUM_ANT-1:0] sts_fe_powered;
  wire                            cfg_sync_framing_en;
  wire                            cfg_sync_track_en;
  wire [   `MRX_SYNC_SHIFT_W-1:0] cfg_sync_cp_shift;
  wire [   `MRX_SYNC_SHIFT_W-1:0] cfg_sync_cp_metric_shift;
  wire [   `MRX_SYNC_SHIFT_W-1:0] cfg_sync_xc_shift;
  wire [             NUM_ANT-1:0] cfg_sync_ant_mask;
  wire [ `MRX_SYNC_PERIODS_W-1:0] cfg_sync_cp_window;
  wire [ `MRX_SYNC_SYMBOLS_W-1:0] cfg_sync_cp_symbols;
  wire [  `MRX_SYNC_THRESH_W-1:0] cfg_sync_cp_thresh;
  wire [ `MRX_SYNC_PERIODS_W-1:0] cfg_sync_xc_start;
  wire [ `MRX_SYNC_PERIODS_W-1:0] cfg_sync_xc_window;
  wire [  `MRX_SYNC_THRESH_W-1:0] cfg_sync_xc_thresh;
  wire [ `MRX_SYNC_PERIODS_W-1:0] cfg_sync_frame_timeout;
  wire [    `MRX_SYNC_HALF_W-1:0] cfg_sync_track_cp_window;
  wire [    `MRX_SYNC_HALF_W-1:0] cfg_sync_track_xc_window;
  wire [    `MRX_SYNC_GAIN_W-1:0] cfg_sync_freq_p;
  wire [    `MRX_SYNC_GAIN_W-1:0] cfg_sync_freq_i;
  wire [   `MRX_SYNC_LIMIT_W-1:0] cfg_sync_step_limit;
  wire [   `MRX_SYNC_LIMIT_W-1:0] cfg_sync_track_lost;
  wire [   `MRX_SYNC_STATE_W-1:0] sts_sync_state;
  wire [`MRX_SYNC_ATTEMPTS_W-1:0] sts_sync_attempts;
  wire [        `MRX_INDEX_W-1:0] sts_sync_cp_peak;
  wire [        `MRX_ANGLE_W-1:0] sts_sync_cp_magnitude;
  wire [        `MRX_ANGLE_W-1:0] sts_sync_cp_angle;
  wire [        `MRX_INDEX_W-1:0] sts_sync_xc_peak;
  wire [                    31:0] sts_sync_xc_metric;
  wire [  `MRX_SYNC_ENERGY_W-1:0] sts_sync_xc_energy;
  wire [        `MRX_ANGLE_W-1:0] sts_sync_coarse_angle;
  wire [                    15:0] sts_sync_integer_offset;
  wire [     `MRX_NCO_FREQ_W-1:0] sts_sync_correction;
  wire [        `MRX_INDEX_W-1:0] sts_sync_start;
  wire [                    31:0] sts_sync_track_time;
  wire [   `MRX_SYNC_TRACK_W-1:0] sts_sync_track_count;
  wire [                    31:0] sts_sync_track_freq;
  wire [        `MRX_INDEX_W-1:0] sts_sync_track_symbol;
  wire [                    31:0] sts_sync_track_xc;
  wire                            sts_cp_framing;
  wire                            sts_cp_window_open;
  wire [    `MRX_CP_QUEUE_LOG2:0] sts_cp_queue_level;
  wire [     `MRX_CP_COUNT_W-1:0] sts_cp_late_starts;
  wire [     `MRX_CP_COUNT_W-1:0] sts_cp_dropped;
  wire [     `MRX_CP_COUNT_W-1:0] sts_cp_lost;
  wire [        `MRX_COUNT_W-1:0] sts_cp_windows;
  wire [     `MRX_CP_COUNT_W-1:0] sts_cp_markers;
  wire [        `MRX_COUNT_W-1:0] sts_fft_frames;
  wire [        `MRX_COUNT_W-1:0] sts_fft_clips;
  wire [        `MRX_COUNT_W-1:0] sts_fft_markers;
  wire [    `MRX_FFT_SLOTS_W-1:0] sts_fft_slots;
  wire [        `MRX_COUNT_W-1:0] sts_fft_waits;
  wire [        FFT_LOG2_MAX+3:0] sts_map_rebuf_wr_ptr;
  wire [        FFT_LOG2_MAX-3:0] sts_map_slots_used;
  wire [        FFT_LOG2_MAX-4:0] sts_map_next_slot;
  wire [        FFT_LOG2_MAX+2:0] sts_map_pilots_used;
  wire [        `MRX_COUNT_W-1:0] sts_map_frames;
  wire [        `MRX_COUNT_W-1:0] sts_map_drops;
  wire [        `MRX_COUNT_W-1:0] sts_ls_pilots;
  wire [        `MRX_COUNT_W-1:0] sts_ls_cpes;
  wire [   `MRX_LS_WAITING_W-1:0] sts_ls_waiting;
  wire [        `MRX_COUNT_W-1:0] sts_tfit_fitted;
  wire [        `MRX_COUNT_W-1:0] sts_tfit_slot_waits;
  wire                            sts_tfit_queue_overflow;
  wire [   `MRX_TFIT_QUEUE_W-1:0] sts_tfit_queue_level;
  wire [        `MRX_COUNT_W-1:0] sts_ffit_symbols;
  wire [        `MRX_COUNT_W-1:0] sts_ffit_erased;
  wire [        `MRX_COUNT_W-1:0] sts_ffit_ml_passes;
  wire [        `MRX_COUNT_W-1:0] sts_ffit_ml_drops;
  wire [       `MRX_ML_BANKS-1:0] sts_ffit_ml_owned;
  wire [        `MRX_NOISE_W-1:0] sts_ffit_ml_noise;
  wire [ `MRX_EQ_RANK_LOG2_W-1:0] cfg_eq_rank_log2;
  wire                            cfg_eq_rank_own;
  wire [        `MRX_COUNT_W-1:0] sts_eq_res;
  wire [        `MRX_COUNT_W-1:0] sts_llr_beats;
  wire [        `MRX_COUNT_W-1:0] sts_llr_packets;

  wire [`MRX_NUM_EVENTS-1:0] events_fe;
  wire [`MRX_NUM_EVENTS-1:0] events_sync;
  wire [`MRX_NUM_EVENTS-1:0] events_cp;
  wire [`MRX_NUM_EVENTS-1:0] events_fft;
  wire [`MRX_NUM_EVENTS-1:0] events_map;
  wire [`MRX_NUM_EVENTS-1:0] events_ls;
  wire [`MRX_NUM_EVENTS-1:0] events_tfit;
  wire [`MRX_NUM_EVENTS-1:0] events_ffit;
  wire [`MRX_NUM_EVENTS-1:0] events_eq;
  wire [`MRX_NUM_EVENTS-1:0] events_llr;
  wire [`MRX_NUM_EVENTS-1:0] unit_events;

  wire [          NUM_ANT:0] gate_en_fe;
  wire [                1:0] gate_en_sync;
  wire [          NUM_ANT:0] gate_en_cp;
  wire                       gate_en_fft;
  wire                       gate_en_map;
  wire                       gate_en_ls;
  wire                       gate_en_tfit;
  wire                       gate_en_ffit;
  wire                       gate_en_eq;
  wire                       gate_en_llr;
  wire                       gate_en_dma;
  wire [ `MRX_NUM_GATES-1:0] gate_en;

  wire                       tbl_req_valid;
  wire                       tbl_req_write;
  wire                       tbl_req_bank;
  wire [  `MRX_TBL_ID_W-1:0] tbl_req_id;
  wire [`MRX_TBL_ADDR_W-1:0] tbl_req_addr;
  wire [               31:0] tbl_req_wdata;
  wire                       tbl_rsp_valid_sync;
  wire [               31:0] tbl_rsp_rdata_sync;
  wire                       tbl_rsp_valid_map;
  wire [               31:0] tbl_rsp_rdata_map;
  wire                       tbl_rsp_valid_tfit;
  wire [               31:0] tbl_rsp_rdata_tfit;
  wire                       tbl_rsp_valid_ffit;
  wire [               31:0] tbl_rsp_rdata_ffit;
  wire                       tbl_rsp_valid;
  wire [               31:0] tbl_rsp_rdata;

  wire [        NUM_ANT-1:0] pm_ant_active;

  // Power manager links
  wire [        NUM_ANT-1:0] pm_ant_request;
  wire [        NUM_ANT-1:0] cp_ant_hold;
  wire                       cp_sym_start;

  // CONTROL.FRAME_EN already gates frame acceptance inside mrx_ctl
  /* verilator lint_off UNUSEDSIGNAL */
  wire                       frame_enable;
  /* verilator lint_on UNUSEDSIGNAL */

  // Event and response merge
  assign unit_events = events_fe | events_sync | events_cp | events_fft | events_map |
      events_ls | events_tfit | events_ffit | events_eq | events_llr;

  assign tbl_rsp_valid = tbl_rsp_valid_sync | tbl_rsp_valid_map | tbl_rsp_valid_tfit |
      tbl_rsp_valid_ffit;
  assign tbl_rsp_rdata = ({32{tbl_rsp_valid_sync}} & tbl_rsp_rdata_sync) |
      ({32{tbl_rsp_valid_map}} & tbl_rsp_rdata_map) |
      ({32{tbl_rsp_valid_tfit}} & tbl_rsp_rdata_tfit) |
      ({32{tbl_rsp_valid_ffit}} & tbl_rsp_rdata_ffit);

  // Gate enables in counter order
  assign gate_en[`MRX_GATE_FE] = gate_en_fe[0];
  assign gate_en[`MRX_GATE_FE_LANE0+3:`MRX_GATE_FE_LANE0] = {
    {(4 - NUM_ANT) {1'b0}}, gate_en_fe[NUM_ANT:1]
  };
  assign gate_en[`MRX_GATE_SYNC_CP] = gate_en_sync[0];
  assign gate_en[`MRX_GATE_SYNC_XC] = gate_en_sync[1];
  assign gate_en[`MRX_GATE_CP] = gate_en_cp[0];
  assign gate_en[`MRX_GATE_CP_LANE0+3:`MRX_GATE_CP_LANE0] = {
    {(4 - NUM_ANT) {1'b0}}, gate_en_cp[NUM_ANT:1]
  };
  assign gate_en[`MRX_GATE_FFT] = gate_en_fft;
  assign gate_en[`MRX_GATE_MAP] = gate_en_map;
  assign gate_en[`MRX_GATE_LS] = gate_en_ls;
  assign gate_en[`MRX_GATE_TFIT] = gate_en_tfit;
  assign gate_en[`MRX_GATE_FFIT] = gate_en_ffit;
  assign gate_en[`MRX_GATE_EQ] = gate_en_eq;
  assign gate_en[`MRX_GATE_LLR] = gate_en_llr;
  assign gate_en[`MRX_GATE_DMA] = gate_en_dma;

  // ==========================================================================
  // Unit links
  // ==========================================================================
  wire                            fe_valid;
  wire [          `MRX_ANT_W-1:0] fe_ant;
  wire [        `MRX_INDEX_W-1:0] fe_index;
  wire [       `MRX_SAMPLE_W-1:0] fe_data;
  wire [             NUM_ANT-1:0] fe_running;
  wire                            sync_nco_valid;
  wire [                    31:0] sync_nco_delta;

  wire [                     3:0] srch_fft_log2;
  wire [                     1:0] srch_guard;
  wire                            srch_bank;
  wire [                    15:0] srch_frame_offset;
  wire [                     8:0] srch_seq_len;
  wire                            sync_start_valid;
  wire [        `MRX_INDEX_W-1:0] sync_start_index;
  wire                            sync_step_valid;
  wire [                     1:0] sync_step;
  wire                            cp_framing;
  wire                            cp_frame_end;

  wire                            cp_frame_req;
  wire                            ctl_frame_ack;
  wire                            ctl_frame_ok;
  wire [              DESC_W-1:0] act_tmpl;
  wire [                     8:0] act_num_symbols;
  wire                            act_continue;
  wire                            sched_rd_en;
  wire                            sched_rd_bank;
  wire [                     7:0] sched_rd_addr;
  wire [                    15:0] sched_rd_data;
  wire                            desc_capture_valid;
  wire                            desc_capture_bank;
  wire                            retire_valid;
  wire                            retire_bank;
  wire                            chk_bank;
  wire [                     5:0] chk_cluster_size;
  wire                            map_chk_ok;

  // ML link between mrx_ls and mrx_ffit, and rule R8 of ML_TAPS
  wire                            ls_ffit_valid;
  wire [                     1:0] ls_ffit_type;
  wire [                     1:0] ls_ffit_ant;
  wire                            ls_ffit_first;
  wire                            ls_ffit_layer;
  wire [              DESC_W-1:0] ls_ffit_desc;
  wire [                    31:0] ls_ffit_raw;
  wire                            ffit_ls_cpe_valid;
  wire [                    36:0] ffit_ls_cpe_x;
  wire [                    36:0] ffit_ls_cpe_y;
  wire                            ffit_chk_ok;
  wire                            layout_chk_ok = map_chk_ok & ffit_chk_ok;

  wire                            cp_fft_valid;
  wire                            fft_cp_ready;
  wire                            cp_fft_sof;
  wire                            cp_fft_eof;
  wire                            cp_fft_marker;
  wire [                     1:0] cp_fft_ant;
  wire [              DESC_W-1:0] cp_fft_desc;
  wire [                    15:0] cp_fft_peak;
  wire [                    31:0] cp_fft_data;

  wire                            fft_map_valid;
  wire                            map_fft_ready;
  wire [                     1:0] fft_map_slot;
  wire [                     1:0] fft_map_ant;
  wire [              DESC_W-1:0] fft_map_desc;
  wire                            fft_map_marker;
  wire [                     4:0] fft_map_exp;
  wire                            map_fft_done;
  wire [          FFT_LOG2_MAX:0] map_fft_left;
  wire                            map_fft_rd_en;
  wire [                     1:0] map_fft_rd_slot;
  wire [        FFT_LOG2_MAX-1:0] map_fft_rd_addr;
  wire [                    31:0] fft_map_rd_data;

  wire                            map_ls_valid;
  wire [                     1:0] map_ls_type;
  wire [                     1:0] map_ls_ant;
  wire [              DESC_W-1:0] map_ls_desc;
  wire                            map_ls_first;
  wire [           HIST_SLOT_W-1:0] map_ls_slot;
  wire [        FFT_LOG2_MAX+1:0] map_ls_base;
  wire [                     5:0] map_ls_stride;
  wire                            map_ls_layer;
  wire [                     2:0] map_ls_seq;
  wire [                    31:0] map_ls_data;
  wire                            ls_map_hist_free;

  wire                            eq_rebuf_rd_en;
  wire [        REBUF_ADDR_W-1:0] eq_rebuf_rd_addr;
  wire [          REBUF_ADDR_W:0] eq_rebuf_rd_ptr;
  wire [          32*NUM_ANT-1:0] map_rebuf_rd_data;

  wire                            ls_tfit_valid;
  wire                            ls_tfit_open;
  wire                            ls_tfit_pilot;
  wire [              DESC_W-1:0] ls_tfit_desc;
  wire [                     1:0] ls_tfit_ant;
  wire [           HIST_SLOT_W-1:0] ls_tfit_slot;
  wire                            tfit_hist_rd_en;
  wire [                     1:0] tfit_hist_rd_ant;
  wire [           HIST_SLOT_W-1:0] tfit_hist_rd_slot;
  wire [                     8:0] tfit_hist_rd_cluster;
  wire [                   127:0] ls_hist_rd_data;
  wire                            ls_hist_rd_ready;
  wire                            tfit_hist_free;
  wire                            tfit_ls_valid;
  wire [                     1:0] tfit_ls_ant;
  wire [                    31:0] tfit_ls_fit;
  wire [                    31:0] tfit_ls_raw;
  wire                            tfit_ls_last;
  wire                            tfit_ls_empty;

  // Antenna SNR from mrx_tfit, not consumed until mrx_ctl takes it
  /* verilator lint_off UNUSEDSIGNAL */
  wire                            tfit_snr_valid;
  wire [                     1:0] tfit_snr_ant;
  wire [                    31:0] tfit_snr_signal;
  wire [                    31:0] tfit_snr_resid;
  /* verilator lint_on UNUSEDSIGNAL */

  wire                            ls_eq_cpe_valid;
  wire                            eq_ls_cpe_ready;
  wire [                    15:0] ls_eq_cpe_angle;
  wire [                    31:0] ls_eq_cpe_phasor;

  wire                            tfit_ffit_valid;
  wire                            ffit_tfit_ready;
  wire [              DESC_W-1:0] tfit_ffit_desc;
  wire [                    24:0] tfit_ffit_info;
  wire [                    19:0] tfit_ffit_done;
  wire [                     1:0] tfit_ffit_final;
  wire                            tfit_ffit_progress;
  wire                            ffit_tfit_rd_en;
  wire                            ffit_tfit_rd_slot;
  wire [        FFT_LOG2_MAX-2:0] ffit_tfit_rd_addr;
  wire [          32*NUM_ANT-1:0] tfit_ffit_rd_data;
  wire                            ffit_tfit_crd_en;
  wire                            ffit_tfit_crd_slot;
  wire [        FFT_LOG2_MAX-4:0] ffit_tfit_crd_addr;
  wire [                    40:0] tfit_ffit_crd_data;
  wire                            ffit_tfit_free;

  wire                            ffit_eq_valid;
  wire                            eq_ffit_ready;
  wire                            ffit_eq_sos;
  wire                            ffit_eq_eos;
  wire                            ffit_eq_marker;
  wire [              DESC_W-1:0] ffit_eq_desc;
  wire [                     8:0] ffit_eq_cluster;
  wire                            ffit_eq_soc;
  wire                            ffit_eq_eoc;
  wire [                    11:0] ffit_eq_sc;
  wire [32*NUM_ANT*NUM_LAYER-1:0] ffit_eq_h;
  wire [                    31:0] ffit_eq_noise;
  wire                            ffit_eq_erase;
  wire                            ffit_dma_first;

  wire                            eq_llr_valid;
  wire                            llr_eq_ready;
  wire                            eq_llr_sos;
  wire                            eq_llr_eos;
  wire                            eq_llr_marker;
  wire [              DESC_W-1:0] eq_llr_desc;
  wire [                     8:0] eq_llr_cluster;
  wire                            eq_llr_soc;
  wire                            eq_llr_eoc;
  wire                            eq_llr_erase;
  wire [        32*NUM_LAYER-1:0] eq_llr_symbol;
  wire [        16*NUM_LAYER-1:0] eq_llr_sinr;
  wire                            eq_dma_sinr_pending;

  // ==========================================================================
  // Units
  // ==========================================================================
  mrx_ctl #(
      .NUM_ANT     (NUM_ANT),
      .NUM_LAYER   (NUM_LAYER),
      .FFT_LOG2_MAX(FFT_LOG2_MAX)
  ) u_ctl (
      .pclk                     (pclk),
      .presetn                  (apb_leaf_n),
      .presetn_quiet_n          (apb_quiet_n),
      .s_apb_paddr              (s_apb_paddr),
      .s_apb_psel               (s_apb_psel),
      .s_apb_penable            (s_apb_penable),
      .s_apb_pwrite             (s_apb_pwrite),
      .s_apb_pwdata             (s_apb_pwdata),
      .s_apb_pstrb              (s_apb_pstrb),
      .s_apb_pprot              (s_apb_pprot),
      .s_apb_prdata             (s_apb_prdata),
      .s_apb_pready             (s_apb_pready),
      .s_apb_pslverr            (s_apb_pslverr),
      .clk                      (clk),
      .rst_n                    (core_leaf_n[LEAF_CTL]),
      .rst_quiet_n              (core_quiet_n[QUIET_CTL]),
      .rf_gain_quiet_n          (core_quiet_n[QUIET_GAIN]),
      .rf_ant_quiet_n           (core_quiet_n[QUIET_ANT]),
      .scan_enable              (scan_enable),
      .irq                      (irq),
      .rf_gain                  (rf_gain),
      .rf_ant_en                (rf_ant_en),
      .pm_ant_request           (pm_ant_request),
      .pm_ant_active            (pm_ant_active),
      .cp_ant_hold              (cp_ant_hold),
      .cp_sym_start             (cp_sym_start),
      .frame_enable             (frame_enable),
      .tfit_snr_valid           (tfit_snr_valid),
      .tfit_snr_ant             (tfit_snr_ant),
      .tfit_snr_signal          (tfit_snr_signal),
      .tfit_snr_resid           (tfit_snr_resid),
      .tbl_req_valid            (tbl_req_valid),
      .tbl_req_write            (tbl_req_write),
      .tbl_req_bank             (tbl_req_bank),
      .tbl_req_id               (tbl_req_id),
      .tbl_req_addr             (tbl_req_addr),
      .tbl_req_wdata            (tbl_req_wdata),
      .tbl_rsp_valid            (tbl_rsp_valid),
      .tbl_rsp_rdata            (tbl_rsp_rdata),
      .cfg_fe_dc_enable         (cfg_fe_dc_enable),
      .cfg_fe_dc_shift          (cfg_fe_dc_shift),
      .cfg_fe_power_log2        (cfg_fe_power_log2),
      .cfg_fe_nco_freq          (cfg_fe_nco_freq),
      .sts_fe_power             (sts_fe_power),
      .sts_fe_dc                (sts_fe_dc),
      .sts_fe_accepted          (sts_fe_accepted),
      .sts_fe_index             (sts_fe_index),
      .sts_fe_freq              (sts_fe_freq),
      .sts_fe_phase             (sts_fe_phase),
      .sts_fe_running           (sts_fe_running),
      .sts_fe_joining           (sts_fe_joining),
      .sts_fe_powered           (sts_fe_powered),
      .cfg_sync_framing_en      (cfg_sync_framing_en),
      .cfg_sync_track_en        (cfg_sync_track_en),
      .cfg_sync_cp_shift        (cfg_sync_cp_shift),
      .cfg_sync_cp_metric_shift (cfg_sync_cp_metric_shift),
      .cfg_sync_xc_shift        (cfg_sync_xc_shift),
      .cfg_sync_ant_mask        (cfg_sync_ant_mask),
      .cfg_sync_cp_window       (cfg_sync_cp_window),
      .cfg_sync_cp_symbols      (cfg_sync_cp_symbols),
      .cfg_sync_cp_thresh       (cfg_sync_cp_thresh),
      .cfg_sync_xc_start        (cfg_sync_xc_start),
      .cfg_sync_xc_window       (cfg_sync_xc_window),
      .cfg_sync_xc_thresh       (cfg_sync_xc_thresh),
      .cfg_sync_frame_timeout   (cfg_sync_frame_timeout),
      .cfg_sync_track_cp_window (cfg_sync_track_cp_window),
      .cfg_sync_track_xc_window (cfg_sync_track_xc_window),
      .cfg_sync_freq_p          (cfg_sync_freq_p),
      .cfg_sync_freq_i          (cfg_sync_freq_i),
      .cfg_sync_step_limit      (cfg_sync_step_limit),
      .cfg_sync_track_lost      (cfg_sync_track_lost),
      .sts_sync_state           (sts_sync_state),
      .sts_sync_attempts        (sts_sync_attempts),
      .sts_sync_cp_peak         (sts_sync_cp_peak),
      .sts_sync_cp_magnitude    (sts_sync_cp_magnitude),
      .sts_sync_cp_angle        (sts_sync_cp_angle),
      .sts_sync_xc_peak         (sts_sync_xc_peak),
      .sts_sync_xc_metric       (sts_sync_xc_metric),
      .sts_sync_xc_energy       (sts_sync_xc_energy),
      .sts_sync_coarse_angle    (sts_sync_coarse_angle),
      .sts_sync_integer_offset  (sts_sync_integer_offset),
      .sts_sync_correction      (sts_sync_correction),
      .sts_sync_start           (sts_sync_start),
      .sts_sync_track_time      (sts_sync_track_time),
      .sts_sync_track_count     (sts_sync_track_count),
      .sts_sync_track_freq      (sts_sync_track_freq),
      .sts_sync_track_symbol    (sts_sync_track_symbol),
      .sts_sync_track_xc        (sts_sync_track_xc),
      .sts_cp_framing           (sts_cp_framing),
      .sts_cp_window_open       (sts_cp_window_open),
      .sts_cp_queue_level       (sts_cp_queue_level),
      .sts_cp_late_starts       (sts_cp_late_starts),
      .sts_cp_dropped           (sts_cp_dropped),
      .sts_cp_lost              (sts_cp_lost),
      .sts_cp_windows           (sts_cp_windows),
      .sts_cp_markers           (sts_cp_markers),
      .sts_fft_frames           (sts_fft_frames),
      .sts_fft_clips            (sts_fft_clips),
      .sts_fft_markers          (sts_fft_markers),
      .sts_fft_slots            (sts_fft_slots),
      .sts_fft_waits            (sts_fft_waits),
      .sts_map_rebuf_wr_ptr     (sts_map_rebuf_wr_ptr),
      .sts_map_slots_used       (sts_map_slots_used),
      .sts_map_next_slot        (sts_map_next_slot),
      .sts_map_pilots_used      (sts_map_pilots_used),
      .sts_map_frames           (sts_map_frames),
      .sts_map_drops            (sts_map_drops),
      .sts_ls_pilots            (sts_ls_pilots),
      .sts_ls_cpes              (sts_ls_cpes),
      .sts_ls_waiting           (sts_ls_waiting),
      .sts_tfit_fitted          (sts_tfit_fitted),
      .sts_tfit_slot_waits      (sts_tfit_slot_waits),
      .sts_tfit_queue_overflow  (sts_tfit_queue_overflow),
      .sts_tfit_queue_level     (sts_tfit_queue_level),
      .sts_ffit_symbols         (sts_ffit_symbols),
      .sts_ffit_erased          (sts_ffit_erased),
      .sts_ffit_ml_passes       (sts_ffit_ml_passes),
      .sts_ffit_ml_drops        (sts_ffit_ml_drops),
      .sts_ffit_ml_owned        (sts_ffit_ml_owned),
      .sts_ffit_ml_noise        (sts_ffit_ml_noise),
      .cfg_eq_rank_log2         (cfg_eq_rank_log2),
      .cfg_eq_rank_own          (cfg_eq_rank_own),
      .sts_eq_res               (sts_eq_res),
      .sts_llr_beats            (sts_llr_beats),
      .sts_llr_packets          (sts_llr_packets),
      .unit_events              (unit_events),
      .gate_en                  (gate_en),
      .cp_frame_req             (cp_frame_req),
      .ctl_frame_ack            (ctl_frame_ack),
      .ctl_frame_ok             (ctl_frame_ok),
      .act_tmpl                 (act_tmpl),
      .act_num_symbols          (act_num_symbols),
      .act_continue             (act_continue),
      .sched_rd_en              (sched_rd_en),
      .sched_rd_bank            (sched_rd_bank),
      .sched_rd_addr            (sched_rd_addr),
      .sched_rd_data            (sched_rd_data),
      .desc_capture_valid       (desc_capture_valid),
      .desc_capture_bank        (desc_capture_bank),
      .retire_valid             (retire_valid),
      .retire_bank              (retire_bank),
      .srch_fft_log2            (srch_fft_log2),
      .srch_guard               (srch_guard),
      .srch_bank                (srch_bank),
      .srch_frame_offset        (srch_frame_offset),
      .srch_seq_len             (srch_seq_len),
      .chk_bank                 (chk_bank),
      .chk_cluster_size         (chk_cluster_size),
      .map_chk_ok               (layout_chk_ok),
      .ffit_eq_valid            (ffit_eq_valid),
      .eq_ffit_ready            (eq_ffit_ready),
      .ffit_eq_sos              (ffit_eq_sos),
      .ffit_eq_eos              (ffit_eq_eos),
      .ffit_eq_marker           (ffit_eq_marker),
      .ffit_eq_desc             (ffit_eq_desc),
      .ffit_eq_cluster          (ffit_eq_cluster),
      .ffit_eq_soc              (ffit_eq_soc),
      .ffit_eq_erase            (ffit_eq_erase),
      .ffit_dma_first           (ffit_dma_first),
      .ffit_eq_noise            (ffit_eq_noise),
      .ffit_eq_h                (ffit_eq_h),
      .eq_llr_valid             (eq_llr_valid),
      .llr_eq_ready             (llr_eq_ready),
      .eq_llr_sos               (eq_llr_sos),
      .eq_llr_eos               (eq_llr_eos),
      .eq_llr_marker            (eq_llr_marker),
      .eq_llr_desc              (eq_llr_desc),
      .eq_llr_cluster           (eq_llr_cluster),
      .eq_llr_soc               (eq_llr_soc),
      .eq_llr_eoc               (eq_llr_eoc),
      .eq_llr_erase             (eq_llr_erase),
      .eq_llr_sinr              (eq_llr_sinr),
      .eq_dma_sinr_pending      (eq_dma_sinr_pending),
      .m_axi_awid               (m_axi_awid),
      .m_axi_awaddr             (m_axi_awaddr),
      .m_axi_awlen              (m_axi_awlen),
      .m_axi_awsize             (m_axi_awsize),
      .m_axi_awburst            (m_axi_awburst),
      .m_axi_awlock             (m_axi_awlock),
      .m_axi_awcache            (m_axi_awcache),
      .m_axi_awprot             (m_axi_awprot),
      .m_axi_awvalid            (m_axi_awvalid),
      .m_axi_awready            (m_axi_awready),
      .m_axi_wdata              (m_axi_wdata),
      .m_axi_wstrb              (m_axi_wstrb),
      .m_axi_wlast              (m_axi_wlast),
      .m_axi_wvalid             (m_axi_wvalid),
      .m_axi_wready             (m_axi_wready),
      .m_axi_bid                (m_axi_bid),
      .m_axi_bresp              (m_axi_bresp),
      .m_axi_bvalid             (m_axi_bvalid),
      .m_axi_bready             (m_axi_bready),
      .m_axi_arid               (m_axi_arid),
      .m_axi_araddr             (m_axi_araddr),
      .m_axi_arlen              (m_axi_arlen),
      .m_axi_arsize             (m_axi_arsize),
      .m_axi_arburst            (m_axi_arburst),
      .m_axi_arlock             (m_axi_arlock),
      .m_axi_arcache            (m_axi_arcache),
      .m_axi_arprot             (m_axi_arprot),
      .m_axi_arvalid            (m_axi_arvalid),
      .m_axi_arready            (m_axi_arready),
      .m_axi_rid                (m_axi_rid),
      .m_axi_rdata              (m_axi_rdata),
      .m_axi_rresp              (m_axi_rresp),
      .m_axi_rlast              (m_axi_rlast),
      .m_axi_rvalid             (m_axi_rvalid),
      .m_axi_rready             (m_axi_rready),
      .gate_en_dma              (gate_en_dma)
  );

  mrx_fe #(
      .NUM_ANT(NUM_ANT)
  ) u_fe (
      .clk              (clk),
      .rst_n            (core_leaf_n[LEAF_FE]),
      .lane_rst_n       (core_leaf_n[LEAF_FE_LANE+:NUM_ANT]),
      .rst_quiet_n      (core_quiet_n[QUIET_ANT]),
      .scan_enable      (scan_enable),
      .cfg_dc_enable    (cfg_fe_dc_enable),
      .cfg_dc_shift     (cfg_fe_dc_shift),
      .cfg_power_log2   (cfg_fe_power_log2),
      .cfg_nco_freq     (cfg_fe_nco_freq),
      .sts_power        (sts_fe_power),
      .sts_dc           (sts_fe_dc),
      .sts_accepted     (sts_fe_accepted),
      .sts_index        (sts_fe_index),
      .sts_freq         (sts_fe_freq),
      .sts_phase        (sts_fe_phase),
      .sts_running      (sts_fe_running),
      .sts_joining      (sts_fe_joining),
      .sts_powered      (sts_fe_powered),
      .events           (events_fe),
      .gate_en          (gate_en_fe),
      .s_axis_ant_tdata (s_axis_ant_tdata),
      .s_axis_ant_tvalid(s_axis_ant_tvalid),
      .s_axis_ant_tready(s_axis_ant_tready),
      .pm_ant_active    (pm_ant_active),
      .sync_nco_valid   (sync_nco_valid),
      .sync_nco_delta   (sync_nco_delta),
      .fe_valid         (fe_valid),
      .fe_ant           (fe_ant),
      .fe_index         (fe_index),
      .fe_data          (fe_data),
      .fe_running       (fe_running)
  );

  mrx_sync #(
      .NUM_ANT     (NUM_ANT),
      .FFT_LOG2_MAX(FFT_LOG2_MAX)
  ) u_sync (
      .clk              (clk),
      .rst_n            (core_leaf_n[LEAF_SYNC]),
      .scan_enable      (scan_enable),
      .cfg_framing_en   (cfg_sync_framing_en),
      .cfg_track_en     (cfg_sync_track_en),
      .cfg_cp_shift     (cfg_sync_cp_shift),
      .cfg_cp_metric_shift(cfg_sync_cp_metric_shift),
      .cfg_xc_shift     (cfg_sync_xc_shift),
      .cfg_ant_mask     (cfg_sync_ant_mask),
      .cfg_cp_window    (cfg_sync_cp_window),
      .cfg_cp_symbols   (cfg_sync_cp_symbols),
      .cfg_cp_thresh    (cfg_sync_cp_thresh),
      .cfg_xc_start     (cfg_sync_xc_start),
      .cfg_xc_window    (cfg_sync_xc_window),
      .cfg_xc_thresh    (cfg_sync_xc_thresh),
      .cfg_frame_timeout(cfg_sync_frame_timeout),
      .cfg_track_cp_window(cfg_sync_track_cp_window),
      .cfg_track_xc_window(cfg_sync_track_xc_window),
      .cfg_freq_p       (cfg_sync_freq_p),
      .cfg_freq_i       (cfg_sync_freq_i),
      .cfg_step_limit   (cfg_sync_step_limit),
      .cfg_track_lost   (cfg_sync_track_lost),
      .sts_state        (sts_sync_state),
      .sts_attempts     (sts_sync_attempts),
      .sts_cp_peak      (sts_sync_cp_peak),
      .sts_cp_magnitude (sts_sync_cp_magnitude),
      .sts_cp_angle     (sts_sync_cp_angle),
      .sts_xc_peak      (sts_sync_xc_peak),
      .sts_xc_metric    (sts_sync_xc_metric),
      .sts_xc_energy    (sts_sync_xc_energy),
      .sts_coarse_angle (sts_sync_coarse_angle),
      .sts_integer_offset(sts_sync_integer_offset),
      .sts_correction   (sts_sync_correction),
      .sts_start        (sts_sync_start),
      .sts_track_time   (sts_sync_track_time),
      .sts_track_count  (sts_sync_track_count),
      .sts_track_freq   (sts_sync_track_freq),
      .sts_track_symbol (sts_sync_track_symbol),
      .sts_track_xc     (sts_sync_track_xc),
      .events           (events_sync),
      .gate_en          (gate_en_sync),
      .tbl_req_valid    (tbl_req_valid),
      .tbl_req_write    (tbl_req_write),
      .tbl_req_bank     (tbl_req_bank),
      .tbl_req_id       (tbl_req_id),
      .tbl_req_addr     (tbl_req_addr),
      .tbl_req_wdata    (tbl_req_wdata),
      .tbl_rsp_valid    (tbl_rsp_valid_sync),
      .tbl_rsp_rdata    (tbl_rsp_rdata_sync),
      .fe_valid         (fe_valid),
      .fe_ant           (fe_ant),
      .fe_index         (fe_index),
      .fe_data          (fe_data),
      .fe_running       (fe_running),
      .srch_fft_log2    (srch_fft_log2),
      .srch_guard       (srch_guard),
      .srch_bank        (srch_bank),
      .srch_frame_offset(srch_frame_offset),
      .srch_seq_len     (srch_seq_len),
      .cp_framing       (cp_framing),
      .cp_frame_end     (cp_frame_end),
      .act_num_symbols  (act_num_symbols),
      .sync_start_valid (sync_start_valid),
      .sync_start_index (sync_start_index),
      .sync_step_valid  (sync_step_valid),
      .sync_step        (sync_step),
      .sync_nco_valid   (sync_nco_valid),
      .sync_nco_delta   (sync_nco_delta)
  );

  mrx_cp #(
      .NUM_ANT     (NUM_ANT),
      .FFT_LOG2_MAX(FFT_LOG2_MAX)
  ) u_cp (
      .clk               (clk),
      .rst_n             (core_leaf_n[LEAF_CP]),
      .lane_rst_n        (core_leaf_n[LEAF_CP_LANE+:NUM_ANT]),
      .scan_enable       (scan_enable),
      .sts_framing       (sts_cp_framing),
      .sts_window_open   (sts_cp_window_open),
      .sts_queue_level   (sts_cp_queue_level),
      .sts_late_starts   (sts_cp_late_starts),
      .sts_dropped       (sts_cp_dropped),
      .sts_lost          (sts_cp_lost),
      .sts_windows       (sts_cp_windows),
      .sts_markers       (sts_cp_markers),
      .events            (events_cp),
      .gate_en           (gate_en_cp),
      .fe_valid          (fe_valid),
      .fe_ant            (fe_ant),
      .fe_index          (fe_index),
      .fe_data           (fe_data),
      .fe_running        (fe_running),
      .sync_start_valid  (sync_start_valid),
      .sync_start_index  (sync_start_index),
      .sync_step_valid   (sync_step_valid),
      .sync_step         (sync_step),
      .cp_framing        (cp_framing),
      .cp_frame_end      (cp_frame_end),
      .cp_frame_req      (cp_frame_req),
      .ctl_frame_ack     (ctl_frame_ack),
      .ctl_frame_ok      (ctl_frame_ok),
      .act_tmpl          (act_tmpl),
      .act_num_symbols   (act_num_symbols),
      .act_continue      (act_continue),
      .sched_rd_en       (sched_rd_en),
      .sched_rd_bank     (sched_rd_bank),
      .sched_rd_addr     (sched_rd_addr),
      .sched_rd_data     (sched_rd_data),
      .desc_capture_valid(desc_capture_valid),
      .desc_capture_bank (desc_capture_bank),
      .pm_ant_request    (pm_ant_request),
      .cp_ant_hold       (cp_ant_hold),
      .cp_sym_start      (cp_sym_start),
      .cp_fft_valid      (cp_fft_valid),
      .fft_cp_ready      (fft_cp_ready),
      .cp_fft_sof        (cp_fft_sof),
      .cp_fft_eof        (cp_fft_eof),
      .cp_fft_marker     (cp_fft_marker),
      .cp_fft_ant        (cp_fft_ant),
      .cp_fft_desc       (cp_fft_desc),
      .cp_fft_peak       (cp_fft_peak),
      .cp_fft_data       (cp_fft_data)
  );

  mrx_fft #(
      .FFT_LOG2_MAX(FFT_LOG2_MAX)
  ) u_fft (
      .clk            (clk),
      .rst_n          (core_leaf_n[LEAF_FFT]),
      .scan_enable    (scan_enable),
      .sts_frames     (sts_fft_frames),
      .sts_clips      (sts_fft_clips),
      .sts_markers    (sts_fft_markers),
      .sts_slots      (sts_fft_slots),
      .sts_waits      (sts_fft_waits),
      .events         (events_fft),
      .gate_en        (gate_en_fft),
      .cp_fft_valid   (cp_fft_valid),
      .fft_cp_ready   (fft_cp_ready),
      .cp_fft_sof     (cp_fft_sof),
      .cp_fft_eof     (cp_fft_eof),
      .cp_fft_marker  (cp_fft_marker),
      .cp_fft_ant     (cp_fft_ant),
      .cp_fft_desc    (cp_fft_desc),
      .cp_fft_peak    (cp_fft_peak),
      .cp_fft_data    (cp_fft_data),
      .fft_map_valid  (fft_map_valid),
      .map_fft_ready  (map_fft_ready),
      .fft_map_slot   (fft_map_slot),
      .fft_map_ant    (fft_map_ant),
      .fft_map_desc   (fft_map_desc),
      .fft_map_marker (fft_map_marker),
      .fft_map_exp    (fft_map_exp),
      .map_fft_done   (map_fft_done),
      .map_fft_left   (map_fft_left),
      .map_fft_rd_en  (map_fft_rd_en),
      .map_fft_rd_slot(map_fft_rd_slot),
      .map_fft_rd_addr(map_fft_rd_addr),
      .fft_map_rd_data(fft_map_rd_data)
  );

  mrx_map #(
      .NUM_ANT     (NUM_ANT),
      .NUM_LAYER   (NUM_LAYER),
      .FFT_LOG2_MAX(FFT_LOG2_MAX),
      .SLOT_W      (HIST_SLOT_W),
      .SLOT_LIMIT  (HIST_SLOT_LIMIT)
  ) u_map (
      .clk              (clk),
      .rst_n            (core_leaf_n[LEAF_MAP]),
      .scan_enable      (scan_enable),
      .sts_rebuf_wr_ptr (sts_map_rebuf_wr_ptr),
      .sts_slots_used   (sts_map_slots_used),
      .sts_next_slot    (sts_map_next_slot),
      .sts_pilots_used  (sts_map_pilots_used),
      .sts_frames       (sts_map_frames),
      .sts_drops        (sts_map_drops),
      .events           (events_map),
      .gate_en          (gate_en_map),
      .tbl_req_valid    (tbl_req_valid),
      .tbl_req_write    (tbl_req_write),
      .tbl_req_bank     (tbl_req_bank),
      .tbl_req_id       (tbl_req_id),
      .tbl_req_addr     (tbl_req_addr),
      .tbl_req_wdata    (tbl_req_wdata),
      .tbl_rsp_valid    (tbl_rsp_valid_map),
      .tbl_rsp_rdata    (tbl_rsp_rdata_map),
      .fft_map_valid    (fft_map_valid),
      .map_fft_ready    (map_fft_ready),
      .fft_map_slot     (fft_map_slot),
      .fft_map_ant      (fft_map_ant),
      .fft_map_desc     (fft_map_desc),
      .fft_map_marker   (fft_map_marker),
      .fft_map_exp      (fft_map_exp),
      .map_fft_done     (map_fft_done),
      .map_fft_left     (map_fft_left),
      .map_fft_rd_en    (map_fft_rd_en),
      .map_fft_rd_slot  (map_fft_rd_slot),
      .map_fft_rd_addr  (map_fft_rd_addr),
      .fft_map_rd_data  (fft_map_rd_data),
      .chk_bank         (chk_bank),
      .chk_cluster_size (chk_cluster_size),
      .map_chk_ok       (map_chk_ok),
      .eq_rebuf_rd_en   (eq_rebuf_rd_en),
      .eq_rebuf_rd_addr (eq_rebuf_rd_addr),
      .eq_rebuf_rd_ptr  (eq_rebuf_rd_ptr),
      .map_rebuf_rd_data(map_rebuf_rd_data),
      .map_ls_valid     (map_ls_valid),
      .map_ls_type      (map_ls_type),
      .map_ls_ant       (map_ls_ant),
      .map_ls_desc      (map_ls_desc),
      .map_ls_first     (map_ls_first),
      .map_ls_slot      (map_ls_slot),
      .map_ls_base      (map_ls_base),
      .map_ls_stride    (map_ls_stride),
      .map_ls_layer     (map_ls_layer),
      .map_ls_seq       (map_ls_seq),
      .map_ls_data      (map_ls_data),
      .ls_map_hist_free (ls_map_hist_free)
  );

  mrx_ls #(
      .NUM_ANT     (NUM_ANT),
      .NUM_LAYER   (NUM_LAYER),
      .FFT_LOG2_MAX(FFT_LOG2_MAX),
      .SLOT_W      (HIST_SLOT_W)
  ) u_ls (
      .clk                 (clk),
      .rst_n               (core_leaf_n[LEAF_LS]),
      .scan_enable         (scan_enable),
      .sts_pilots          (sts_ls_pilots),
      .sts_cpes            (sts_ls_cpes),
      .sts_waiting         (sts_ls_waiting),
      .events              (events_ls),
      .gate_en             (gate_en_ls),
      .map_ls_valid        (map_ls_valid),
      .map_ls_type         (map_ls_type),
      .map_ls_ant          (map_ls_ant),
      .map_ls_desc         (map_ls_desc),
      .map_ls_first        (map_ls_first),
      .map_ls_slot         (map_ls_slot),
      .map_ls_base         (map_ls_base),
      .map_ls_stride       (map_ls_stride),
      .map_ls_layer        (map_ls_layer),
      .map_ls_seq          (map_ls_seq),
      .map_ls_data         (map_ls_data),
      .ls_map_hist_free    (ls_map_hist_free),
      .ls_tfit_valid       (ls_tfit_valid),
      .ls_tfit_open        (ls_tfit_open),
      .ls_tfit_pilot       (ls_tfit_pilot),
      .ls_tfit_desc        (ls_tfit_desc),
      .ls_tfit_ant         (ls_tfit_ant),
      .ls_tfit_slot        (ls_tfit_slot),
      .tfit_hist_rd_en     (tfit_hist_rd_en),
      .tfit_hist_rd_ant    (tfit_hist_rd_ant),
      .tfit_hist_rd_slot   (tfit_hist_rd_slot),
      .tfit_hist_rd_cluster(tfit_hist_rd_cluster),
      .ls_hist_rd_data     (ls_hist_rd_data),
      .tfit_hist_free      (tfit_hist_free),
      .tfit_ls_valid       (tfit_ls_valid),
      .tfit_ls_ant         (tfit_ls_ant),
      .tfit_ls_fit         (tfit_ls_fit),
      .tfit_ls_raw         (tfit_ls_raw),
      .tfit_ls_last        (tfit_ls_last),
      .tfit_ls_empty       (tfit_ls_empty),
      .ls_eq_cpe_valid     (ls_eq_cpe_valid),
      .eq_ls_cpe_ready     (eq_ls_cpe_ready),
      .ls_eq_cpe_angle     (ls_eq_cpe_angle),
      .ls_eq_cpe_phasor    (ls_eq_cpe_phasor),
      .ls_ffit_valid       (ls_ffit_valid),
      .ls_ffit_type        (ls_ffit_type),
      .ls_ffit_ant         (ls_ffit_ant),
      .ls_ffit_first       (ls_ffit_first),
      .ls_ffit_layer       (ls_ffit_layer),
      .ls_ffit_desc        (ls_ffit_desc),
      .ls_ffit_raw         (ls_ffit_raw),
      .ffit_ls_cpe_valid   (ffit_ls_cpe_valid),
      .ffit_ls_cpe_x       (ffit_ls_cpe_x),
      .ffit_ls_cpe_y       (ffit_ls_cpe_y),
      .ls_hist_rd_ready    (ls_hist_rd_ready)
  );

  mrx_tfit #(
      .NUM_ANT     (NUM_ANT),
      .NUM_LAYER   (NUM_LAYER),
      .FFT_LOG2_MAX(FFT_LOG2_MAX),
      .SLOT_W      (HIST_SLOT_W)
  ) u_tfit (
      .clk                 (clk),
      .rst_n               (core_leaf_n[LEAF_TFIT]),
      .scan_enable         (scan_enable),
      .sts_fitted          (sts_tfit_fitted),
      .sts_slot_waits      (sts_tfit_slot_waits),
      .sts_queue_overflow  (sts_tfit_queue_overflow),
      .sts_queue_level     (sts_tfit_queue_level),
      .events              (events_tfit),
      .gate_en             (gate_en_tfit),
      .tbl_req_valid       (tbl_req_valid),
      .tbl_req_write       (tbl_req_write),
      .tbl_req_bank        (tbl_req_bank),
      .tbl_req_id          (tbl_req_id),
      .tbl_req_addr        (tbl_req_addr),
      .tbl_req_wdata       (tbl_req_wdata),
      .tbl_rsp_valid       (tbl_rsp_valid_tfit),
      .tbl_rsp_rdata       (tbl_rsp_rdata_tfit),
      .ls_tfit_valid       (ls_tfit_valid),
      .ls_tfit_open        (ls_tfit_open),
      .ls_tfit_pilot       (ls_tfit_pilot),
      .ls_tfit_desc        (ls_tfit_desc),
      .ls_tfit_ant         (ls_tfit_ant),
      .ls_tfit_slot        (ls_tfit_slot),
      .tfit_hist_rd_en     (tfit_hist_rd_en),
      .tfit_hist_rd_ant    (tfit_hist_rd_ant),
      .tfit_hist_rd_slot   (tfit_hist_rd_slot),
      .tfit_hist_rd_cluster(tfit_hist_rd_cluster),
      .ls_hist_rd_data     (ls_hist_rd_data),
      .tfit_hist_free      (tfit_hist_free),
      .tfit_ls_valid       (tfit_ls_valid),
      .tfit_ls_ant         (tfit_ls_ant),
      .tfit_ls_fit         (tfit_ls_fit),
      .tfit_ls_raw         (tfit_ls_raw),
      .tfit_ls_last        (tfit_ls_last),
      .tfit_ls_empty       (tfit_ls_empty),
      .tfit_snr_valid      (tfit_snr_valid),
      .tfit_snr_ant        (tfit_snr_ant),
      .tfit_snr_signal     (tfit_snr_signal),
      .tfit_snr_resid      (tfit_snr_resid),
      .tfit_ffit_valid     (tfit_ffit_valid),
      .ffit_tfit_ready     (ffit_tfit_ready),
      .tfit_ffit_desc      (tfit_ffit_desc),
      .tfit_ffit_info      (tfit_ffit_info),
      .tfit_ffit_done      (tfit_ffit_done),
      .tfit_ffit_final     (tfit_ffit_final),
      .tfit_ffit_progress  (tfit_ffit_progress),
      .ffit_tfit_rd_en     (ffit_tfit_rd_en),
      .ffit_tfit_rd_slot   (ffit_tfit_rd_slot),
      .ffit_tfit_rd_addr   (ffit_tfit_rd_addr),
      .tfit_ffit_rd_data   (tfit_ffit_rd_data),
      .ffit_tfit_crd_en    (ffit_tfit_crd_en),
      .ffit_tfit_crd_slot  (ffit_tfit_crd_slot),
      .ffit_tfit_crd_addr  (ffit_tfit_crd_addr),
      .tfit_ffit_crd_data  (tfit_ffit_crd_data),
      .ffit_tfit_free      (ffit_tfit_free),
      .ls_hist_rd_ready    (ls_hist_rd_ready)
  );

  mrx_ffit #(
      .NUM_ANT     (NUM_ANT),
      .NUM_LAYER   (NUM_LAYER),
      .FFT_LOG2_MAX(FFT_LOG2_MAX)
  ) u_ffit (
      .clk               (clk),
      .rst_n             (core_leaf_n[LEAF_FFIT]),
      .scan_enable       (scan_enable),
      .sts_symbols       (sts_ffit_symbols),
      .sts_erased        (sts_ffit_erased),
      .sts_ml_passes     (sts_ffit_ml_passes),
      .sts_ml_drops      (sts_ffit_ml_drops),
      .sts_ml_owned      (sts_ffit_ml_owned),
      .sts_ml_noise      (sts_ffit_ml_noise),
      .events            (events_ffit),
      .gate_en           (gate_en_ffit),
      .tbl_req_valid     (tbl_req_valid),
      .tbl_req_write     (tbl_req_write),
      .tbl_req_bank      (tbl_req_bank),
      .tbl_req_id        (tbl_req_id),
      .tbl_req_addr      (tbl_req_addr),
      .tbl_req_wdata     (tbl_req_wdata),
      .tbl_rsp_valid     (tbl_rsp_valid_ffit),
      .tbl_rsp_rdata     (tbl_rsp_rdata_ffit),
      .tfit_ffit_valid   (tfit_ffit_valid),
      .ffit_tfit_ready   (ffit_tfit_ready),
      .tfit_ffit_desc    (tfit_ffit_desc),
      .tfit_ffit_info    (tfit_ffit_info),
      .tfit_ffit_done    (tfit_ffit_done),
      .tfit_ffit_final   (tfit_ffit_final),
      .tfit_ffit_progress(tfit_ffit_progress),
      .ffit_tfit_rd_en   (ffit_tfit_rd_en),
      .ffit_tfit_rd_slot (ffit_tfit_rd_slot),
      .ffit_tfit_rd_addr (ffit_tfit_rd_addr),
      .tfit_ffit_rd_data (tfit_ffit_rd_data),
      .ffit_tfit_crd_en  (ffit_tfit_crd_en),
      .ffit_tfit_crd_slot(ffit_tfit_crd_slot),
      .ffit_tfit_crd_addr(ffit_tfit_crd_addr),
      .tfit_ffit_crd_data(tfit_ffit_crd_data),
      .ffit_tfit_free    (ffit_tfit_free),
      .ffit_eq_valid     (ffit_eq_valid),
      .eq_ffit_ready     (eq_ffit_ready),
      .ffit_eq_sos       (ffit_eq_sos),
      .ffit_eq_eos       (ffit_eq_eos),
      .ffit_eq_marker    (ffit_eq_marker),
      .ffit_eq_desc      (ffit_eq_desc),
      .ffit_eq_cluster   (ffit_eq_cluster),
      .ffit_eq_soc       (ffit_eq_soc),
      .ffit_eq_eoc       (ffit_eq_eoc),
      .ffit_eq_sc        (ffit_eq_sc),
      .ffit_eq_h         (ffit_eq_h),
      .ffit_eq_noise     (ffit_eq_noise),
      .ffit_eq_erase     (ffit_eq_erase),
      .ffit_dma_first    (ffit_dma_first),
      .ls_ffit_valid     (ls_ffit_valid),
      .ls_ffit_type      (ls_ffit_type),
      .ls_ffit_ant       (ls_ffit_ant),
      .ls_ffit_first     (ls_ffit_first),
      .ls_ffit_layer     (ls_ffit_layer),
      .ls_ffit_desc      (ls_ffit_desc),
      .ls_ffit_raw       (ls_ffit_raw),
      .ffit_ls_cpe_valid (ffit_ls_cpe_valid),
      .ffit_ls_cpe_x     (ffit_ls_cpe_x),
      .ffit_ls_cpe_y     (ffit_ls_cpe_y),
      .chk_bank          (chk_bank),
      .ffit_chk_ok       (ffit_chk_ok)
  );

  mrx_eq #(
      .NUM_ANT     (NUM_ANT),
      .NUM_LAYER   (NUM_LAYER),
      .FFT_LOG2_MAX(FFT_LOG2_MAX)
  ) u_eq (
      .clk                (clk),
      .rst_n              (core_leaf_n[LEAF_EQ]),
      .scan_enable        (scan_enable),
      .cfg_rank_log2      (cfg_eq_rank_log2),
      .cfg_rank_own       (cfg_eq_rank_own),
      .sts_res            (sts_eq_res),
      .events             (events_eq),
      .gate_en            (gate_en_eq),
      .ffit_eq_valid      (ffit_eq_valid),
      .eq_ffit_ready      (eq_ffit_ready),
      .ffit_eq_sos        (ffit_eq_sos),
      .ffit_eq_eos        (ffit_eq_eos),
      .ffit_eq_marker     (ffit_eq_marker),
      .ffit_eq_desc       (ffit_eq_desc),
      .ffit_eq_cluster    (ffit_eq_cluster),
      .ffit_eq_soc        (ffit_eq_soc),
      .ffit_eq_eoc        (ffit_eq_eoc),
      .ffit_eq_sc         (ffit_eq_sc),
      .ffit_eq_h          (ffit_eq_h),
      .ffit_eq_noise      (ffit_eq_noise),
      .ffit_eq_erase      (ffit_eq_erase),
      .ls_eq_cpe_valid    (ls_eq_cpe_valid),
      .eq_ls_cpe_ready    (eq_ls_cpe_ready),
      .ls_eq_cpe_angle    (ls_eq_cpe_angle),
      .ls_eq_cpe_phasor   (ls_eq_cpe_phasor),
      .eq_rebuf_rd_en     (eq_rebuf_rd_en),
      .eq_rebuf_rd_addr   (eq_rebuf_rd_addr),
      .eq_rebuf_rd_ptr    (eq_rebuf_rd_ptr),
      .map_rebuf_rd_data  (map_rebuf_rd_data),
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
      .eq_llr_symbol      (eq_llr_symbol),
      .eq_llr_sinr        (eq_llr_sinr),
      .eq_dma_sinr_pending(eq_dma_sinr_pending)
  );

  mrx_llr #(
      .NUM_LAYER(NUM_LAYER)
  ) u_llr (
      .clk              (clk),
      .rst_n            (core_leaf_n[LEAF_LLR]),
      .scan_enable      (scan_enable),
      .sts_beats        (sts_llr_beats),
      .sts_packets      (sts_llr_packets),
      .events           (events_llr),
      .gate_en          (gate_en_llr),
      .eq_llr_valid     (eq_llr_valid),
      .llr_eq_ready     (llr_eq_ready),
      .eq_llr_sos       (eq_llr_sos),
      .eq_llr_eos       (eq_llr_eos),
      .eq_llr_marker    (eq_llr_marker),
      .eq_llr_desc      (eq_llr_desc),
      .eq_llr_cluster   (eq_llr_cluster),
      .eq_llr_soc       (eq_llr_soc),
      .eq_llr_eoc       (eq_llr_eoc),
      .eq_llr_erase     (eq_llr_erase),
      .eq_llr_symbol    (eq_llr_symbol),
      .eq_llr_sinr      (eq_llr_sinr),
      .m_axis_llr_tdata (m_axis_llr_tdata),
      .m_axis_llr_tkeep (m_axis_llr_tkeep),
      .m_axis_llr_tlast (m_axis_llr_tlast),
      .m_axis_llr_tuser (m_axis_llr_tuser),
      .m_axis_llr_tvalid(llr_tvalid),
      .m_axis_llr_tready(m_axis_llr_tready),
      .retire_valid     (retire_valid),
      .retire_bank      (retire_bank)
  );

endmodule
