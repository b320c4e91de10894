# M48: a rounded component equal to PBAR_MAX returns PBAR_MAX either way.
# The changed rounding feeds only the outputs pbar and fallback, so every
# register becomes a free input, the other outputs are dropped, and the logic
# of pbar and fallback is compared for every register value.

[gold]
read_slang --ignore-assertions --top ks_joint_est_solve -f gold.f
prep -top ks_joint_est_solve
memory_map
flatten
expose -evert-dff
delete -output o:* o:pbar o:fallback %u %d
opt_clean -purge

[gate]
read_slang --ignore-assertions --top ks_joint_est_solve -f gate.f
prep -top ks_joint_est_solve
memory_map
flatten
expose -evert-dff
delete -output o:* o:pbar o:fallback %u %d
opt_clean -purge

[strategy sat]
use sat
depth 1
