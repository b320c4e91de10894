rtl/sequencer/ks_sequencer_context.sv
rtl/sequencer/ks_sequencer_mean.sv
rtl/sequencer/ks_sequencer.sv
