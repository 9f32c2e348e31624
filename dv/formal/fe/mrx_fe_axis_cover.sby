# ============================================================================
# mrx_fe_axis_cover.sby : full lane and tracked sample reached
# ============================================================================

[options]
mode cover
depth 40

[engines]
btor btormc

[script]
read_slang -I. mrx_defs.vh mrx_clock_gate_open.v mrx_fifo.v mrx_cordic.v mrx_fe_lane.v mrx_fe.v mrx_fe_axis_harness.sv --top mrx_fe_axis_harness
prep -top mrx_fe_axis_harness
setundef -undriven -anyseq

[files]
../../../rtl/common/mrx_defs.vh
mrx_clock_gate_open.v
../../../rtl/common/mrx_fifo.v
../../../rtl/common/mrx_cordic_constants.vh
../../../rtl/common/mrx_cordic.v
../../../rtl/fe/mrx_fe_lane.v
../../../rtl/fe/mrx_fe.v
mrx_fe_axis_harness.sv
