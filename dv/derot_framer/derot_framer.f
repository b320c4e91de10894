-f rtl/common/common.f
-f rtl/derot_framer/derot_framer.f
dv/sync/tb_ofdm_pkg.sv
dv/derot_framer/tb_derot_framer.sv
