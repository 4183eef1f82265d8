# INNER DECODER
LDPC_BENCH := -f rtl/macros.f -f rtl/common.f -f rtl/ldpc/ldpc.f dv/units/ldpc/tb_ldpc.sv
LDPC_WORDS := 4000

# $(call ldpc_bench,CASE,SEED,ARGS)
ldpc_bench = $(call sim_run,tb_ldpc,$(2),$(LDPC_BENCH) $(call sim_dpi,$(MODEL_SO)) +case=$(1) $(3))

.PHONY: test-ldpc-pkg test-ldpc-random test-ldpc-awgn test-ldpc-sat test-ldpc-zero test-ldpc-reduced

test-ldpc-pkg:
	@$(RUN) ldpc-pkg $(call sim_run,tb_ldpc_pkg,1,-f rtl/common.f dv/units/ldpc/tb_ldpc_pkg.sv)

# The random case also starts the decoder from a random flop state.
test-ldpc-random: $(MODEL_SO)
	@$(RUN) ldpc-random $(call ldpc_bench,random,1,+words=$(LDPC_WORDS) $(call sim_random_state,7,bfec_ldpc_dec))

test-ldpc-awgn: $(MODEL_SO)
	@$(RUN) ldpc-awgn $(call ldpc_bench,awgn,2,+words=$(LDPC_WORDS))

test-ldpc-sat: $(MODEL_SO)
	@$(RUN) ldpc-sat $(call ldpc_bench,sat,3,+words=$(LDPC_WORDS))

test-ldpc-zero: $(MODEL_SO)
	@$(RUN) ldpc-zero $(call ldpc_bench,zero,4,+words=500)

# The reduced-size build that layout takes, one codeword a cycle.
test-ldpc-reduced: $(MODEL_SO)
	@$(RUN) ldpc-reduced $(call sim_run,tb_ldpc_one,5,$(LDPC_BENCH) dv/units/ldpc/tb_ldpc_one.sv \
	  $(call sim_dpi,$(MODEL_SO)) +case=awgn +words=2000)

TEST_TARGETS += test-ldpc-pkg test-ldpc-random test-ldpc-awgn test-ldpc-sat test-ldpc-zero \
  test-ldpc-reduced
