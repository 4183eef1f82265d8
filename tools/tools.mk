# Commands of the simulator, synthesis, router and equivalence checker.
# Everything outside tools/ reaches them through the variables and macros below.

SIM := poppy sim
SIM_FLAGS := --timescale 1ns/1ps

# $(call sim_run,TOP,SEED,ARGS): compile and run a testbench from the repository root.
# A failed assertion, $error or $fatal ends the run with a non-zero exit. sim_check.sh also
# fails a run whose log holds an error line, because the simulator has exited 0 after a failed
# assertion when it runs with a random start state.
sim_run = tools/sim_check.sh $(SIM) $(SIM_FLAGS) --top $(1) --seed $(2) $(3)

# Random initial state of the flops below MODULE.
sim_random_state = --two-state=random:$(1) --two-state-module $(2)

# DPI library argument for a shared object built by the Makefile.
sim_dpi = -sv_lib $(1)

ELAB := gatesyn lint
ELAB_FLAGS := --rules chip --no-latches

# $(call elab_run,TOP,FILELIST): read the design and refuse latches, loops,
# undriven and multiply driven nets.
elab_run = $(ELAB) --top $(1) $(ELAB_FLAGS) --ours rtl/macros/fakeram7_64x256.sv \
  --ours rtl/macros/fakeram7_256x256.sv -f $(2)
