# HANDOFF UNIT BENCH
HANDOFF_FILES := -f $(MACRO_F) -f rtl/common.f -f rtl/handoff/handoff.f dv/units/handoff/tb_handoff.sv
HANDOFF_CASES := full gaps burst start reset relock

# $(call handoff_run,CASE,SEED,EXTRA)
handoff_run = $(RUN) handoff-$(1) $(call sim_run,tb_handoff,$(2),$(HANDOFF_FILES) \
  $(call sim_dpi,$(MODEL_SO)) +CASE=$(1) $(3))

.PHONY: $(addprefix test-handoff-,$(HANDOFF_CASES))

test-handoff-full: $(MODEL_SO)
	@$(call handoff_run,full,1)

test-handoff-gaps: $(MODEL_SO)
	@$(call handoff_run,gaps,2)

test-handoff-burst: $(MODEL_SO)
	@$(call handoff_run,burst,3)

test-handoff-start: $(MODEL_SO)
	@$(call handoff_run,start,4)

test-handoff-reset: $(MODEL_SO)
	@$(call handoff_run,reset,5,$(call sim_random_state,5,bfec_handoff))

test-handoff-relock: $(MODEL_SO)
	@$(call handoff_run,relock,6)

TEST_TARGETS += $(addprefix test-handoff-,$(HANDOFF_CASES))
