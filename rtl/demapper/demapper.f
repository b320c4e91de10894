rtl/demapper/ks_demapper_pkg.sv
rtl/demapper/ks_demapper_lane.sv
rtl/demapper/ks_demapper_store.sv
rtl/demapper/ks_demapper_reader.sv
rtl/demapper/ks_demapper_pack.sv
rtl/demapper/ks_demapper.sv
