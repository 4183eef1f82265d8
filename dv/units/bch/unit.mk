# COMPONENT DECODER
BCH_SIM_FILES := -f rtl/common.f -f rtl/bch/bch.f dv/units/bch/bfec_bch_tb.sv $(call sim_dpi,$(MODEL_SO))

# $(call bch_test,CASE,SEED,PLUSARGS)
define bch_test
.PHONY: test-bch-$(1)
test-bch-$(1): $(MODEL_SO)
	@$(RUN) bch-$(1) $(call sim_run,bfec_bch_tb,$(2),$(BCH_SIM_FILES) +case=$(1) $(3))
TEST_TARGETS += test-bch-$(1)
endef

$(eval $(call bch_test,correctable,11,))
$(eval $(call bch_test,beyond,12,))
$(eval $(call bch_test,random,13,))
$(eval $(call bch_test,flow,14,+gap=30 $(call sim_random_state,14,bfec_bch_dec)))
