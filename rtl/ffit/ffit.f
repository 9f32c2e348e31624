// ============================================================================
// ffit.f : mrx_ffit sources, with the shared split multiplier
// ============================================================================
tfit/mrx_tfit_mul.v
ffit/mrx_ffit_tables.v
ffit/mrx_ffit_coef.v
ffit/mrx_ffit.v
