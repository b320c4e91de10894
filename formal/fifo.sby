[tasks]
depth4
depth3

[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
depth4: read_slang --no-implicit-memories --ignore-assertions --top ks_fifo -G DEPTH=4 rtl/common/ks_fifo.sv
depth3: read_slang --no-implicit-memories --ignore-assertions --top ks_fifo -G DEPTH=3 rtl/common/ks_fifo.sv
expose ks_fifo/w:read_ptr ks_fifo/w:write_ptr ks_fifo/w:slots
depth4: read_slang -D FORMAL --top ks_fifo_formal -G DEPTH=4 formal/ks_fifo_props.sv formal/ks_fifo_formal.sv
depth3: read_slang -D FORMAL --top ks_fifo_formal -G DEPTH=3 formal/ks_fifo_props.sv formal/ks_fifo_formal.sv
hierarchy -top ks_fifo_formal
flatten
prep -top ks_fifo_formal

[files]
rtl/common/ks_fifo.sv rtl/common/ks_fifo.sv
formal/ks_fifo_props.sv formal/ks_fifo_props.sv
formal/ks_fifo_formal.sv formal/ks_fifo_formal.sv
