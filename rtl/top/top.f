// ============================================================================
// top.f : source list of the top level
// ============================================================================
top/mrx_top.v
