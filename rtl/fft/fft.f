// ============================================================================
// fft.f : source list of mrx_fft
// ============================================================================
fft/mrx_fft_twiddle_rom.v
fft/mrx_fft_delay.v
fft/mrx_fft_stage.v
fft/mrx_fft_twiddle.v
fft/mrx_fft_output.v
fft/mrx_fft_slots.v
fft/mrx_fft.v
