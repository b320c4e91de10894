-f rtl/common/common.f
-f rtl/sequencer/sequencer.f
dv/sequencer/tb_sequencer.sv
