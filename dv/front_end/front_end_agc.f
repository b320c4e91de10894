-f rtl/common/common.f
-f rtl/front_end/front_end.f
dv/front_end/tb_front_end_agc.sv
