// ============================================================================
// mrx_tfit_stream.v : stream buffer and cluster words on single-port RAM
// ============================================================================

module mrx_tfit_stream #(
    parameter integer NUM_ANT      = 4,
    parameter integer FFT_LOG2_MAX = 12
) (
    input  wire                    clk,
    input  wire                    rst_n,
    // writes from the fit
    input  wire                    stream_wr_en,
    input  wire [             1:0] stream_wr_ant,
    input  wire [FFT_LOG2_MAX-1:0] stream_wr_addr,
    input  wire [            31:0] stream_wr_data,
    input  wire                    cluster_wr_en,
    input  wire [FFT_LOG2_MAX-3:0] cluster_wr_addr,
    input  wire [            40:0] cluster_wr_data,
    input  wire                    stream_close,
    input  wire                    symbol_complete,
    input  wire                    tail_slot,
    input  wire                    slot_reset,
    input  wire                    slot_reset_index,
    // reads from mrx_ffit
    input  wire                    ffit_tfit_rd_en,
    input  wire                    ffit_tfit_rd_slot,
    input  wire [FFT_LOG2_MAX-2:0] ffit_tfit_rd_addr,
    output wire [  32*NUM_ANT-1:0] tfit_ffit_rd_data,
    input  wire                    ffit_tfit_crd_en,
    input  wire                    ffit_tfit_crd_slot,
    input  wire [FFT_LOG2_MAX-4:0] ffit_tfit_crd_addr,
    output wire [            40:0] tfit_ffit_crd_data,
    // progress per slot
    output wire [            19:0] tfit_ffit_done,
    output wire [             1:0] tfit_ffit_final,
    output reg                     tfit_ffit_progress,
    output wire                    busy
);

  // Eight stream values per word, so the writes of a fit take an eighth of
  // the port at most
  localparam integer WORD_VALUES_W = 3;
  localparam integer WORD_ADDR_W = FFT_LOG2_MAX - WORD_VALUES_W;
  localparam integer WORD_W = 32 << WORD_VALUES_W;
  localparam integer CLUSTER_ADDR_W = FFT_LOG2_MAX - 2;
  localparam integer MARK_W = 6;
  localparam integer STREAM_ENTRY_W = 2 + WORD_ADDR_W + WORD_W;
  localparam integer CLUSTER_ENTRY_W = CLUSTER_ADDR_W + 41;
  localparam integer CLOSE_ENTRY_W = 1 + MARK_W;

  // --------------------------------------------------------------------------
  // Write combining
  // --------------------------------------------------------------------------
  // Values arrive in ascending address order within an antenna's pass. The
  // open word goes to the write queue when the next word starts, and is
  // written early only while a cluster or a symbol end waits for it.
  reg dirty_reg;
  reg open_reg;
  reg [1:0] open_ant_reg;
  reg [WORD_ADDR_W-1:0] open_word_reg;
  reg [WORD_W-1:0] open_data_reg;

  wire [WORD_ADDR_W-1:0] write_word = stream_wr_addr[FFT_LOG2_MAX-1:WORD_VALUES_W];
  wire [WORD_VALUES_W-1:0] write_position = stream_wr_addr[WORD_VALUES_W-1:0];
  wire write_same = open_reg & (open_ant_reg == stream_wr_ant) & (open_word_reg == write_word);

  reg [WORD_W-1:0] merged_data;
  integer value;
  always @(*) begin
    merged_data = write_same ? open_data_reg : {WORD_W{1'b0}};
    for (value = 0; value < (1 << WORD_VALUES_W); value = value + 1) begin
      if (write_position == value[WORD_VALUES_W-1:0]) merged_data[value*32+:32] = stream_wr_data;
    end
  end

  // --------------------------------------------------------------------------
  // Write queues
  // --------------------------------------------------------------------------
  // Reads of mrx_ffit always take the ports, and writes use the cycles
  // between them, so the read latency is fixed.
  wire stream_q_valid;
  wire stream_q_ready;
  wire [STREAM_ENTRY_W-1:0] stream_q_data;
  wire [2:0] stream_q_level;
  wire cluster_q_valid;
  wire close_q_valid;
  wire [1:0] final_wait;

  wire need_flush = close_q_valid | cluster_q_valid | (final_wait != 2'b00);
  wire stream_pop = stream_q_valid & !ffit_tfit_rd_en;
  wire direct_write = !stream_q_valid & !ffit_tfit_rd_en & dirty_reg & need_flush;
  wire stream_push = stream_wr_en & !write_same & dirty_reg & !direct_write;
  wire word_written = stream_pop | direct_write;
  wire dirty_next = stream_wr_en | (dirty_reg & !direct_write);

  always @(posedge clk) begin
    if (!rst_n) begin
      open_reg  <= 1'b0;
      dirty_reg <= 1'b0;
    end else begin
      open_reg  <= open_reg | stream_wr_en;
      dirty_reg <= dirty_next;
    end
  end

  always @(posedge clk) begin
    if (stream_wr_en) begin
      open_ant_reg  <= stream_wr_ant;
      open_word_reg <= write_word;
      open_data_reg <= merged_data;
    end
  end

  mrx_fifo #(
      .DATA_W (STREAM_ENTRY_W),
      .DEPTH  (4),
      .LEVEL_W(3)
  ) u_stream_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(stream_push),
      .s_ready(stream_q_ready),
      .s_data ({open_ant_reg, open_word_reg, open_data_reg}),
      .m_valid(stream_q_valid),
      .m_ready(stream_pop),
      .m_data (stream_q_data),
      .level  (stream_q_level)
  );

  // Every value written so far is in one of the next outstanding words, so
  // a cluster or symbol end counts as written once that many words have gone
  reg [MARK_W-1:0] written_reg;
  wire [MARK_W-1:0] written_next = written_reg + {{(MARK_W - 1) {1'b0}}, word_written};
  wire [2:0] queue_level_next = stream_q_level + {2'd0, stream_push} - {2'd0, stream_pop};
  wire [MARK_W-1:0] outstanding_mark = written_next + {{(MARK_W - 3) {1'b0}}, queue_level_next} +
      {{(MARK_W - 1) {1'b0}}, dirty_next};

  always @(posedge clk) begin
    if (!rst_n) written_reg <= {MARK_W{1'b0}};
    else written_reg <= written_next;
  end

  // Cluster counts
  // A cluster counts once the stream values of its last antenna, and every
  // value before them, have reached the banks. Its cluster word follows from
  // the noise stages and is written within the lag that mrx_ffit allows.
  wire                     close_q_ready;
  wire [CLOSE_ENTRY_W-1:0] close_q_data;
  wire [              4:0] close_q_level;
  wire                     close_q_slot = close_q_data[MARK_W];
  wire [       MARK_W-1:0] close_q_mark = close_q_data[MARK_W-1:0];
  wire [       MARK_W-1:0] close_q_behind = written_next - close_q_mark;
  wire                     close_pop = close_q_valid & !close_q_behind[MARK_W-1];

  mrx_fifo #(
      .DATA_W (CLOSE_ENTRY_W),
      .DEPTH  (16),
      .LEVEL_W(5)
  ) u_close_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(stream_close),
      .s_ready(close_q_ready),
      .s_data ({stream_wr_addr[FFT_LOG2_MAX-1], outstanding_mark}),
      .m_valid(close_q_valid),
      .m_ready(close_pop),
      .m_data (close_q_data),
      .level  (close_q_level)
  );

  // Cluster words
  // A word goes to its RAM at once when the port is free and no older word
  // waits, and otherwise through the queue. A read of a word that is offered
  // in the same cycle or still queued is answered from there, so a word is
  // readable from the cycle of its cluster_wr_en whatever the reads.
  localparam integer WORD_QUEUE = 8;

  reg [CLUSTER_ENTRY_W-1:0] word_q_reg[0:WORD_QUEUE-1];
  reg [WORD_QUEUE-1:0] word_q_valid_reg;
  reg [2:0] word_q_head_reg;
  reg [2:0] word_q_tail_reg;
  wire cluster_q_ready = !word_q_valid_reg[word_q_tail_reg];
  wire [CLUSTER_ENTRY_W-1:0] cluster_q_data = word_q_reg[word_q_head_reg];
  wire [CLUSTER_ADDR_W-1:0] cluster_q_addr = cluster_q_data[41+:CLUSTER_ADDR_W];
  wire [40:0] cluster_q_word = cluster_q_data[40:0];
  wire cluster_pop = cluster_q_valid & !ffit_tfit_crd_en;
  wire cluster_direct = cluster_wr_en & !cluster_q_valid & !ffit_tfit_crd_en;
  wire cluster_push = cluster_wr_en & !cluster_direct;

  assign cluster_q_valid = word_q_valid_reg[word_q_head_reg];
  integer entry;

  always @(posedge clk) begin
    if (!rst_n) begin
      word_q_valid_reg <= {WORD_QUEUE{1'b0}};
      word_q_head_reg  <= 3'd0;
      word_q_tail_reg  <= 3'd0;
    end else begin
      if (cluster_pop) begin
        word_q_valid_reg[word_q_head_reg] <= 1'b0;
        word_q_head_reg <= word_q_head_reg + 3'd1;
      end
      if (cluster_push) begin
        word_q_valid_reg[word_q_tail_reg] <= 1'b1;
        word_q_tail_reg <= word_q_tail_reg + 3'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (cluster_push) word_q_reg[word_q_tail_reg] <= {cluster_wr_addr, cluster_wr_data};
  end

  // Forwarding, lined up with the read data of the RAM
  wire [CLUSTER_ADDR_W-1:0] read_cluster = {ffit_tfit_crd_slot, ffit_tfit_crd_addr};
  reg                       forward_hit;
  reg  [              40:0] forward_word;
  reg  [               2:0] forward_hit_reg;
  reg  [              40:0] forward_word_reg                                        [0:2];
  wire [              40:0] cluster_rdata;

  always @(*) begin
    forward_hit  = cluster_wr_en && (cluster_wr_addr == read_cluster);
    forward_word = forward_hit ? cluster_wr_data : 41'd0;
    for (entry = 0; entry < WORD_QUEUE; entry = entry + 1) begin
      if (word_q_valid_reg[entry] && (word_q_reg[entry][41+:CLUSTER_ADDR_W] == read_cluster)) begin
        forward_hit  = 1'b1;
        forward_word = forward_word | word_q_reg[entry][40:0];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) forward_hit_reg <= 3'b000;
    else forward_hit_reg <= {forward_hit_reg[1:0], ffit_tfit_crd_en & forward_hit};
    if (ffit_tfit_crd_en) forward_word_reg[0] <= forward_word;
    forward_word_reg[1] <= forward_word_reg[0];
    forward_word_reg[2] <= forward_word_reg[1];
  end

  assign tfit_ffit_crd_data = forward_hit_reg[2] ? forward_word_reg[2] : cluster_rdata;

  // --------------------------------------------------------------------------
  // Stream banks, one per antenna
  // --------------------------------------------------------------------------
  wire [1:0] write_ant = stream_pop ? stream_q_data[STREAM_ENTRY_W-1-:2] : open_ant_reg;
  wire [WORD_ADDR_W-1:0] write_address = stream_pop ? stream_q_data[WORD_W+:WORD_ADDR_W] :
      open_word_reg;
  wire [WORD_W-1:0] write_data = stream_pop ? stream_q_data[WORD_W-1:0] : open_data_reg;
  wire [WORD_ADDR_W-1:0] read_word = {
    ffit_tfit_rd_slot, ffit_tfit_rd_addr[FFT_LOG2_MAX-2:WORD_VALUES_W]
  };
  reg [WORD_VALUES_W-1:0] read_position_reg[0:2];

  always @(posedge clk) begin
    read_position_reg[0] <= ffit_tfit_rd_addr[WORD_VALUES_W-1:0];
    read_position_reg[1] <= read_position_reg[0];
    read_position_reg[2] <= read_position_reg[1];
  end

  genvar ant;
  generate
    for (ant = 0; ant < NUM_ANT; ant = ant + 1) begin : g_bank
      wire              bank_write = word_written & (write_ant == ant);
      wire [WORD_W-1:0] bank_rdata;

      mrx_ram_sp #(
          .DATA_W(WORD_W),
          .DEPTH (1 << WORD_ADDR_W),
          .ADDR_W(WORD_ADDR_W)
      ) u_ram (
          .clk   (clk),
          .enable(ffit_tfit_rd_en | bank_write),
          .write (!ffit_tfit_rd_en),
          .addr  (ffit_tfit_rd_en ? read_word : write_address),
          .wdata (write_data),
          .rdata (bank_rdata)
      );

      assign tfit_ffit_rd_data[ant*32+:32] = bank_rdata[read_position_reg[2]*32+:32];
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Cluster words
  // --------------------------------------------------------------------------
  mrx_ram_sp #(
      .DATA_W(41),
      .DEPTH (1 << CLUSTER_ADDR_W),
      .ADDR_W(CLUSTER_ADDR_W)
  ) u_cluster_ram (
      .clk(clk),
      .enable(ffit_tfit_crd_en | cluster_pop | cluster_direct),
      .write(!ffit_tfit_crd_en),
      .addr  (ffit_tfit_crd_en ? {ffit_tfit_crd_slot, ffit_tfit_crd_addr} :
              cluster_pop ? cluster_q_addr : cluster_wr_addr),
      .wdata(cluster_pop ? cluster_q_word : cluster_wr_data),
      .rdata(cluster_rdata)
  );

  // --------------------------------------------------------------------------
  // Progress per slot
  // --------------------------------------------------------------------------
  // A symbol's final flag waits until every value and cluster word written
  // before its end has reached the RAM
  reg [9:0] done_reg[0:1];
  reg [1:0] final_reg;
  reg [1:0] final_wait_reg;
  reg [MARK_W-1:0] final_words_reg[0:1];
  reg [MARK_W-1:0] final_cluster_reg[0:1];
  reg [MARK_W-1:0] cluster_pushed_reg;
  reg [MARK_W-1:0] cluster_popped_reg;

  wire [MARK_W-1:0] cluster_pushed_next = cluster_pushed_reg +
      {{(MARK_W - 1) {1'b0}}, cluster_wr_en};
  wire [MARK_W-1:0] cluster_popped_next = cluster_popped_reg +
      {{(MARK_W - 1) {1'b0}}, cluster_pop | cluster_direct};
  wire progress_slot = close_q_slot;
  wire progress_now = close_pop;
  wire [MARK_W-1:0] words_behind_0 = written_next - final_words_reg[0];
  wire [MARK_W-1:0] words_behind_1 = written_next - final_words_reg[1];
  wire [MARK_W-1:0] cluster_behind_0 = cluster_popped_next - final_cluster_reg[0];
  wire [MARK_W-1:0] cluster_behind_1 = cluster_popped_next - final_cluster_reg[1];
  wire [1:0] final_reached = {
    !words_behind_1[MARK_W-1] & !cluster_behind_1[MARK_W-1],
    !words_behind_0[MARK_W-1] & !cluster_behind_0[MARK_W-1]
  };

  assign final_wait = final_wait_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      cluster_pushed_reg <= {MARK_W{1'b0}};
      cluster_popped_reg <= {MARK_W{1'b0}};
    end else begin
      cluster_pushed_reg <= cluster_pushed_next;
      cluster_popped_reg <= cluster_popped_next;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      done_reg[0]    <= 10'd0;
      done_reg[1]    <= 10'd0;
      final_reg      <= 2'b00;
      final_wait_reg <= 2'b00;
    end else begin
      if (slot_reset) begin
        done_reg[slot_reset_index]       <= 10'd0;
        final_reg[slot_reset_index]      <= 1'b0;
        final_wait_reg[slot_reset_index] <= 1'b0;
      end
      if (progress_now) done_reg[progress_slot] <= done_reg[progress_slot] + 10'd1;
      if (final_wait_reg[0] & final_reached[0]) begin
        final_reg[0]      <= 1'b1;
        final_wait_reg[0] <= 1'b0;
      end
      if (final_wait_reg[1] & final_reached[1]) begin
        final_reg[1]      <= 1'b1;
        final_wait_reg[1] <= 1'b0;
      end
      if (symbol_complete) final_wait_reg[tail_slot] <= 1'b1;
    end
  end

  // Strobe with every count step and final flag, so the reader's gate can
  // wake on a registered signal
  always @(posedge clk) begin
    if (!rst_n) tfit_ffit_progress <= 1'b0;
    else tfit_ffit_progress <= progress_now | ((final_wait_reg & final_reached) != 2'b00);
  end

  always @(posedge clk) begin
    if (symbol_complete) begin
      final_words_reg[tail_slot]   <= outstanding_mark;
      final_cluster_reg[tail_slot] <= cluster_pushed_next;
    end
  end

  assign tfit_ffit_done = {done_reg[1], done_reg[0]};
  assign tfit_ffit_final = final_reg;
  assign busy = stream_q_valid | close_q_valid | cluster_q_valid | (final_wait_reg != 2'b00);

  /* verilator lint_off UNUSEDSIGNAL */
  // Observed by the bound checker only
  wire unused_queue = ^{stream_q_ready, stream_q_level, close_q_ready, close_q_level, cluster_q_ready};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
