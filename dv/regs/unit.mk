# =============================================================================
# unit.mk
# Register block unit tests
# =============================================================================

TESTS += regs regs_random regmap

test-regs:        ; @$(call run_sim,regs,dv/regs/regs.f,tb_regs,11)
test-regs_random: ; @$(call run_sim,regs_random,dv/regs/regs.f,tb_regs,12,$(call random_state,12,ks_regs))

# The header, the map document and the testbench constants must match the map
test-regmap:
	@python3 sw/gen_regs.py --check && echo "PASS regmap"
