# =============================================================================
# unit.mk
# Derotator and framer unit tests
# =============================================================================

TESTS += derot_framer sample_side

test-derot_framer: ; @$(call run_sim,derot_framer,dv/derot_framer/derot_framer.f,tb_derot_framer,31)
test-sample_side:  ; @$(call run_sim,sample_side,dv/derot_framer/sample_side.f,tb_sample_side,32)
