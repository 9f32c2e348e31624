// ============================================================================
// ctl.f : source list of mrx_ctl
// ============================================================================
ctl/mrx_ctl_bridge.v
ctl/mrx_ctl_regs.v
ctl/mrx_ctl_frame.v
ctl/mrx_ctl_sched.v
ctl/mrx_ctl_event.v
ctl/mrx_ctl_agc.v
ctl/mrx_ctl_antsel.v
ctl/mrx_ctl_power.v
ctl/mrx_ctl.v
