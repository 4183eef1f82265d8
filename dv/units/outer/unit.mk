# OUTER DECODER
OUTER_SIM_FILES := -f rtl/common.f -f rtl/outer/outer.f dv/units/outer/bfec_outer_tb.sv \
  $(call sim_dpi,$(MODEL_SO))

# $(call outer_test,CASE,SEED,PLUSARGS)
define outer_test
.PHONY: test-outer-$(1)
test-outer-$(1): $(MODEL_SO)
	@$(RUN) outer-$(1) $(call sim_run,bfec_outer_tb,$(2),$(OUTER_SIM_FILES) +case=$(1) $(3))
TEST_TARGETS += test-outer-$(1)
endef

$(eval $(call outer_test,correctable,21,+blocks=12))
$(eval $(call outer_test,beyond,22,+blocks=40))
$(eval $(call outer_test,dense,23,+blocks=16))
$(eval $(call outer_test,flow,24,+blocks=12 +gap=15 $(call sim_random_state,24,bfec_outer_dec)))
$(eval $(call outer_test,long-locator,25,+blocks=4))
