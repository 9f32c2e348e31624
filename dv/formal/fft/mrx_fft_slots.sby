# ============================================================================
# mrx_fft_slots.sby : ownership, order and admission bound of the FFT slots
# ============================================================================

[options]
mode prove

[engines]
abc pdr

[script]
read_slang mrx_ram_sp.v mrx_fft_slots.v mrx_fft_slots_harness.sv --top mrx_fft_slots_harness
prep -top mrx_fft_slots_harness

[files]
../../../rtl/common/mrx_ram_sp.v
../../../rtl/fft/mrx_fft_slots.v
mrx_fft_slots_harness.sv
