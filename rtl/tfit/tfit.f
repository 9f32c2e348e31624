// ============================================================================
// tfit.f : mrx_tfit sources
// ============================================================================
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
