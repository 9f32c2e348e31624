# ============================================================================
# mrx_fft_pingpong.sby : ownership and return proof of the FFT ping-pong
# ============================================================================

[options]
mode prove

[engines]
abc pdr

[script]
read_slang mrx_fft_pingpong.v mrx_fft_pingpong_harness.sv --top mrx_fft_pingpong_harness
prep -top mrx_fft_pingpong_harness

[files]
../../../rtl/fft/mrx_fft_pingpong.v
mrx_fft_pingpong_harness.sv
