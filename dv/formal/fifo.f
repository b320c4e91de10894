rtl/common/ks_fifo.sv
formal/ks_fifo_props.sv
dv/formal/tb_sva_fifo.sv
