# Receive output stage unit bench.
OUT_BUILD := $(BUILD)/out
OUT_TB_SO := $(OUT_BUILD)/libtb_rx_out.so
OUT_FILES := -f $(MACRO_F) -f rtl/common.f -f rtl/out/out.f dv/units/out/tb_rx_out.sv
OUT_CASES := basic errors first drop boundary backpressure sustain fullrate random rxen reset

$(OUT_TB_SO): dv/units/out/tb_rx_out.c $(MODEL_SO) $(MODEL_DIR)/bfec_model.h
	@mkdir -p $(OUT_BUILD)
	gcc $(MODEL_CFLAGS) -I$(MODEL_DIR) -shared -o $@ $< $(MODEL_LINK)

# $(call out_run,CASE,SEED,EXTRA)
out_run = $(RUN) out-$(1) $(call sim_run,tb_rx_out,$(2),$(OUT_FILES) \
  $(call sim_dpi,$(MODEL_SO)) $(call sim_dpi,$(OUT_TB_SO)) +CASE=$(1) $(3))

.PHONY: $(addprefix test-out-,$(OUT_CASES))

test-out-basic: $(OUT_TB_SO)
	@$(call out_run,basic,1)

test-out-errors: $(OUT_TB_SO)
	@$(call out_run,errors,2)

test-out-first: $(OUT_TB_SO)
	@$(call out_run,first,3)

test-out-drop: $(OUT_TB_SO)
	@$(call out_run,drop,4)

test-out-boundary: $(OUT_TB_SO)
	@$(call out_run,boundary,9)

test-out-backpressure: $(OUT_TB_SO)
	@$(call out_run,backpressure,5)

test-out-sustain: $(OUT_TB_SO)
	@$(call out_run,sustain,10)

test-out-fullrate: $(OUT_TB_SO)
	@$(call out_run,fullrate,11)

test-out-random: $(OUT_TB_SO)
	@$(call out_run,random,6)

test-out-rxen: $(OUT_TB_SO)
	@$(call out_run,rxen,7)

test-out-reset: $(OUT_TB_SO)
	@$(call out_run,reset,8,$(call sim_random_state,8,bfec_rx_out))

TEST_TARGETS += $(addprefix test-out-,$(OUT_CASES))
