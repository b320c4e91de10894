-f rtl/common/common.f
-f rtl/cpe_interp/cpe_interp.f
-f rtl/pn_eq/pn_eq.f
dv/pn_eq/tb_pn_eq_cpe.sv
