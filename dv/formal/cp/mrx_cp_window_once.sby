# ============================================================================
# mrx_cp_window_once.sby : bounded exactly-once check, depth 25
# ============================================================================
# abc pdr does not close on this harness, so the check is bounded. Depth 25 is
# the deepest that bitwuzla finishes in about five minutes.

[options]
mode bmc
depth 25

[engines]
smtbmc bitwuzla

[script]
read -formal -I. mrx_ram_sp.v mrx_ram_1r1w.v
read -formal -I. mrx_cp_lane.v mrx_cp_interleave.v
read -formal -I. mrx_cp_window_harness.sv
prep -top mrx_cp_window_harness
memory_map
setundef -undriven -anyseq

[files]
../../../rtl/common/mrx_defs.vh
../../../rtl/common/mrx_ram_sp.v
../../../rtl/common/mrx_ram_1r1w.v
../../../rtl/cp/mrx_cp_lane.v
../../../rtl/cp/mrx_cp_interleave.v
mrx_cp_window_harness.sv
