[tasks]
records
latency
queue
packet

[options]
records: mode prove
records: depth 8
records: timeout 600
latency: mode prove
latency: timeout 600
queue: mode prove
queue: depth 6
queue: timeout 900
packet: mode prove
packet: timeout 2400

[engines]
records: smtbmc yices
latency: abc pdr
queue: smtbmc yices
packet: abc pdr

[script]
read_slang -D FORMAL --no-implicit-memories --ignore-assertions --top ks_sequencer -f rtl/common/common.f -f rtl/sequencer/sequencer.f syn/sg13g2_cells.v
# The proofs run the unit with its clock gate held open, as test_mode does.
# The kit cell is read by its ports alone, and its output is tied to the clock.
connect -set clk_packet clk ks_sequencer
expose ks_sequencer/w:confirm ks_sequencer/w:allocate ks_sequencer/w:release_ctx ks_sequencer/w:free_ctx ks_sequencer/w:u_status_fifo.in_valid ks_sequencer/w:fifo_ready ks_sequencer/w:token_count ks_sequencer/w:record_count ks_sequencer/w:token_read ks_sequencer/w:token_write ks_sequencer/w:tokens ks_sequencer/w:head ks_sequencer/w:next_tag ks_sequencer/w:record_state ks_sequencer/w:mean_busy ks_sequencer/w:complete ks_sequencer/w:record ks_sequencer/w:u_status_fifo.read_ptr ks_sequencer/w:u_status_fifo.write_ptr ks_sequencer/w:u_status_fifo.slots ks_sequencer/w:packet_en ks_sequencer/w:packet_hold_ok ks_sequencer/w:packet_cover_ok ks_sequencer/w:g_ctx*.u_context.hold_ok ks_sequencer/w:g_ctx*.u_context.recorded_q ks_sequencer/w:u_mean.hold_ok ks_sequencer/w:u_status_fifo.fill ks_sequencer/w:u_status_fifo.ready_q
records: read_slang -D FORMAL --top ks_sequencer_formal rtl/common/ks_pkg.sv formal/ks_sequencer_props.sv formal/ks_sequencer_formal.sv
latency: read_slang -D FORMAL --top ks_sequencer_formal rtl/common/ks_pkg.sv formal/ks_sequencer_props.sv formal/ks_sequencer_formal.sv
# The span is proved from the packet bound and the record prompt, which the
# packet and latency tasks prove
queue: read_slang -D FORMAL --top ks_sequencer_formal -G PACKET_BOUND=96 -G RECORD_SPAN=176 rtl/common/ks_pkg.sv formal/ks_sequencer_props.sv formal/ks_sequencer_formal.sv
packet: read_slang -D FORMAL --top ks_sequencer_span_formal -G PACKET_BOUND=96 rtl/common/ks_pkg.sv formal/ks_sequencer_props.sv formal/ks_sequencer_span_formal.sv
records: hierarchy -top ks_sequencer_formal
latency: hierarchy -top ks_sequencer_formal
queue: hierarchy -top ks_sequencer_formal
packet: hierarchy -top ks_sequencer_span_formal
flatten
records: chformal -assert -remove c:u_props.p_packet_bound c:u_props.p_record_prompt c:u_props.p_record_span c:i_span
latency: chformal -assert -remove t:$check c:u_props.p_record_prompt %d
queue: chformal -assert -assert2assume c:u_props.p_packet_bound c:u_props.p_record_prompt
queue: chformal -assert -remove c:u_props.p_* c:u_props.p_record_span %d
packet: chformal -assert -remove t:$check c:u_props.p_packet_bound %d
records: prep -top ks_sequencer_formal
latency: prep -top ks_sequencer_formal
queue: prep -top ks_sequencer_formal
packet: prep -top ks_sequencer_span_formal

[files]
syn/sg13g2_cells.v syn/sg13g2_cells.v
rtl/common rtl/common
rtl/sequencer rtl/sequencer
formal/ks_sequencer_props.sv formal/ks_sequencer_props.sv
formal/ks_sequencer_formal.sv formal/ks_sequencer_formal.sv
formal/ks_sequencer_span_formal.sv formal/ks_sequencer_span_formal.sv
