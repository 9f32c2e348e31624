// ============================================================================
// mrx_ctl_gls_tb.v : reset check of the mrx_ctl gate netlist
// ============================================================================

`timescale 1ns / 1ps
`include "mrx_defs.vh"

module mrx_ctl_gls_tb #(
    parameter integer NUM_ANT = 4
);

  localparam integer WORD_BITS = 16 * 32;
  localparam integer CONTROL_W = 64 + 3 * NUM_ANT;
  localparam integer RESET_CYCLES = 16;
  localparam integer CHECK_CYCLES = 64;

  // ==========================================================================
  // Clocks and resets
  // ==========================================================================
  reg clk = 1'b0;
  reg pclk = 1'b0;
  reg rst_n = 1'b0;
  reg presetn = 1'b0;

  always #1.0 clk = ~clk;
  always #5.0 pclk = ~pclk;

  // ==========================================================================
  // Stimulus, held idle
  // ==========================================================================
  wire [`MRX_PADDR_W-1:0] s_apb_paddr = {`MRX_PADDR_W{1'b0}};
  wire [31:0] s_apb_pwdata = 32'd0;
  wire [3:0] s_apb_pstrb = 4'd0;
  wire [2:0] s_apb_pprot = 3'd0;
  wire [31:0] tbl_rsp_rdata = 32'd0;
  wire [WORD_BITS-1:0] sts_word = {WORD_BITS{1'b0}};
  wire [`MRX_NUM_EVENTS-1:0] unit_events = {`MRX_NUM_EVENTS{1'b0}};
  wire [`MRX_NUM_GATES-1:0] gate_en = {`MRX_NUM_GATES{1'b0}};

  // ==========================================================================
  // Outputs
  // ==========================================================================
  wire [31:0] s_apb_prdata;
  wire s_apb_pready;
  wire s_apb_pslverr;
  wire irq;
  wire [7:0] rf_gain;
  wire [NUM_ANT-1:0] rf_ant_en;
  wire [NUM_ANT-1:0] pm_ant_request;
  wire [NUM_ANT-1:0] pm_ant_active;
  wire frame_enable;
  wire tbl_req_valid;
  wire tbl_req_write;
  wire tbl_req_bank;
  wire [`MRX_TBL_ID_W-1:0] tbl_req_id;
  wire [`MRX_TBL_ADDR_W-1:0] tbl_req_addr;
  wire [31:0] tbl_req_wdata;
  wire [WORD_BITS-1:0] cfg_fe;
  wire [WORD_BITS-1:0] cfg_sync;
  wire [WORD_BITS-1:0] cfg_cp;
  wire [WORD_BITS-1:0] cfg_fft;
  wire [WORD_BITS-1:0] cfg_map;
  wire [WORD_BITS-1:0] cfg_ls;
  wire [WORD_BITS-1:0] cfg_tfit;
  wire [WORD_BITS-1:0] cfg_ffit;
  wire [WORD_BITS-1:0] cfg_eq;
  wire [WORD_BITS-1:0] cfg_llr;
  wire ctl_frame_ack;
  wire ctl_frame_ok;
  wire [`MRX_DESC_W-1:0] act_tmpl;
  wire [8:0] act_num_symbols;
  wire act_continue;
  wire [15:0] sched_rd_data;
  wire [3:0] srch_fft_log2;
  wire [1:0] srch_guard;
  wire srch_bank;
  wire [15:0] srch_frame_offset;
  wire [8:0] srch_seq_len;
  wire chk_bank;
  wire [5:0] chk_cluster_size;

  mrx_ctl dut (
      .pclk              (pclk),
      .presetn           (presetn),
      .s_apb_paddr       (s_apb_paddr),
      .s_apb_psel        (1'b0),
      .s_apb_penable     (1'b0),
      .s_apb_pwrite      (1'b0),
      .s_apb_pwdata      (s_apb_pwdata),
      .s_apb_pstrb       (s_apb_pstrb),
      .s_apb_pprot       (s_apb_pprot),
      .s_apb_prdata      (s_apb_prdata),
      .s_apb_pready      (s_apb_pready),
      .s_apb_pslverr     (s_apb_pslverr),
      .clk               (clk),
      .rst_n             (rst_n),
      .irq               (irq),
      .rf_gain           (rf_gain),
      .rf_ant_en         (rf_ant_en),
      .pm_ant_request    (pm_ant_request),
      .pm_ant_active     (pm_ant_active),
      .cp_ant_hold       ({NUM_ANT{1'b0}}),
      .cp_sym_start      (1'b0),
      .frame_enable      (frame_enable),
      .tfit_snr_valid    (1'b0),
      .tfit_snr_ant      (2'd0),
      .tfit_snr_signal   (32'd0),
      .tfit_snr_resid    (32'd0),
      .tbl_req_valid     (tbl_req_valid),
      .tbl_req_write     (tbl_req_write),
      .tbl_req_bank      (tbl_req_bank),
      .tbl_req_id        (tbl_req_id),
      .tbl_req_addr      (tbl_req_addr),
      .tbl_req_wdata     (tbl_req_wdata),
      .tbl_rsp_valid     (1'b0),
      .tbl_rsp_rdata     (tbl_rsp_rdata),
      .cfg_fe            (cfg_fe),
      .cfg_sync          (cfg_sync),
      .cfg_cp            (cfg_cp),
      .cfg_fft           (cfg_fft),
      .cfg_map           (cfg_map),
      .cfg_ls            (cfg_ls),
      .cfg_tfit          (cfg_tfit),
      .cfg_ffit          (cfg_ffit),
      .cfg_eq            (cfg_eq),
      .cfg_llr           (cfg_llr),
      .sts_fe            (sts_word),
      .sts_sync          (sts_word),
      .sts_cp            (sts_word),
      .sts_fft           (sts_word),
      .sts_map           (sts_word),
      .sts_ls            (sts_word),
      .sts_tfit          (sts_word),
      .sts_ffit          (sts_word),
      .sts_eq            (sts_word),
      .sts_llr           (sts_word),
      .unit_events       (unit_events),
      .gate_en           (gate_en),
      .cp_frame_req      (1'b0),
      .ctl_frame_ack     (ctl_frame_ack),
      .ctl_frame_ok      (ctl_frame_ok),
      .act_tmpl          (act_tmpl),
      .act_num_symbols   (act_num_symbols),
      .act_continue      (act_continue),
      .sched_rd_en       (1'b0),
      .sched_rd_bank     (1'b0),
      .sched_rd_addr     (8'd0),
      .sched_rd_data     (sched_rd_data),
      .desc_capture_valid(1'b0),
      .desc_capture_bank (1'b0),
      .retire_valid      (1'b0),
      .retire_bank       (1'b0),
      .srch_fft_log2     (srch_fft_log2),
      .srch_guard        (srch_guard),
      .srch_bank         (srch_bank),
      .srch_frame_offset (srch_frame_offset),
      .srch_seq_len      (srch_seq_len),
      .chk_bank          (chk_bank),
      .chk_cluster_size  (chk_cluster_size),
      .map_chk_ok        (1'b0)
  );

  // ==========================================================================
  // Control outputs that must be known once reset ends
  // ==========================================================================
  wire [WORD_BITS*10-1:0] cfg_all = {
    cfg_fe, cfg_sync, cfg_cp, cfg_fft, cfg_map, cfg_ls, cfg_tfit, cfg_ffit, cfg_eq, cfg_llr
  };

  wire [CONTROL_W-1:0] control = {
    s_apb_pready,
    s_apb_pslverr,
    irq,
    rf_gain,
    rf_ant_en,
    pm_ant_request,
    pm_ant_active,
    frame_enable,
    tbl_req_valid,
    ctl_frame_ack,
    ctl_frame_ok,
    act_continue,
    act_num_symbols,
    srch_fft_log2,
    srch_guard,
    srch_bank,
    srch_frame_offset,
    srch_seq_len,
    chk_bank,
    chk_cluster_size
  };

  integer cycle;
  integer errors = 0;

  initial begin
    repeat (RESET_CYCLES) @(posedge pclk);
    @(negedge clk) rst_n = 1'b1;
    @(negedge pclk) presetn = 1'b1;

    for (cycle = 0; cycle < CHECK_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      if (^control === 1'bx) begin
        errors = errors + 1;
        $display("gls: unknown control output %b at cycle %0d", control, cycle);
      end
      if (^cfg_all === 1'bx || ^act_tmpl === 1'bx) begin
        errors = errors + 1;
        $display("gls: unknown configuration or descriptor bit at cycle %0d", cycle);
      end
    end

    if (errors == 0) $display("gls: PASS, every control output known after reset");
    else $display("gls: FAIL, %0d checks saw unknown outputs", errors);
    $finish;
  end

endmodule
