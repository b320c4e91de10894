rtl/front_end/ks_front_end_energy.sv
rtl/front_end/ks_front_end.sv
