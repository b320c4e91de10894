# =============================================================================
# unit.mk
# Derotator and framer unit tests
# =============================================================================

TESTS += derot_framer derot_framer_random_state sample_side

test-derot_framer:              ; @$(call run_sim,derot_framer,dv/derot_framer/derot_framer.f,tb_derot_framer,31)
test-derot_framer_random_state: ; @$(call run_sim,derot_framer_random_state,dv/derot_framer/derot_framer.f,tb_derot_framer,33,$(call random_state,33,ks_derot_framer))
test-sample_side:               ; @$(call run_sim,sample_side,dv/derot_framer/sample_side.f,tb_sample_side,32)
