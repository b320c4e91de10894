# =============================================================================
# coverage.mk
# Line, branch and cover-point coverage in Verilator
# =============================================================================

VERILATOR_COVERAGE ?= verilator_coverage

COVERAGE_DIR        := $(BUILD)/coverage
COVERAGE_JOBS       ?= $(shell nproc)
COVERAGE_MINIMUM    ?= 90
COVERAGE_TIME_LIMIT ?= 300
COVERAGE_SCRIPT     := dv/coverage/coverage.py
COVERAGE_EXCLUSIONS := dv/coverage/exclusions.txt
COVERAGE_TEST_PLAN  := doc/test_plan.rst
COVERAGE_PLAN       := $(COVERAGE_DIR)/plan.mk
COVERAGE_OBJ        := $(COVERAGE_DIR)/obj
COVERAGE_RUNS       := $(COVERAGE_DIR)/run

# Tests that start from a random state
COVERAGE_RANDOM_STATE := demapper_random_state derot_framer_random_state front_end_random_state \
                         regs_random sequencer_random_init sync_random_state \
                         top-gating-random-state

# The coverage tables are split into small functions, or the C++ compiler
# spends many minutes on the top-level build. A run carries on past an error
# as in the simulator, so that it still writes its coverage. Localization is
# off because Verilator 5.052 turned a class handle that one testbench process
# keeps between clock edges into a temporary (the sequencer's estimator model).
COVERAGE_FLAGS := --binary --timing --assert --coverage-line --coverage-user -fno-localize \
                  -Wno-fatal -Wno-lint -Wno-style --output-split-cfuncs 1000 -j 2 \
                  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O1 OPT_GLOBAL=-O1"
COVERAGE_RUN_FLAGS := +verilator+error+limit+1000

# Each simulation of the test targets prints its arguments in a dry run
COVERAGE_MARKER = echo "COVERAGE-RUN $$(1) | $$(2) | $$(3) | $$(4) | $$(5)"

.PHONY: coverage coverage-runs

# -----------------------------------------------------------------------------
# Plan, runs, merge and report
# -----------------------------------------------------------------------------
coverage:
	@$(call require,$(VERILATOR))
	@$(call require,$(VERILATOR_COVERAGE))
	@$(call require,$(PYTHON))
	@rm -rf $(COVERAGE_RUNS) $(COVERAGE_DIR)/tests $(COVERAGE_DIR)/report \
	  $(COVERAGE_DIR)/annotated $(COVERAGE_DIR)/merged.dat $(COVERAGE_PLAN)
	@mkdir -p $(COVERAGE_DIR)
	@$(MAKE) -n --no-print-directory BUILD=$(COVERAGE_DIR)/tests 'run_sim=$(COVERAGE_MARKER)' \
	  $(addprefix test-,$(TESTS)) > $(COVERAGE_DIR)/tests.txt
	@$(PYTHON) $(COVERAGE_SCRIPT) plan $(COVERAGE_DIR)/tests.txt \
	  --random-state "$(COVERAGE_RANDOM_STATE)" --out $(COVERAGE_PLAN)
	@$(MAKE) --no-print-directory -j$(COVERAGE_JOBS) COVERAGE_READ_PLAN=1 coverage-runs
	@data=$$(ls $(COVERAGE_RUNS)/*/coverage.dat 2> /dev/null); \
	if [ -z "$$data" ]; then echo "FAIL coverage: no run wrote coverage data"; exit 1; fi; \
	$(VERILATOR_COVERAGE) --write $(COVERAGE_DIR)/merged.dat $$data && \
	$(VERILATOR_COVERAGE) --annotate $(COVERAGE_DIR)/annotated $(COVERAGE_DIR)/merged.dat > /dev/null
	@$(PYTHON) $(COVERAGE_SCRIPT) report --data $(COVERAGE_DIR)/merged.dat \
	  --runs $(COVERAGE_RUNS) --plan $(COVERAGE_PLAN) --exclusions $(COVERAGE_EXCLUSIONS) \
	  --known $(KNOWN_ISSUES) --test-plan $(COVERAGE_TEST_PLAN) \
	  --minimum $(COVERAGE_MINIMUM) --out $(COVERAGE_DIR)/report

ifdef COVERAGE_READ_PLAN
include $(COVERAGE_PLAN)
endif

coverage-runs: $(addprefix coverage-run-,$(COVERAGE_RUN_NAMES))

# -----------------------------------------------------------------------------
# One Verilator build, and one run of it
# -----------------------------------------------------------------------------
# Both always end with success, and leave a status file for the report.
coverage-build-%:
	@mkdir -p $(COVERAGE_OBJ)
	@if $(VERILATOR) $(COVERAGE_FLAGS) $(coverage_options) --top-module $(coverage_top) \
	    -Mdir $(COVERAGE_OBJ)/$* -f $(coverage_list) > $(COVERAGE_OBJ)/$*.log 2>&1; then \
	  echo pass > $(COVERAGE_OBJ)/$*.status; \
	  echo "built $*"; \
	else \
	  echo fail > $(COVERAGE_OBJ)/$*.status; \
	  grep -m 10 '%Error' $(COVERAGE_OBJ)/$*.log; \
	  echo "FAIL build $*"; \
	fi

coverage-run-%:
	@mkdir -p $(COVERAGE_RUNS)/$* $(coverage_folder)
	@if [ "$$(cat $(COVERAGE_OBJ)/$(coverage_build).status 2> /dev/null)" != pass ]; then \
	  echo "build $(coverage_build) failed" > $(COVERAGE_RUNS)/$*/result; \
	  echo "FAIL $* (build $(coverage_build))"; \
	  exit 0; \
	fi; \
	timeout $(COVERAGE_TIME_LIMIT) $(COVERAGE_OBJ)/$(coverage_build)/$(coverage_binary) \
	  $(coverage_arguments) $(COVERAGE_RUN_FLAGS) \
	  +verilator+coverage+file+$(COVERAGE_RUNS)/$*/coverage.dat > $(COVERAGE_RUNS)/$*/run.log 2>&1; \
	status=$$?; \
	if [ $$status -eq 0 ] && grep -q "TEST PASSED" $(COVERAGE_RUNS)/$*/run.log; then \
	  echo pass > $(COVERAGE_RUNS)/$*/result; \
	  echo "PASS $*"; \
	elif [ $$status -eq 124 ]; then \
	  echo "over $(COVERAGE_TIME_LIMIT) s" > $(COVERAGE_RUNS)/$*/result; \
	  echo "FAIL $* (over $(COVERAGE_TIME_LIMIT) s)"; \
	elif [ $$status -eq 0 ]; then \
	  echo "no pass line" > $(COVERAGE_RUNS)/$*/result; \
	  echo "FAIL $* (no pass line)"; \
	else \
	  echo "exit $$status" > $(COVERAGE_RUNS)/$*/result; \
	  echo "FAIL $* (exit $$status)"; \
	fi
