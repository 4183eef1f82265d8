# TOP-LEVEL TESTS
# Each case runs the testbench of dv/tb with the model over DPI for the transmitter, channel and
# receiver, and in the loopback cases the design's own transmit path.
# TOP_LONG_FRAMES sets the frame count of the long throughput runs (full-rate, bp-full,
# bp-937); the suite runs 40, and the 100+ frame runs of the test plan use 110. TOP_ARGS passes
# debug plusargs, for example TOP_ARGS=+trace_window.

TOP_TB_F := dv/tb/tb.f
TOP_TB_SRC := $(wildcard dv/tb/*.sv) $(TOP_TB_F)
MODEL_SO ?= $(BUILD)/model/libbfec_model.so
TOP_LONG_FRAMES ?= 40
TOP_ARGS ?=
TOP_BUILD := $(BUILD)/top
TOP_TB_SO := $(TOP_BUILD)/libbfec_tb.so

$(TOP_TB_SO): dv/tb/bfec_tb.c $(MODEL_SO) $(MODEL_DIR)/bfec_model.h
	@mkdir -p $(TOP_BUILD)
	gcc $(MODEL_CFLAGS) -I$(MODEL_DIR) -shared -o $@ $< $(MODEL_LINK)

# $(call top_test,CASE,SEED)
define top_test
.PHONY: test-top-$(1)
test-top-$(1): $(MODEL_SO) $(TOP_TB_SO) $(TOP_TB_SRC)
	@$$(RUN) top-$(1) $$(call sim_run,bfec_tb,$(2),-f $(TOP_TB_F) $$(call sim_dpi,$(MODEL_SO)) \
	  $$(call sim_dpi,$(TOP_TB_SO)) \
	  $$(call sim_random_state,$(2),bfec_top) +test=$(1) +long_frames=$(TOP_LONG_FRAMES) $$(TOP_ARGS))
TEST_TARGETS += test-top-$(1)
endef

TOP_CASES := noise-free:11 awgn-1e3:12 awgn-5e3:13 awgn-1e2:14 gaps-random:15 \
  full-rate:21 bp-full:22 bp-937:23 duty-874:24 pass-budget:25 gap-invariance:26 \
  slip:31 burst-rows:32 los-relock:33 crossing-decodes:34 align-like:35 \
  los-midframe:41 outer-burst:42 circulant-bursts:43 \
  first-codeword-burst:51 circulant-burst:52 start-field-burst:53 row-burst:54 \
  counters:61 apb-access:62 rx-disable:63 reset-midtraffic:64 irq-loss:65 rx-abort:66 \
  loopback:71 loopback-awgn:72 tx-restart:73 tx-align-like:74 tx-cut:75
TOP_CASES += reset-one-cycle:67 ber-step:68 x-start:69 tx-counters:76 tx-reset:77
TOP_CASES += gaps-one-cycle:27 gaps-edges:28 gaps-edges-split:29 reset-gap:70 rx-enable-gap:78
TOP_CASES += erasure-places:36 listed-errors:37 stream-switch:38 stream-switch-lock0:39
TOP_CASES += awgn-5e2-frames:16

$(foreach case,$(TOP_CASES),$(eval $(call top_test,$(word 1,$(subst :, ,$(case))),$(word 2,$(subst :, ,$(case))))))

# Every flop and RAM word of the design starts unknown in this case.
test-top-x-start: sim_random_state =
