// ============================================================================
// mrx_ctl_bridge.v : APB4 to core four-phase clock-crossing bridge
// ============================================================================

`include "mrx_defs.vh"

module mrx_ctl_bridge (
    // APB side
    input  wire                    pclk,
    input  wire                    presetn,
    input  wire                    presetn_quiet_n,
    input  wire [`MRX_PADDR_W-1:0] s_apb_paddr,
    input  wire                    s_apb_psel,
    input  wire                    s_apb_penable,
    input  wire                    s_apb_pwrite,
    input  wire [            31:0] s_apb_pwdata,
    input  wire [             3:0] s_apb_pstrb,
    output wire [            31:0] s_apb_prdata,
    output wire                    s_apb_pready,
    output wire                    s_apb_pslverr,

    // Core side
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    rst_quiet_n,
    output wire                    core_req_valid,
    output wire [`MRX_PADDR_W-1:0] core_req_addr,
    output wire                    core_req_write,
    output wire [            31:0] core_req_wdata,
    output wire                    core_req_strb_ok,
    input  wire                    core_rsp_valid,
    input  wire [            31:0] core_rsp_rdata,
    input  wire                    core_rsp_error,
    output wire                    core_apb_error
);

  // --------------------------------------------------------------------------
  // APB side
  // --------------------------------------------------------------------------
  localparam [1:0] APB_IDLE = 2'd0;
  localparam [1:0] APB_REQ = 2'd1;
  localparam [3:0] RESET_WAIT = 4'd15;

  reg  [             1:0] apb_state_reg;
  reg                     req_reg;
  reg  [`MRX_PADDR_W-1:0] req_addr_reg;
  reg                     req_write_reg;
  reg  [            31:0] req_wdata_reg;
  reg                     req_strb_ok_reg;
  reg                     pready_reg;
  reg                     pslverr_reg;
  reg  [            31:0] prdata_reg;
  reg                     apb_reset_reg;
  reg                     core_echo_reg;
  reg  [             3:0] reset_wait_reg;

  wire                    ack_pclk;
  wire                    core_reset_pclk;
  wire                    echo_pclk;

  wire                    req_core;
  wire                    apb_reset_core;
  wire                    core_echo_core;

  reg                     core_reset_reg;
  reg                     reset_pending_reg;
  reg                     armed_reg;
  reg                     busy_reg;
  reg                     discard_reg;
  reg                     ack_reg;
  reg                     apb_error_reg;
  reg  [`MRX_PADDR_W-1:0] core_addr_reg;
  reg                     core_write_reg;
  reg  [            31:0] core_wdata_reg;
  reg                     core_strb_ok_reg;
  reg  [            31:0] core_rsp_rdata_reg;
  reg                     core_rsp_error_reg;

  wire                    access_phase = s_apb_psel & s_apb_penable & ~pready_reg;
  wire                    core_ready_pclk = ~core_reset_pclk & ~core_echo_reg;
  wire                    can_raise = ~apb_reset_reg & ~echo_pclk & ~ack_pclk & core_ready_pclk;

  // Acknowledge synchronizer resets high, so only a real low releases a request
  mrx_sync2 #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_sync_ack (
      .clk     (pclk),
      .rst_n   (presetn),
      .data_in (ack_reg),
      .data_out(ack_pclk)
  );

  mrx_sync2 #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_sync_core_reset (
      .clk     (pclk),
      .rst_n   (presetn),
      .data_in (core_reset_reg),
      .data_out(core_reset_pclk)
  );

  mrx_sync2 #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_sync_echo (
      .clk     (pclk),
      .rst_n   (presetn),
      .data_in (apb_reset_core),
      .data_out(echo_pclk)
  );

  // APB reset indication, held until the core has echoed it
  always @(posedge pclk) begin
    if (!presetn) begin
      apb_reset_reg <= 1'b1;
    end else if (echo_pclk) begin
      apb_reset_reg <= 1'b0;
    end
  end

  // Core reset echo, raised only once no request is left high
  always @(posedge pclk) begin
    if (!presetn) begin
      core_echo_reg <= 1'b0;
    end else if (!core_reset_pclk) begin
      core_echo_reg <= 1'b0;
    end else if (!req_reg) begin
      core_echo_reg <= 1'b1;
    end
  end

  // Transfer state
  always @(posedge pclk) begin
    if (!presetn) begin
      apb_state_reg  <= APB_IDLE;
      req_reg        <= 1'b0;
      pready_reg     <= 1'b0;
      pslverr_reg    <= 1'b0;
      reset_wait_reg <= 4'd0;
    end else begin
      pready_reg     <= 1'b0;
      pslverr_reg    <= 1'b0;
      reset_wait_reg <= 4'd0;

      case (apb_state_reg)
        // A transfer waits while the core is in reset, including one whose
        // request was withdrawn, because the indication trails the end of a
        // short reset. It ends with PSLVERR if the reset lasts.
        APB_IDLE: begin
          if (access_phase) begin
            if (core_reset_pclk) begin
              reset_wait_reg <= reset_wait_reg + 4'd1;
              if (reset_wait_reg == RESET_WAIT) begin
                pready_reg  <= 1'b1;
                pslverr_reg <= 1'b1;
              end
            end else if (can_raise) begin
              req_reg       <= 1'b1;
              apb_state_reg <= APB_REQ;
            end
          end
        end

        APB_REQ: begin
          if (ack_pclk) begin
            req_reg       <= 1'b0;
            pready_reg    <= 1'b1;
            pslverr_reg   <= core_rsp_error_reg;
            apb_state_reg <= APB_IDLE;
          end else if (core_reset_pclk) begin
            // Withdrawn and issued again after the exchange. The core
            // accepts nothing while a reset is pending, and the reset clears
            // whatever it performed before.
            req_reg       <= 1'b0;
            apb_state_reg <= APB_IDLE;
          end
        end

        default: begin
          req_reg       <= 1'b0;
          apb_state_reg <= APB_IDLE;
        end
      endcase
    end
  end

  // Request payload, stable while the request is high
  always @(posedge pclk) begin
    if (apb_state_reg == APB_IDLE && access_phase) begin
      req_addr_reg    <= s_apb_paddr;
      req_write_reg   <= s_apb_pwrite;
      req_wdata_reg   <= s_apb_pwdata;
      req_strb_ok_reg <= ~s_apb_pwrite | (s_apb_pstrb == 4'hF);
    end
  end

  always @(posedge pclk) begin
    if (apb_state_reg == APB_REQ && ack_pclk) prdata_reg <= core_rsp_rdata_reg;
  end

  // The quiet reset ends a response in the cycle presetn falls
  assign s_apb_pready  = pready_reg & presetn_quiet_n;
  assign s_apb_pslverr = pslverr_reg & presetn_quiet_n;
  assign s_apb_prdata  = prdata_reg;

  // --------------------------------------------------------------------------
  // Core side
  // --------------------------------------------------------------------------
  wire core_in_reset = ~rst_n | ~rst_quiet_n;
  wire reset_handed = core_reset_reg & core_echo_core & ~req_core & ~core_in_reset;
  wire accept = req_core & armed_reg & ~reset_pending_reg & ~apb_reset_core & ~busy_reg;
  wire respond = core_rsp_valid & ~discard_reg & ~apb_reset_core;

  // Request synchronizer resets high, so a request already pending at the
  // end of a core reset is never taken for a new one
  mrx_sync2 #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_sync_req (
      .clk     (clk),
      .rst_n   (rst_n),
      .data_in (req_reg),
      .data_out(req_core)
  );

  mrx_sync2 #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_sync_apb_reset (
      .clk     (clk),
      .rst_n   (rst_n),
      .data_in (apb_reset_reg),
      .data_out(apb_reset_core)
  );

  // The echo synchronizer is kept out of the core reset. A reset value would
  // show an echo that the APB side has not lowered yet, or hide a real one.
  // It follows core_echo_reg, which presetn clears.
  mrx_sync2 #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_sync_core_echo (
      .clk     (clk),
      .rst_n   (1'b1),
      .data_in (core_echo_reg),
      .data_out(core_echo_core)
  );

  // Core reset indication, a four-phase exchange with the APB side. A reset
  // is recorded as pending from the quiet reset, so that it does not wait for
  // the tree. The indication rises once a reset is pending and the echo of
  // the last exchange is seen low, and it clears once the tree has released
  // and the APB side has echoed it with its request low. Both synchronizers
  // sample on the same clk edge, so the request seen beside the echo is the
  // one after the APB side's drop.
  always @(posedge clk) begin
    if (core_in_reset) begin
      reset_pending_reg <= 1'b1;
    end else if (reset_handed) begin
      reset_pending_reg <= 1'b0;
    end
  end

  // An echo still high from the last exchange would end a new one at once
  always @(posedge clk) begin
    if (reset_handed) begin
      core_reset_reg <= 1'b0;
    end else if ((core_in_reset || reset_pending_reg) && !core_echo_core) begin
      core_reset_reg <= 1'b1;
    end
  end

  // Handshake
  always @(posedge clk) begin
    if (!rst_n) begin
      armed_reg     <= 1'b0;
      busy_reg      <= 1'b0;
      discard_reg   <= 1'b0;
      ack_reg       <= 1'b0;
      apb_error_reg <= 1'b0;
    end else begin
      apb_error_reg <= respond & core_rsp_error;

      if (accept) armed_reg <= 1'b0;
      else if (!req_core && !reset_pending_reg) armed_reg <= 1'b1;

      if (accept) busy_reg <= 1'b1;
      else if (core_rsp_valid) busy_reg <= 1'b0;

      if (accept) discard_reg <= 1'b0;
      else if (busy_reg && apb_reset_core) discard_reg <= 1'b1;

      if (!req_core || apb_reset_core || !rst_quiet_n || reset_pending_reg) ack_reg <= 1'b0;
      else if (respond) ack_reg <= 1'b1;
    end
  end

  // Payload capture
  always @(posedge clk) begin
    if (accept) begin
      core_addr_reg    <= req_addr_reg;
      core_write_reg   <= req_write_reg;
      core_wdata_reg   <= req_wdata_reg;
      core_strb_ok_reg <= req_strb_ok_reg;
    end
  end

  // Response data is not reset. The APB side samples it only after seeing the
  // acknowledge, which can still arrive after a core reset has started.
  always @(posedge clk) begin
    if (respond) begin
      core_rsp_rdata_reg <= core_rsp_rdata;
      core_rsp_error_reg <= core_rsp_error;
    end
  end

  assign core_req_valid   = accept;
  assign core_req_addr    = core_addr_reg;
  assign core_req_write   = core_write_reg;
  assign core_req_wdata   = core_wdata_reg;
  assign core_req_strb_ok = core_strb_ok_reg;
  assign core_apb_error   = apb_error_reg;

endmodule
