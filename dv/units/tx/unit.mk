# TRANSMIT PATH
TX_BUILD := $(BUILD)/tx
TX_TB_SO := $(TX_BUILD)/libtb_tx.so
TX_FILES := -f $(MACRO_F) -f rtl/common.f -f rtl/tx/tx.f dv/units/tx/tb_tx.sv
TX_CASES := full gaps ready random length txen reset cut

$(TX_TB_SO): dv/units/tx/tb_tx.c $(MODEL_SO) $(MODEL_DIR)/bfec_model.h
	@mkdir -p $(TX_BUILD)
	gcc $(MODEL_CFLAGS) -I$(MODEL_DIR) -shared -o $@ $< $(MODEL_LINK)

# $(call tx_run,CASE,SEED,EXTRA)
tx_run = $(RUN) tx-$(1) $(call sim_run,tb_tx,$(2),$(TX_FILES) \
  $(call sim_dpi,$(MODEL_SO)) $(call sim_dpi,$(TX_TB_SO)) +CASE=$(1) $(3))

.PHONY: $(addprefix test-tx-,$(TX_CASES))

test-tx-full: $(TX_TB_SO)
	@$(call tx_run,full,1)

test-tx-gaps: $(TX_TB_SO)
	@$(call tx_run,gaps,2)

test-tx-ready: $(TX_TB_SO)
	@$(call tx_run,ready,3)

test-tx-random: $(TX_TB_SO)
	@$(call tx_run,random,4)

test-tx-length: $(TX_TB_SO)
	@$(call tx_run,length,5)

test-tx-txen: $(TX_TB_SO)
	@$(call tx_run,txen,6)

test-tx-reset: $(TX_TB_SO)
	@$(call tx_run,reset,7,$(call sim_random_state,7,bfec_tx))

test-tx-cut: $(TX_TB_SO)
	@$(call tx_run,cut,8)

TEST_TARGETS += $(addprefix test-tx-,$(TX_CASES))
