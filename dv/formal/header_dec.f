rtl/common/ks_pkg.sv
-f rtl/header_dec/header_dec.f
formal/ks_header_dec_props.sv
dv/formal/tb_sva_header_dec.sv
