# =============================================================================
# Makefile
# Lint, tests and synthesis checks
# =============================================================================

BUILD  ?= build
BUILDS := nobuf buf

include tools/tools.mk

TESTS :=
include $(sort $(wildcard dv/*/unit.mk))

.PHONY: all test $(addprefix test-,$(TESTS))

all: test

test: $(addprefix test-,$(TESTS))
