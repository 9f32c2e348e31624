// ============================================================================
// mrx_ls_hist_checker.sv : bound assertions of the pilot history
// ============================================================================

module mrx_ls_hist_checker #(
    parameter integer SLOT_W  = 9,
    parameter integer TABLE_W = 7,
    parameter integer TAG_W   = 13,
    parameter integer LEVEL_W = 3,
    parameter integer AGE_W   = 4
) (
    input logic               clk,
    input logic               free_clk,
    input logic               rst_n,
    input logic               wr_valid,
    input logic               wr_close,
    input logic               meta_write,
    input logic [ SLOT_W-1:0] meta_slot,
    input logic               rd_en,
    input logic [ SLOT_W-1:0] rd_slot,
    input logic               rd_ready,
    input logic               combine_active,
    input logic [  TAG_W-1:0] combine_tag,
    input logic [  TAG_W-1:0] write_tag,
    input logic [        1:0] read_need,
    input logic [        1:0] bank_write,
    input logic [        1:0] forward_hit,
    input logic [LEVEL_W-1:0] level_even,
    input logic [LEVEL_W-1:0] level_odd,
    input logic [  AGE_W-1:0] age_even,
    input logic [  AGE_W-1:0] age_odd,
    input logic [  AGE_W-1:0] age_limit,
    input logic               merge_valid,
    input logic [       63:0] merge_select,
    input logic [      127:0] merge_forward
);

  // A read finds the table entry of its own slot, not of a later slot with
  // the same low bits
  logic [SLOT_W-1:0] entry_slot[2**TABLE_W];
  logic [2**TABLE_W-1:0] entry_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) entry_valid <= '0;
    else if (meta_write) begin
      entry_valid[meta_slot[TABLE_W-1:0]] <= 1'b1;
      entry_slot[meta_slot[TABLE_W-1:0]]  <= meta_slot;
    end
  end

  a_slot_entry_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_en && entry_valid[rd_slot[TABLE_W-1:0]] |-> entry_slot[rd_slot[TABLE_W-1:0]] == rd_slot);

  // Write side
  a_pilot_or_close :
  assert property (@(posedge clk) disable iff (!rst_n) !(wr_valid && wr_close));
  a_pilot_in_open_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_valid && combine_active |-> write_tag == combine_tag);

  // Queues stay within the three words that the read block allows
  a_even_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) level_even <= 3);
  a_odd_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) level_odd <= 3);

  // A word that has waited its limit is written within two cycles
  a_even_write_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      level_even != 0 && age_even == age_limit |-> ##[0:2] bank_write[0]);
  a_odd_write_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      level_odd != 0 && age_odd == age_limit |-> ##[0:2] bank_write[1]);

  // One port per bank
  a_even_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(bank_write[0] && read_need[0]));
  a_odd_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(bank_write[1] && read_need[1]));

  // Ready grants the next cycle and shows the block of the current queues.
  // Both run on the free clock, because a request can meet a closed gate.
  logic ready_last;

  always_ff @(posedge free_clk) begin
    if (!rst_n) ready_last <= 1'b1;
    else ready_last <= rd_ready;
  end

  wire block_even = (level_even >= 2) || (level_even != 0 && age_even == age_limit);
  wire block_odd = (level_odd >= 2) || (level_odd != 0 && age_odd == age_limit);

  a_read_after_ready :
  assert property (@(posedge free_clk) disable iff (!rst_n) rd_en |-> ready_last);
  a_ready_is_block :
  assert property (@(posedge free_clk) disable iff (!rst_n) rd_ready == !(block_even || block_odd));

  // A merged lane takes at most one bank lane, and a forwarded copy only
  // when it takes none
  for (genvar lane = 0; lane < 4; lane++) begin : g_merge
    a_merge_select_onehot :
    assert property (@(posedge clk) disable iff (!rst_n)
        merge_valid |-> $onehot0(merge_select[16*lane+:16]));
    a_merge_forward_alone :
    assert property (@(posedge clk) disable iff (!rst_n)
        merge_valid && merge_select[16*lane+:16] != 0 |-> merge_forward[32*lane+:32] == 0);
  end

  // Cases the testbench must reach
  c_forward_even :
  cover property (@(posedge clk) disable iff (!rst_n) read_need[0] && forward_hit[0]);
  c_forward_odd :
  cover property (@(posedge clk) disable iff (!rst_n) read_need[1] && forward_hit[1]);
  c_read_block :
  cover property (@(posedge clk) disable iff (!rst_n) !rd_ready);
  c_queue_three :
  cover property (@(posedge clk) disable iff (!rst_n) level_even == 3 || level_odd == 3);

endmodule

bind mrx_ls_hist mrx_ls_hist_checker #(
    .SLOT_W (SLOT_W),
    .TABLE_W(TABLE_W),
    .TAG_W  (TAG_W),
    .LEVEL_W(LEVEL_W),
    .AGE_W  (AGE_W)
) u_hist_checker (
    .clk           (clk),
    .free_clk      (free_clk),
    .rst_n         (rst_n),
    .wr_valid      (wr_valid),
    .wr_close      (wr_close),
    .meta_write    (meta_write),
    .meta_slot     (meta_slot),
    .rd_en         (rd_en),
    .rd_slot       (rd_slot),
    .rd_ready      (rd_ready),
    .combine_active(combine_active_reg),
    .combine_tag   ({combine_ant_reg, combine_index_reg}),
    .write_tag     ({write_ant, write_index}),
    .read_need     (read_need),
    .bank_write    (bank_write),
    .forward_hit   (forward_hit),
    .level_even    (g_bank[0].queue_level_reg),
    .level_odd     (g_bank[1].queue_level_reg),
    .age_even      (g_bank[0].queue_age_reg),
    .age_odd       (g_bank[1].queue_age_reg),
    .age_limit     (AGE_LIMIT),
    .merge_valid   (merge_valid_reg),
    .merge_select  ({merge_select_reg[3], merge_select_reg[2], merge_select_reg[1],
                     merge_select_reg[0]}),
    .merge_forward (merge_forward_reg)
);
