rtl/cpe_interp/ks_cpe_interp_cos.sv
rtl/cpe_interp/ks_cpe_interp_front.sv
rtl/cpe_interp/ks_cpe_interp_track.sv
rtl/cpe_interp/ks_cpe_interp_comp.sv
rtl/cpe_interp/ks_cpe_interp.sv
