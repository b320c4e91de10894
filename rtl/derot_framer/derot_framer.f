rtl/derot_framer/ks_derot_framer_ctrl.sv
rtl/derot_framer/ks_derot_framer_rotate.sv
rtl/derot_framer/ks_derot_framer.sv
