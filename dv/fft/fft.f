// =============================================================================
// fft.f
// Source list, FFT unit testbench
// =============================================================================
-f rtl/common/common.f
-f rtl/fft/fft.f
dv/fft/tb_fft.sv
