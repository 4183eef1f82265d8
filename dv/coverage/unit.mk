# COVERAGE
# Line and branch coverage of the RTL under Verilator. A sub-make runs the test targets of
# the unit fragments with RUN and the simulator macros replaced by the coverage runner, so
# every case keeps its own seed, file lists, DPI libraries and plusargs.
COV_BUILD := $(BUILD)/cov
COV_BENCHES := top framer ldpc window handoff bch outer out regs tx
COV_UNITS ?= $(COV_BENCHES)
# The header check runs no simulation, and x-start checks that the control outputs start
# unknown, which a two-state simulator cannot show.
COV_SKIP := test-regs-header test-top-x-start
COV_CASES ?=
COV_TARGET := 90
COV_EXCLUDE := dv/coverage/exclusions.txt

# One job per core, and at most one per 4 GB of available memory, because the largest
# compiler process of a bench build takes 3.9 GB. Builds and cases share these jobs.
COV_JOB_KB := 4194304
ifndef COV_JOBS
COV_JOBS := $(shell awk -v cores=$$(nproc) '/^MemAvailable:/ { jobs = int($$2 / $(COV_JOB_KB)); \
  if (jobs > cores) jobs = cores; if (jobs < 1) jobs = 1; print jobs }' /proc/meminfo)
endif

# Cases simulated at once, within the jobs above. A lower count leaves room for other work
# on a shared machine.
COV_RUN_JOBS ?= $(COV_JOBS)

# Benches compile unoptimized, which halves their build and leaves every unit case but the
# framer's under a minute of CPU time. At -O1 gcc took 10 minutes on the inner decoder (158 MB of C++) and 19 on
# the window, whose DPI copy-back of a whole block is one statement per bit. The framer's
# hold case runs 1,000 frames, so that bench keeps -O1.
COV_OPT := -O0
COV_OPT_framer := -O1

# The top-level testbench makes about 250 MB of C++. In eight groups one gcc process took
# over 8 GB, so it is compiled in sixteen.
COV_GROUPS_top := 16

cov_cases = $(filter-out $(COV_SKIP),$(filter $(or $(COV_CASES),%),$(filter test-$(1)-%,$(TEST_TARGETS))))
cov_all_cases = $(foreach unit,$(1),$(call cov_cases,$(unit)))

COV_VARS = COV_BUILD=$(COV_BUILD) COV_RUN_JOBS=$(COV_RUN_JOBS) RUN=dv/coverage/run_case.sh \
  'sim_run=--sim $$(1) $$(2) $$(3)' 'sim_dpi=$$(1)' 'sim_random_state=+verilator+rand+reset+2'
COV_MAKE = $(MAKE) --no-print-directory -k -j$(COV_JOBS) -f Makefile -f dv/coverage/benches.mk $(COV_VARS)

# $(call cov_run,CASES)
# A dry run gives the testbench of every case. The first case of each testbench builds it and
# the other cases of that testbench wait for it, so that no job sits on the build lock. The
# libraries the cases need are built first, with a runner that does nothing, and the cases
# that build go ahead of the others, the top level's first.
cov_run = mkdir -p $(COV_BUILD) && \
  $(MAKE) --no-print-directory -n $(COV_VARS) $(1) | awk '$$1 ~ /run_case\.sh$$/ && $$3 == "--sim" { \
    if ($$4 in first) print "test-" $$2 ": test-" first[$$4]; \
    else { first[$$4] = $$2; builders = builders " test-" $$2 } } \
    END { print "COV_BUILDERS :=" builders }' >$(COV_BUILD)/order.mk && \
  $(COV_MAKE) RUN=true $(1) && \
  $(COV_MAKE) $$(sed -n 's/^COV_BUILDERS :=//p' $(COV_BUILD)/order.mk) $(1)

COV_ALL_UNITS := $(sort $(COV_BENCHES) $(COV_UNITS))

.PHONY: coverage coverage-report $(addprefix coverage-,$(COV_ALL_UNITS))

# RUNS
coverage:
	@rm -rf $(COV_BUILD)/results $(COV_BUILD)/dat $(COV_BUILD)/times $(COV_BUILD)/cpu \
	  $(COV_BUILD)/obj/*.failed
	@mkdir -p $(COV_BUILD)
	@echo "coverage: $(words $(call cov_all_cases,$(COV_UNITS))) cases, $(COV_JOBS) jobs"
	@start=$$(date +%s); \
	$(call cov_run,$(call cov_all_cases,$(COV_UNITS))) || true; \
	echo $$(($$(date +%s) - start)) >$(COV_BUILD)/wall_seconds
	@$(MAKE) --no-print-directory coverage-report

$(addprefix coverage-,$(COV_ALL_UNITS)): coverage-%:
	@echo "coverage: $* ($(words $(call cov_cases,$*)) cases, $(COV_JOBS) jobs)"
	@$(call cov_run,$(call cov_cases,$*))

coverage-report:
	@python3 dv/coverage/report.py --build $(COV_BUILD) --exclude $(COV_EXCLUDE) \
	  --target $(COV_TARGET) --units $(COV_UNITS) --known dv/known_failures.txt
