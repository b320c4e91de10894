-f rtl/common/common.f
-f rtl/front_end/front_end.f
-f rtl/sync/sync.f
-f rtl/derot_framer/derot_framer.f
dv/sync/tb_ofdm_pkg.sv
dv/derot_framer/tb_sample_side.sv
