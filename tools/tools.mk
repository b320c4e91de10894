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

# $(call run_elab,NAME,FILELIST,TOP,BLACKBOXES): whole-design read with the
# chip rules. The run record, not the log, gives the verdict.
ELAB_RULES := --rules chip --no-latches

run_elab = mkdir -p $(BUILD)/elab && rm -f $(BUILD)/elab/$(1).json && \
  $(SYNTH) --run-record $(BUILD)/elab/$(1).json lint --top $(3) $(ELAB_RULES) \
    $(foreach box,$(4),--blackbox $(box)) -f $(2) > $(BUILD)/elab/$(1).log 2>&1; \
  rc=$$?; cat $(BUILD)/elab/$(1).log; \
  python3 tools/run_record.py $(BUILD)/elab/$(1).json $$rc elab-$(1)
