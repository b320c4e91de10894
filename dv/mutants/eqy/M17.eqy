# M17: the shift is zero either way when the leading one sits at VEC_TOP

[gold]
read_slang --ignore-assertions --top ks_cpe_interp_front -f gold.f
prep -top ks_cpe_interp_front

[gate]
read_slang --ignore-assertions --top ks_cpe_interp_front -f gate.f
prep -top ks_cpe_interp_front

[strategy sat]
use sat
depth 2
