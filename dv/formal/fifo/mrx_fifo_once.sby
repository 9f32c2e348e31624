# ============================================================================
# mrx_fifo_once.sby : unbounded exactly-once and stability proof of mrx_fifo
# ============================================================================

[options]
mode prove

[engines]
abc pdr

[script]
read -formal mrx_fifo.v
read -formal mrx_fifo_once_harness.sv
prep -top mrx_fifo_once_harness

[files]
../../../rtl/common/mrx_fifo.v
mrx_fifo_once_harness.sv
