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

# $(call random_state,SEED,MODULE): simulator options that start MODULE's
# registers from random values
random_state = --two-state=random:$(1) --two-state-module $(2)

# $(call run_elab,NAME,FILELIST,TOP,BLACKBOXES[,CELLS]): whole-design read
# with the chip rules. CELLS are files that declare the ports of kit cells,
# because the lint reads no Liberty. The run record, not the log, gives the
# verdict.
ELAB_RULES := --rules chip --no-latches

run_elab = mkdir -p $(BUILD)/elab && rm -f $(BUILD)/elab/$(1).json && \
  $(SYNTH) --run-record $(BUILD)/elab/$(1).json lint --top $(3) $(ELAB_RULES) \
    $(foreach file,$(5),--ours $(file)) $(if $(strip $(5)),--empty-blackboxes) \
    $(foreach box,$(4),--blackbox $(box)) -f $(2) > $(BUILD)/elab/$(1).log 2>&1; \
  rc=$$?; cat $(BUILD)/elab/$(1).log; \
  python3 tools/run_record.py $(BUILD)/elab/$(1).json $$rc elab-$(1)

# $(call run_synth,NAME,TOP,LISTS,SDC,DIR): synthesis and timing of one top
# at the slow corner. The kit comes from the Makefile (KIT_SLOW_CELLS, then
# KIT_SLOW_MACROS, KIT_TECH_LEF, KIT_MACROS as black boxes, KIT_DONT_USE,
# KIT_CLOCK_GATE, KIT_TIE_HIGH, KIT_TIE_LOW, KIT_PORT_BUFFER). The summary,
# not the log, gives the verdict.
SYNTH_THREADS ?= $(shell nproc)

run_synth = mkdir -p $(5) && rm -f $(5)/record.json $(5)/summary.txt && \
  $(SYNTH) --run-record $(5)/record.json tools/synth.tcl \
    -top $(2) -sdc $(4) -out $(5) -threads $(SYNTH_THREADS) \
    $(foreach list,$(3),-list $(list)) \
    $(foreach lib,$(KIT_SLOW_CELLS) $(KIT_SLOW_MACROS),-liberty $(lib)) \
    -lef $(KIT_TECH_LEF) \
    $(foreach box,$(KIT_MACROS),-blackbox $(box)) \
    $(foreach cell,$(KIT_DONT_USE),-dont_use $(cell)) \
    $(foreach cell,$(KIT_CLOCK_GATE),-use $(cell)) \
    -tie_high "$(KIT_TIE_HIGH)" -tie_low "$(KIT_TIE_LOW)" \
    -port_buffer $(KIT_PORT_BUFFER) > $(5)/synth.log 2>&1; \
  rc=$$?; grep -E '^(ERROR|Warning)' $(5)/synth.log | head -n 20; \
  python3 tools/synth_summary.py $(5) $$rc $(1)

# $(call synth_table,DIRS): the figures of earlier synthesis runs
synth_table = python3 tools/synth_summary.py --table $(1)

# $(call run_pnr,NAME,UNIT,CONFIG,SYNTH_DIR,DIR): layout of one synthesized
# unit by the stock flow on the router. The flow's metrics and the wiring
# check of the hook give the verdict.
FLOW_HOME   ?= /opt/orfs/flow
ROUTER_EXE   = $(shell command -v $(ROUTER))
PNR_THREADS ?= $(shell nproc)

run_pnr = rm -rf $(5) && mkdir -p $(5) && start=$$(date +%s); \
  ( cd $(5) && MAKEFLAGS= $(MAKE) -f $(FLOW_HOME)/Makefile \
      DESIGN_CONFIG=$(abspath $(3)) UNIT=$(2) UNIT_DIR=$(abspath $(4)) \
      OPENROAD_EXE=$(ROUTER_EXE) NUM_CORES=$(PNR_THREADS) \
      POST_DETAIL_ROUTE_TCL=$(abspath tools/route_check.tcl) ) > $(5)/flow.log 2>&1; \
  rc=$$?; echo "  flow took $$(( $$(date +%s) - start )) s, log in $(5)/flow.log"; \
  python3 tools/pnr_summary.py $(5) $(2) $$rc $(1)
