// ============================================================================
// eq.f : mrx_eq source list
// ============================================================================
eq/mrx_eq.v
eq/mrx_eq_gram.v
eq/mrx_eq_norm.v
eq/mrx_eq_solve.v
