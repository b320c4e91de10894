# =============================================================================
# unit.mk
# Front-end unit tests
# =============================================================================

TESTS += front_end

test-front_end: ; @$(call run_sim,front_end,dv/front_end/front_end.f,tb_front_end,11)
