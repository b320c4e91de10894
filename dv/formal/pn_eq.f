-f rtl/common/common.f
-f rtl/pn_eq/pn_eq.f
formal/ks_pn_eq_store_props.sv
formal/ks_pn_eq_stream_props.sv
dv/formal/tb_sva_pn_eq.sv
