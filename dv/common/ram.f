-f rtl/common/common.f
dv/common/ram_1p_check.sv
dv/common/ram_2p_check.sv
dv/common/ram_guard_check.sv
dv/common/sram_model_check.sv
dv/common/tb_ram.sv
