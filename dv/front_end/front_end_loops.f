-f rtl/common/common.f
-f rtl/front_end/front_end.f
-f rtl/sync/sync.f
dv/front_end/tb_front_end_loops.sv
