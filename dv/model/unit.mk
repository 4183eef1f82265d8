# REFERENCE MODEL
MODEL_DIR := dv/model
MODEL_BUILD := $(BUILD)/model
MODEL_SO := $(MODEL_BUILD)/libbfec_model.so
MODEL_SRC := $(addprefix $(MODEL_DIR)/,bfec_bch.c bfec_ldpc.c bfec_tx.c bfec_chan.c bfec_window.c \
  bfec_window_exact.c bfec_rx.c bfec_float.c)
MODEL_HDR := $(MODEL_DIR)/bfec_model.h $(MODEL_DIR)/bfec_internal.h
MODEL_CFLAGS := -O2 -fPIC -Wall -Wextra -std=gnu11
MODEL_LINK := -L$(MODEL_BUILD) -Wl,-rpath,$(abspath $(MODEL_BUILD)) -lbfec_model -lm
MODEL_JOBS ?= $(shell nproc)

$(MODEL_SO): $(MODEL_SRC) $(MODEL_HDR)
	@mkdir -p $(MODEL_BUILD)
	gcc $(MODEL_CFLAGS) -shared -o $@ $(MODEL_SRC) -lm

$(MODEL_BUILD)/bfec_selftest: $(MODEL_DIR)/selftest.c $(MODEL_DIR)/bfec_check.h $(MODEL_SO)
	gcc $(MODEL_CFLAGS) -o $@ $< $(MODEL_LINK)

$(MODEL_BUILD)/bfec_rxtest: $(MODEL_DIR)/rxtest.c $(MODEL_DIR)/bfec_check.h $(MODEL_SO)
	gcc $(MODEL_CFLAGS) -o $@ $< $(MODEL_LINK)

$(MODEL_BUILD)/bfec_wintest: $(MODEL_DIR)/wintest.c $(MODEL_DIR)/bfec_check.h $(MODEL_SO)
	gcc $(MODEL_CFLAGS) -o $@ $< $(MODEL_LINK)

$(MODEL_BUILD)/bfec_bursttest: $(MODEL_DIR)/bursttest.c $(MODEL_DIR)/bfec_check.h $(MODEL_SO)
	gcc $(MODEL_CFLAGS) -o $@ $< $(MODEL_LINK)

$(MODEL_BUILD)/bfec_perf: $(MODEL_DIR)/perf.c $(MODEL_DIR)/bfec_jobs.h $(MODEL_SO)
	gcc $(MODEL_CFLAGS) -o $@ $< $(MODEL_LINK)

$(MODEL_BUILD)/bfec_refusals: $(MODEL_DIR)/refusals.c $(MODEL_DIR)/bfec_jobs.h $(MODEL_SO)
	gcc $(MODEL_CFLAGS) -o $@ $< $(MODEL_LINK)

MODEL_VENV := $(MODEL_BUILD)/venv
MODEL_PYTHON := $(MODEL_VENV)/bin/python

$(MODEL_VENV)/installed: $(MODEL_DIR)/requirements.txt
	@mkdir -p $(MODEL_BUILD)
	python3 -m venv $(MODEL_VENV)
	$(MODEL_PYTHON) -m pip install -q -r $<
	touch $@

.PHONY: model perf perf-refusals test-model-selftest test-model-rx test-model-window test-model-burst test-model-galois test-model-galois-staircase \
  test-model-galois-outer test-model-perf-short test-model-perf-burst
model: $(MODEL_SO)

test-model-selftest: $(MODEL_BUILD)/bfec_selftest
	@$(RUN) model-selftest $(MODEL_BUILD)/bfec_selftest

test-model-rx: $(MODEL_BUILD)/bfec_rxtest
	@$(RUN) model-rx $(MODEL_BUILD)/bfec_rxtest

test-model-window: $(MODEL_BUILD)/bfec_wintest
	@$(RUN) model-window $(MODEL_BUILD)/bfec_wintest

# Share of AWGN codewords that the burst rule marks, and every burst of 10 to 600 saturated LLRs at
# every start position within a codeword.
test-model-burst: $(MODEL_BUILD)/bfec_bursttest
	@$(RUN) model-burst $(MODEL_BUILD)/bfec_bursttest

# The galois decoders take about 0.1 s per staircase and 0.7 s per outer pattern, so the two codes
# run as separate tests to keep each under a minute.
test-model-galois-staircase: $(MODEL_SO) $(MODEL_VENV)/installed
	@$(RUN) model-galois-staircase $(MODEL_PYTHON) $(MODEL_DIR)/check_galois.py $(MODEL_SO) staircase

test-model-galois-outer: $(MODEL_SO) $(MODEL_VENV)/installed
	@$(RUN) model-galois-outer $(MODEL_PYTHON) $(MODEL_DIR)/check_galois.py $(MODEL_SO) outer

test-model-galois: test-model-galois-staircase test-model-galois-outer

# Short runs of the performance code path: clean output at pre-FEC BER 1e-2, and no silent
# failure under bursts and erasures.
test-model-perf-short: $(MODEL_BUILD)/bfec_perf
	@$(RUN) model-perf-short $(MODEL_BUILD)/bfec_perf -P -n 24 -j $(MODEL_JOBS) -c 0 -t 0 1e-2

test-model-perf-burst: $(MODEL_BUILD)/bfec_perf
	@$(RUN) model-perf-burst $(MODEL_BUILD)/bfec_perf -P -F -i -n 24 -j $(MODEL_JOBS) -c 0 5e-3

TEST_TARGETS += test-model-selftest test-model-rx test-model-window test-model-burst test-model-galois-staircase test-model-galois-outer \
  test-model-perf-short test-model-perf-burst

# PERFORMANCE: 820 frames (2 x 10^8 payload bits) per point, outside the regular suite
PERF_SNR := 3.56 3.59 3.62 3.65 3.68 3.71 3.74 3.77

perf: $(MODEL_BUILD)/bfec_perf
	@mkdir -p $(MODEL_BUILD)
	set -o pipefail; $(MODEL_BUILD)/bfec_perf -j $(MODEL_JOBS) -e $(PERF_SNR) | tee $(MODEL_BUILD)/perf-waterfall.txt
	set -o pipefail; $(MODEL_BUILD)/bfec_perf -j $(MODEL_JOBS) -c 0 1e-2 | tee $(MODEL_BUILD)/perf-1e2.txt
	set -o pipefail; $(MODEL_BUILD)/bfec_perf -j $(MODEL_JOBS) -i -c 0 5e-3 1e-2 | tee $(MODEL_BUILD)/perf-impaired.txt

# REFUSALS: the same AWGN frames through the window with and without the refusal rule, outside the
# regular suite. The job count sets the streams and seeds, so figures are quoted with MODEL_JOBS=2.
REFUSAL_FRAMES ?= 7000
REFUSAL_POINTS := 1e-2 5e-3 1.4e-2

perf-refusals: $(MODEL_BUILD)/bfec_refusals
	set -o pipefail; $(MODEL_BUILD)/bfec_refusals -j $(MODEL_JOBS) -n $(REFUSAL_FRAMES) $(REFUSAL_POINTS) \
	  | tee $(MODEL_BUILD)/perf-refusals.txt
