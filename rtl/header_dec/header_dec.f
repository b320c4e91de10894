rtl/header_dec/ks_header_dec_combine.sv
rtl/header_dec/ks_header_dec_viterbi.sv
rtl/header_dec/ks_header_dec.sv
