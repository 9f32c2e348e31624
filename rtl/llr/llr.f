// ============================================================================
// llr.f : mrx_llr source list
// ============================================================================
llr/mrx_llr.v
llr/mrx_llr_demap.v
llr/mrx_llr_pack.v
