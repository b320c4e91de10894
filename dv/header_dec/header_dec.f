-f rtl/common/common.f
-f rtl/header_dec/header_dec.f
dv/header_dec/tb_header_dec.sv
