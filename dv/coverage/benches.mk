# BENCH BUILDS
# Read after the Makefile by the coverage runner's sub-make, once every fragment has added its
# cases. Each case waits for a build of its bench, made by running the bench's first case in
# build mode, so that no job sits on the build lock. The top level comes first in
# COV_BENCHES because its build is the longest.
define cov_bench
.PHONY: cov-build-$(1)
cov-build-$(1):
	+@COV_MODE=build $$(MAKE) --no-print-directory $(firstword $(call cov_cases,$(1)))
$(call cov_cases,$(1)): cov-build-$(1)
$(call cov_cases,$(1)) cov-build-$(1): export COV_OPT := $(or $(COV_OPT_$(1)),$(COV_OPT))
$(call cov_cases,$(1)) cov-build-$(1): export COV_GROUPS := $(or $(COV_GROUPS_$(1)),8)
endef

$(foreach unit,$(COV_ALL_UNITS),$(if $(call cov_cases,$(unit)),$(eval $(call cov_bench,$(unit)))))
