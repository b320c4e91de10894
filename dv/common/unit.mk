# =============================================================================
# unit.mk
# Shared module unit tests
# =============================================================================

TESTS += fifo cordic recip ram

test-fifo:   ; @$(call run_sim,fifo,dv/common/fifo.f,tb_fifo,1)
test-cordic: ; @$(call run_sim,cordic,dv/common/cordic.f,tb_cordic,2)
test-recip:  ; @$(call run_sim,recip,dv/common/recip.f,tb_recip,3)
test-ram:    ; @$(call run_sim,ram,dv/common/ram.f,tb_ram,4)
