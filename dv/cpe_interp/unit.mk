# =============================================================================
# unit.mk
# CPE and interpolator unit tests
# =============================================================================

TESTS += cpe_interp_nobuf cpe_interp_buf

test-cpe_interp_nobuf: ; @$(call run_sim,cpe_interp_nobuf,dv/cpe_interp/cpe_interp.f,tb_cpe_interp,11,-GBUFFERED=0)
test-cpe_interp_buf:   ; @$(call run_sim,cpe_interp_buf,dv/cpe_interp/cpe_interp.f,tb_cpe_interp,12,-GBUFFERED=1)
