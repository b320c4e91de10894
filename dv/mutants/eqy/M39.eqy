# M39: the lower clamp returns ESTIMATE_MIN either way when the sum equals it

[gold]
read_slang --ignore-assertions --top ks_front_end_dc -f gold.f
prep -top ks_front_end_dc

[gate]
read_slang --ignore-assertions --top ks_front_end_dc -f gate.f
prep -top ks_front_end_dc

[strategy sat]
use sat
depth 2
