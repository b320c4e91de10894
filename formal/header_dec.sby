[tasks]
latency

[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
read_slang -D FORMAL --no-implicit-memories --ignore-assertions --top ks_header_dec rtl/common/ks_pkg.sv -f rtl/header_dec/header_dec.f
read_slang -D FORMAL --top ks_header_dec_formal rtl/common/ks_pkg.sv formal/ks_header_dec_props.sv formal/ks_header_dec_formal.sv
hierarchy -top ks_header_dec_formal
flatten
prep -top ks_header_dec_formal

[files]
rtl/common/ks_pkg.sv rtl/common/ks_pkg.sv
rtl/header_dec rtl/header_dec
formal/ks_header_dec_props.sv formal/ks_header_dec_props.sv
formal/ks_header_dec_formal.sv formal/ks_header_dec_formal.sv
