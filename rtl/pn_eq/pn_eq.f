rtl/pn_eq/ks_pn_eq_pkg.sv
rtl/pn_eq/ks_pn_eq_store.sv
rtl/pn_eq/ks_pn_eq_pilot.sv
rtl/pn_eq/ks_pn_eq_chan.sv
rtl/pn_eq/ks_pn_eq_write.sv
rtl/pn_eq/ks_pn_eq_pass.sv
rtl/pn_eq/ks_pn_eq_datapath.sv
rtl/pn_eq/ks_pn_eq_quality.sv
rtl/pn_eq/ks_pn_eq.sv
