rtl/sync/ks_sync_auto.sv
rtl/sync/ks_sync_xcorr.sv
rtl/sync/ks_sync_coarse.sv
rtl/sync/ks_sync_peak.sv
rtl/sync/ks_sync.sv
