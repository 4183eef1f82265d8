# Bradawl-FEC build and test entry points.

SHELL := /bin/bash
BUILD := build
RUN := dv/scripts/run_test.sh
CC_FLAGS := -O2 -fPIC -Wall -Wextra -std=gnu11

include tools/tools.mk

RTL_F := rtl/bfec.f
MACRO_F := rtl/macros.f

TEST_TARGETS :=
LINT_TOPS := bfec_top

.PHONY: all lint test elab clean test-run formal mutants
all: lint test elab

# Unit benches, the reference model and top-level tests add themselves to TEST_TARGETS.
include $(sort $(wildcard dv/*/unit.mk dv/units/*/unit.mk))

# LINT
lint:
	@set -e; for top in $(LINT_TOPS); do \
	  echo "lint: verilator $$top"; \
	  verilator --lint-only -Wall rtl/lint/verilator.vlt -f $(MACRO_F) -f $(RTL_F) --top-module $$top; \
	  echo "lint: slang $$top"; \
	  slang -q --top $$top -f $(MACRO_F) -f $(RTL_F); \
	done

# ELABORATION
elab:
	$(call elab_run,bfec_top,$(RTL_F))

# TESTS
test:
	@rm -rf $(BUILD)/results; mkdir -p $(BUILD)/results
	@$(MAKE) --no-print-directory -k test-run || true
	@dv/scripts/summary.sh

test-run: $(TEST_TARGETS)

# FORMAL PROOFS AND MUTANTS
formal: formal-framer formal-window

mutants:
	dv/mutants/run.sh

clean:
	rm -rf $(BUILD)
include tools/flow.mk
