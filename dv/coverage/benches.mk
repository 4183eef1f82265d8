# BENCH ORDER
# Read after the Makefile by the coverage runner's sub-make, once every fragment has added its
# cases. The first case of a bench builds it and the others start after it, so that no job
# sits on the build lock. Builds do not go through a make of their own, because two such
# makes would build a shared prerequisite (the model library) at the same time.
define cov_bench
$(wordlist 2,$(words $(call cov_cases,$(1))),$(call cov_cases,$(1))): $(firstword $(call cov_cases,$(1)))
$(call cov_cases,$(1)): export COV_OPT := $(or $(COV_OPT_$(1)),$(COV_OPT))
$(call cov_cases,$(1)): export COV_GROUPS := $(or $(COV_GROUPS_$(1)),8)
endef

$(foreach unit,$(COV_ALL_UNITS),$(if $(call cov_cases,$(unit)),$(eval $(call cov_bench,$(unit)))))
