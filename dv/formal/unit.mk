# =============================================================================
# unit.mk
# Proof properties as concurrent assertions
# =============================================================================

TESTS += sva_pn_eq sva_sequencer

test-sva_pn_eq:     ; @$(call run_sim,sva_pn_eq,dv/formal/pn_eq.f,tb_sva_pn_eq,31)
test-sva_sequencer: ; @$(call run_sim,sva_sequencer,dv/formal/sequencer.f,tb_sva_sequencer,32)
