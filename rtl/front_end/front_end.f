rtl/front_end/ks_front_end_energy.sv
rtl/front_end/ks_front_end_control.sv
rtl/front_end/ks_front_end_dc.sv
rtl/front_end/ks_front_end_iq.sv
rtl/front_end/ks_front_end_agc.sv
rtl/front_end/ks_front_end.sv
