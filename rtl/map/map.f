// ============================================================================
// map.f : source list of mrx_map
// ============================================================================
map/mrx_map.v
map/mrx_map_front.v
map/mrx_map_run.v
map/mrx_map_tables.v
map/mrx_map_check.v
map/mrx_map_counter.v
map/mrx_map_finder.v
map/mrx_map_rebuf.v
map/mrx_map_output.v
