-f rtl/common/common.f
dv/common/tb_fifo.sv
