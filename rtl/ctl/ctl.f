// ============================================================================
// ctl.f : source list of mrx_ctl
// ============================================================================
ctl/mrx_ctl_bridge.v
common/mrx_clock_gate.v
common/mrx_clock_gate_hold.v
common/mrx_fifo.v
common/mrx_ram_1r1w.v
common/mrx_ram_1r1w_macro.v
ctl/mrx_ctl_dma_regs.v
ctl/mrx_ctl_dma_pack.v
ctl/mrx_ctl_dma_sinr.v
ctl/mrx_ctl_dma_ring.v
ctl/mrx_ctl_dma_axi.v
ctl/mrx_ctl_dma.v
ctl/mrx_ctl_regs.v
ctl/mrx_ctl_unit.v
ctl/mrx_ctl_frame.v
ctl/mrx_ctl_sched.v
ctl/mrx_ctl_event.v
ctl/mrx_ctl_agc.v
ctl/mrx_ctl_antsel.v
ctl/mrx_ctl_power.v
ctl/mrx_ctl.v
