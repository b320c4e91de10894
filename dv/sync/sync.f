-f rtl/common/common.f
-f rtl/front_end/front_end.f
-f rtl/sync/sync.f
dv/sync/tb_ofdm_pkg.sv
dv/sync/tb_sync.sv
