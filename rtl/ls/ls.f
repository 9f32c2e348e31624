// ============================================================================
// ls.f : source list of mrx_ls
// ============================================================================
ls/mrx_ls.v
ls/mrx_ls_raw.v
ls/mrx_ls_hist.v
ls/mrx_ls_queue.v
ls/mrx_ls_acc.v
ls/mrx_ls_norm.v
ls/mrx_ls_cpe.v
