-f rtl/common/common.f
-f rtl/cpe_interp/cpe_interp.f
dv/cpe_interp/tb_cpe_interp.sv
