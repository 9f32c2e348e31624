// ============================================================================
// common.f : source list of the common library
// ============================================================================
common/mrx_clock_gate.v
common/mrx_clock_gate_hold.v
common/mrx_sync2.v
common/mrx_reset.v
common/mrx_fifo.v
common/mrx_delay_line.v
common/mrx_lzc.v
common/mrx_mul_split.v
common/mrx_ram_sp.v
common/mrx_ram_sp_macro.v
common/mrx_ram_1r1w.v
common/mrx_ram_1r1w_macro.v
common/mrx_cordic.v
common/mrx_recip.v
common/mrx_recip_seed.v
