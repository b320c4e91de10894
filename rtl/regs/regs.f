rtl/regs/ks_regs.sv
