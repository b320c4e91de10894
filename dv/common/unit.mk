# =============================================================================
# unit.mk
# Shared module unit tests
# =============================================================================

TESTS += fifo cordic cordic_wide recip recip_narrow ram

test-fifo:         ; @$(call run_sim,fifo,dv/common/fifo.f,tb_fifo,1)
test-cordic:       ; @$(call run_sim,cordic,dv/common/cordic.f,tb_cordic,2)
test-cordic_wide:  ; @$(call run_sim,cordic_wide,dv/common/cordic.f,tb_cordic,5,-GXY_W=18 -GZ_W=20 -GSTAGES=18)
test-recip:        ; @$(call run_sim,recip,dv/common/recip.f,tb_recip,3)
test-recip_narrow: ; @$(call run_sim,recip_narrow,dv/common/recip.f,tb_recip,6,-GIN_W=20 -GOUT_W=12)
test-ram:          ; @$(call run_sim,ram,dv/common/ram.f,tb_ram,4)
