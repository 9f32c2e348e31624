// ============================================================================
// ffit.f : mrx_ffit sources
// ============================================================================
map/mrx_map_sine_rom.v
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
