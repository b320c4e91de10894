# =============================================================================
# unit.mk
# Header decoder tests
# =============================================================================

TESTS += header_dec

test-header_dec: ; @$(call run_sim,header_dec,dv/header_dec/header_dec.f,tb_header_dec,1)
