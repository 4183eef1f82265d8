FRAMER_DIR := dv/units/framer
FRAMER_BUILD := $(BUILD)/framer
FRAMER_SO := $(FRAMER_BUILD)/libframer_tb.so
FRAMER_SRC := -f rtl/macros.f -f rtl/common.f -f rtl/framer/framer.f \
  dv/formal/framer/bfec_framer_lock_props.sv $(FRAMER_DIR)/tb_framer.sv

$(FRAMER_SO): $(FRAMER_DIR)/framer_tb.c
	@mkdir -p $(FRAMER_BUILD)
	$(CC) $(CC_FLAGS) -shared -o $@ $<

# $(call framer_case,CASE,SEED,EXTRA): one bench run.
define framer_case
.PHONY: test-framer-$(1)
test-framer-$(1): $(FRAMER_SO)
	@$(RUN) framer-$(1) $(call sim_run,tb_framer,$(2),$(FRAMER_SRC) $(call sim_dpi,$(FRAMER_SO)) +TEST=$(1) +SEED=$(2) $(3))
TEST_TARGETS += test-framer-$(1)
endef

$(eval $(call framer_case,lock,11,$(call sim_random_state,11,bfec_framer)))
$(eval $(call framer_case,hold,12,))
$(eval $(call framer_case,inverted,13,))
$(eval $(call framer_case,slip,14,))
$(eval $(call framer_case,burst,15,))
$(eval $(call framer_case,los,16,))
$(eval $(call framer_case,fake,17,))
$(eval $(call framer_case,limits,18,))
$(eval $(call framer_case,random,19,$(call sim_random_state,19,bfec_framer)))

# FORMAL
# The lock state machine, unbounded (PDR): at a frame of four words with a 3-bit offset
# in seconds, and at full size (256 words, 11-bit offset) in a few minutes.
FRAMER_SBY := dv/formal/framer/framer_lock.sby

.PHONY: formal-framer formal-framer-small formal-framer-full
formal-framer: formal-framer-small formal-framer-full

formal-framer-small formal-framer-full: formal-framer-%:
	@mkdir -p $(FRAMER_BUILD)
	sby -f -d $(FRAMER_BUILD)/formal_$* $(FRAMER_SBY) $*
