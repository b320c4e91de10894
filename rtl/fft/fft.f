// =============================================================================
// fft.f
// Source list, FFT unit
// =============================================================================
rtl/fft/ks_fft_twiddle_rom.sv
rtl/fft/ks_fft_twiddle.sv
rtl/fft/ks_fft_stage.sv
rtl/fft/ks_fft_radix4.sv
rtl/fft/ks_fft.sv
