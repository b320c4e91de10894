# =============================================================================
# unit.mk
# Proof properties as concurrent assertions
# =============================================================================

TESTS += sva_pn_eq sva_sequencer sva_fifo sva_header_dec

test-sva_pn_eq:      ; @$(call run_sim,sva_pn_eq,dv/formal/pn_eq.f,tb_sva_pn_eq,31)
test-sva_sequencer:  ; @$(call run_sim,sva_sequencer,dv/formal/sequencer.f,tb_sva_sequencer,32)
test-sva_fifo:       ; @$(call run_sim,sva_fifo,dv/formal/fifo.f,tb_sva_fifo,33)
test-sva_header_dec: ; @$(call run_sim,sva_header_dec,dv/formal/header_dec.f,tb_sva_header_dec,34)
