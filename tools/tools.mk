# =============================================================================
# tools.mk
# Tool commands used by the Makefile
# =============================================================================

SIM        ?= poppy
SYNTH      ?= gatesyn
ROUTER     ?= laypnr
EQUIV      ?= eqcheck

# $(call run_sim,NAME,FILELIST,TOP,SEED[,EXTRA]): one self-checking simulation
run_sim = mkdir -p $(BUILD)/test && \
  $(SIM) sim -f $(2) --top $(3) --seed $(4) $(5) > $(BUILD)/test/$(1).log 2>&1; \
  rc=$$?; tail -n 5 $(BUILD)/test/$(1).log; \
  if [ $$rc -ne 0 ]; then echo "FAIL $(1) (exit $$rc)"; exit 1; fi; \
  if ! grep -q "TEST PASSED" $(BUILD)/test/$(1).log; then echo "FAIL $(1) (no pass line)"; exit 1; fi; \
  echo "PASS $(1)"
