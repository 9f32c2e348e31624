// ============================================================================
// fe.f : source list of mrx_fe
// ============================================================================
fe/mrx_fe_lane.v
fe/mrx_fe.v
