// ============================================================================
// cp.f : source list of mrx_cp
// ============================================================================
cp/mrx_cp_marker.v
cp/mrx_cp_framer.v
cp/mrx_cp_lane.v
cp/mrx_cp_interleave.v
cp/mrx_cp.v
