# M31: a count pending from reset is taken while idle, and every start clears it

[gold]
read_slang --ignore-assertions --blackboxed-module ks_ram_2p_macro -U SYNTHESIS --blackboxed-module ks_clock_gate --top derot_framer_from_reset -f gold.f derot_framer_from_reset.sv
prep -top derot_framer_from_reset

[gate]
read_slang --ignore-assertions --blackboxed-module ks_ram_2p_macro -U SYNTHESIS --blackboxed-module ks_clock_gate --top derot_framer_from_reset -f gate.f derot_framer_from_reset.sv
prep -top derot_framer_from_reset

# The requests, the timeline state and the signals decoded from them are
# compared over time from reset, not matched
[match derot_framer_from_reset]
gold-nomatch started
gold-nomatch *_request_q
gold-nomatch *_request
gold-nomatch *_taken_q
gold-nomatch *_pending
gold-nomatch u_dut.u_ctrl.state_q
gold-nomatch u_dut.u_ctrl.nsym_known_q
gold-nomatch u_dut.u_ctrl.nsym_last_q
gold-nomatch u_dut.u_ctrl.beyond_count
gold-nomatch u_dut.u_ctrl.end_timeline
gold-nomatch u_dut.u_ctrl.first_window
gold-nomatch u_dut.u_ctrl.window_start
gold-nomatch u_dut.u_ctrl.open_window

[collect *]
join *

[strategy sat]
use sat
depth 2

[strategy sby]
use sby
depth 10
engine abc pdr
