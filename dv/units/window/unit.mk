# STAIRCASE WINDOW UNIT BENCH
WINDOW_BUILD := $(BUILD)/window
WINDOW_TB_SO := $(WINDOW_BUILD)/libtb_window.so
WINDOW_FILES := -f $(MACRO_F) -f rtl/common.f -f rtl/bch/bch.f -f rtl/window/window.f \
  dv/formal/window/commit_sva.sv dv/units/window/tb_window.sv
WINDOW_CASES := clean correct fullrate stall veto burst shared staged queuefull tiles storm streams relock relock-sliding gaps reset pressure \
  reset-midpass reset-commit reset-newblock stale-edges refuse-empty refuse-leader refuse-five \
  pressure-random

$(WINDOW_TB_SO): dv/units/window/tb_window.c $(MODEL_SO) $(MODEL_HDR)
	@mkdir -p $(WINDOW_BUILD)
	gcc $(CC_FLAGS) -shared -I$(MODEL_DIR) -o $@ $< $(MODEL_LINK)

# $(call window_run,CASE,SEED,EXTRA)
window_run = $(RUN) window-$(1) $(call sim_run,tb_window,$(2),$(WINDOW_FILES) \
  $(call sim_dpi,$(MODEL_SO)) $(call sim_dpi,$(WINDOW_TB_SO)) +case=$(1) $(3))

define window_test
.PHONY: test-window-$(1)
test-window-$(1): $(MODEL_SO) $(WINDOW_TB_SO)
	@$$(call window_run,$(1),$(2),$(3))
TEST_TARGETS += test-window-$(1)
endef

$(eval $(call window_test,clean,1))
$(eval $(call window_test,correct,2))
$(eval $(call window_test,fullrate,3))
$(eval $(call window_test,stall,4))
$(eval $(call window_test,veto,5))
$(eval $(call window_test,burst,6))
$(eval $(call window_test,shared,7))
$(eval $(call window_test,tiles,8))
$(eval $(call window_test,storm,9))
$(eval $(call window_test,streams,10))
$(eval $(call window_test,gaps,11))
$(eval $(call window_test,reset,12,$(call sim_random_state,12,bfec_sc_window)))
$(eval $(call window_test,pressure,13))
$(eval $(call window_test,staged,14))
$(eval $(call window_test,queuefull,15))
$(eval $(call window_test,reset-midpass,16,$(call sim_random_state,16,bfec_sc_window)))
$(eval $(call window_test,reset-commit,17,$(call sim_random_state,17,bfec_sc_window)))
$(eval $(call window_test,reset-newblock,18,$(call sim_random_state,18,bfec_sc_window)))
$(eval $(call window_test,stale-edges,19))
$(eval $(call window_test,refuse-empty,20))
$(eval $(call window_test,refuse-leader,21))
$(eval $(call window_test,pressure-random,22))
$(eval $(call window_test,refuse-five,23))
$(eval $(call window_test,relock,24))
$(eval $(call window_test,relock-sliding,25))

# The proof harness of the delta queue, run in the simulator with random deltas.
DQ_PROPS_FILES := rtl/common/bfec_pkg.sv rtl/common/bfec_gf_pkg.sv rtl/window/bfec_sc_win_pkg.sv \
  rtl/window/bfec_sc_win_dq.sv dv/formal/window/dq_props.sv dv/formal/window/tb_dq_props.sv

.PHONY: test-window-dqprops
test-window-dqprops:
	@$(RUN) window-dqprops $(call sim_run,tb_dq_props,12,$(DQ_PROPS_FILES))
TEST_TARGETS += test-window-dqprops

# FORMAL
# Unbounded proof (property-directed reachability) of the delta queue's lost-update freedom, and
# the commit stages with tracker and queues at a small size, bounded at 8 cycles from reset
# because property-directed reachability did not close on them. The prove task of commit.sby is
# kept for longer runs outside CI.
.PHONY: formal-window
formal-window:
	@mkdir -p $(WINDOW_BUILD)
	sby -f dv/formal/window/window.sby -d $(WINDOW_BUILD)/formal prove
	sby -f dv/formal/window/commit.sby -d $(WINDOW_BUILD)/formal_commit bmc
