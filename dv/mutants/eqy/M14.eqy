# M14: the flag set in reset meets an empty energy pipeline and shifts out
# without a valid beat

[gold]
read_slang --ignore-assertions --top joint_est_gram_from_reset -f gold.f joint_est_gram_from_reset.sv
prep -top joint_est_gram_from_reset
memory_map

[gate]
read_slang --ignore-assertions --top joint_est_gram_from_reset -f gate.f joint_est_gram_from_reset.sv
prep -top joint_est_gram_from_reset
memory_map

# The energy pipeline flags are compared over time from reset, not matched
[match joint_est_gram_from_reset]
gold-nomatch started
gold-nomatch u_dut.tap_write_q
gold-nomatch u_dut.tap_write_last_q
gold-nomatch u_dut.energy_valid
gold-nomatch u_dut.energy_last

# The reset after the harness and the write enables, which are the pipeline's
# first flag, stay inside the partitions that read them
[collect *]
join *
bind *rst_n
bind wr_en

# ABC folds the squares common to both designs, which SAT alone cannot
[strategy sby]
use sby
depth 10
engine abc pdr
