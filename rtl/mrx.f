// ============================================================================
// mrx.f : source list of the whole receiver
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
ctl/mrx_ctl_bridge.v
ctl/mrx_ctl_regs.v
ctl/mrx_ctl_unit.v
ctl/mrx_ctl_frame.v
ctl/mrx_ctl_sched.v
ctl/mrx_ctl_event.v
ctl/mrx_ctl_agc.v
ctl/mrx_ctl_antsel.v
ctl/mrx_ctl_power.v
ctl/mrx_ctl_dma_regs.v
ctl/mrx_ctl_dma_pack.v
ctl/mrx_ctl_dma_sinr.v
ctl/mrx_ctl_dma_ring.v
ctl/mrx_ctl_dma_axi.v
ctl/mrx_ctl_dma.v
ctl/mrx_ctl.v
fe/mrx_fe_lane.v
fe/mrx_fe.v
sync/mrx_sync_cp_line.v
sync/mrx_sync_cp.v
sync/mrx_sync_freq.v
sync/mrx_sync_xc.v
sync/mrx_sync_track.v
sync/mrx_sync.v
cp/mrx_cp_marker.v
cp/mrx_cp_framer.v
cp/mrx_cp_lane.v
cp/mrx_cp_interleave.v
cp/mrx_cp.v
fft/mrx_fft_twiddle_rom.v
fft/mrx_fft_delay.v
fft/mrx_fft_stage.v
fft/mrx_fft_twiddle.v
fft/mrx_fft_output.v
fft/mrx_fft_slots.v
fft/mrx_fft.v
map/mrx_map.v
map/mrx_map_front.v
map/mrx_map_run.v
map/mrx_map_tables.v
map/mrx_map_check.v
map/mrx_map_counter.v
map/mrx_map_finder.v
map/mrx_map_sine_rom.v
map/mrx_map_rebuf.v
map/mrx_map_output.v
ls/mrx_ls.v
ls/mrx_ls_raw.v
ls/mrx_ls_hist.v
ls/mrx_ls_queue.v
ls/mrx_ls_acc.v
ls/mrx_ls_norm.v
ls/mrx_ls_cpe.v
tfit/mrx_tfit_pattern.v
tfit/mrx_tfit_tables.v
tfit/mrx_tfit_sched.v
tfit/mrx_tfit_engine.v
tfit/mrx_tfit_snr.v
tfit/mrx_tfit_residual.v
tfit/mrx_tfit_lanes.v
tfit/mrx_tfit_sums.v
tfit/mrx_tfit_finish.v
tfit/mrx_tfit_datapath.v
tfit/mrx_tfit_stream.v
tfit/mrx_tfit.v
ffit/mrx_ffit_tables.v
ffit/mrx_ffit_ml_taps.v
ffit/mrx_ffit_ml_rotate.v
ffit/mrx_ffit_ml_walk.v
ffit/mrx_ffit_ml_accumulate.v
ffit/mrx_ffit_ml_intake.v
ffit/mrx_ffit_ml_filter.v
ffit/mrx_ffit_ml_residual.v
ffit/mrx_ffit_ml_pass.v
ffit/mrx_ffit_ml_cpe.v
ffit/mrx_ffit_ml_bank.v
ffit/mrx_ffit_ml_noise.v
ffit/mrx_ffit_ml.v
ffit/mrx_ffit_coef.v
ffit/mrx_ffit_emit.v
ffit/mrx_ffit.v
eq/mrx_eq.v
eq/mrx_eq_gram.v
eq/mrx_eq_norm.v
eq/mrx_eq_solve.v
llr/mrx_llr.v
llr/mrx_llr_demap.v
llr/mrx_llr_pack.v
top/mrx_top.v
