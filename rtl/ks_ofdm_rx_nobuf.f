// =============================================================================
// ks_ofdm_rx_nobuf.f
// Source list, no-buffer build
// =============================================================================
-f rtl/common/common.f
-f rtl/regs/regs.f
-f rtl/front_end/front_end.f
-f rtl/sync/sync.f
-f rtl/derot_framer/derot_framer.f
-f rtl/fft/fft.f
-f rtl/joint_est/joint_est.f
-f rtl/cpe_interp/cpe_interp.f
-f rtl/pn_eq/pn_eq.f
-f rtl/demapper/demapper.f
-f rtl/header_dec/header_dec.f
-f rtl/sequencer/sequencer.f
rtl/top/ks_ofdm_rx.sv
rtl/top/ks_ofdm_rx_nobuf.sv
