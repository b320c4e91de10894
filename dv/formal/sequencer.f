-f rtl/common/common.f
-f rtl/sequencer/sequencer.f
formal/ks_sequencer_props.sv
dv/formal/tb_sva_sequencer.sv
