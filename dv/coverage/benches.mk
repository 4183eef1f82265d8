# BENCH OPTIONS AND ORDER
# Read by the coverage runner's sub-make after the Makefile, once every fragment has added its
# cases.
define cov_bench
$(call cov_cases,$(1)): export COV_OPT := $(or $(COV_OPT_$(1)),$(COV_OPT))
$(call cov_cases,$(1)): export COV_GROUPS := $(or $(COV_GROUPS_$(1)),8)
endef

$(foreach unit,$(COV_ALL_UNITS),$(if $(call cov_cases,$(unit)),$(eval $(call cov_bench,$(unit)))))

include $(COV_BUILD)/order.mk
