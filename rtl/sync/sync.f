// ============================================================================
// sync.f : source list of mrx_sync
// ============================================================================
sync/mrx_sync_cp_line.v
sync/mrx_sync_cp.v
sync/mrx_sync_freq.v
sync/mrx_sync_xc.v
sync/mrx_sync_track.v
sync/mrx_sync.v
