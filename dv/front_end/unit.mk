# =============================================================================
# unit.mk
# Front-end unit tests
# =============================================================================

TESTS += front_end front_end_random_state front_end_loops front_end_agc

test-front_end:              ; @$(call run_sim,front_end,dv/front_end/front_end.f,tb_front_end,11)
test-front_end_random_state: ; @$(call run_sim,front_end_random_state,dv/front_end/front_end.f,tb_front_end,12,$(call random_state,12,ks_front_end))
test-front_end_loops:        ; @$(call run_sim,front_end_loops,dv/front_end/front_end_loops.f,tb_front_end_loops,13)
test-front_end_agc:          ; @$(call run_sim,front_end_agc,dv/front_end/front_end_agc.f,tb_front_end_agc,14)
