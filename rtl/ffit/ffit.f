// ============================================================================
// ffit.f : mrx_ffit sources
// ============================================================================
ffit/mrx_ffit_tables.v
ffit/mrx_ffit_coef.v
ffit/mrx_ffit.v
