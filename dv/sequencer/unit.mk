# =============================================================================
# unit.mk
# Sequencer tests
# =============================================================================

TESTS += sequencer sequencer_random_init

test-sequencer:             ; @$(call run_sim,sequencer,dv/sequencer/sequencer.f,tb_sequencer,1)
test-sequencer_random_init: ; @$(call run_sim,sequencer_random_init,dv/sequencer/sequencer.f,tb_sequencer,7,$(call random_state,7,ks_sequencer))
