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

# PORT TIMES
# Latest input and output arrivals of a routed block at the slow corner, read from the flow's
# final DEF, constraints and extracted wires. PORT_TIMES_PNR_BUILD may name the layout
# folder of another build.
PORT_TIMES_PNR_BUILD ?= $(PNR_BUILD)
PORT_TIMES_THREADS ?= 2
PORT_TIMES_LEFS := $(ASAP7)/lef/asap7_tech_1x_201209.lef $(ASAP7)/lef/asap7sc7p5t_28_R_1x_220121a.lef \
  $(ASAP7)/lef/fakeram7_64x256.lef $(ASAP7)/lef/fakeram7_256x256.lef
port_times_results = $(PORT_TIMES_PNR_BUILD)/$(1)/results/asap7/$(1)/base

.PHONY: $(addprefix port-times-,$(SYN_BLOCKS))
$(addprefix port-times-,$(SYN_BLOCKS)): port-times-%:
	mkdir -p $(PNR_BUILD)/$*
	PORT_TIMES_LEFS='$(PORT_TIMES_LEFS)' PORT_TIMES_LIBS='$(ASAP7_SS_LIBS) $(ASAP7_MACRO_LIBS)' \
	  PORT_TIMES_RESULTS='$(call port_times_results,$*)' \
	  openroad -exit -no_init -threads $(PORT_TIMES_THREADS) syn/port_times.tcl > $(PNR_BUILD)/$*/port_times.log 2>&1; \
	  rc=$$?; sed -n '/^PORT TIMES AT WC/,$$p' $(PNR_BUILD)/$*/port_times.log > $(PNR_BUILD)/$*/port_times.txt; \
	  sed -n '/^BUSES, WORST BIT/,$$p' $(PNR_BUILD)/$*/port_times.txt; \
	  [ $$rc -eq 0 ] && grep -q '^ports_timed [1-9]' $(PNR_BUILD)/$*/port_times.txt
