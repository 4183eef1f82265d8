# Synthesis, layout and equivalence targets: included by the Makefile.

FLOW_HOME ?= /opt/orfs/flow
ASAP7 := $(FLOW_HOME)/platforms/asap7
ASAP7_LIB := $(ASAP7)/lib/NLDM

SYN_BUILD := $(abspath $(BUILD))/syn
PNR_BUILD := $(abspath $(BUILD))/pnr
SYN_SDC := syn/bfec.sdc
SYN_THREADS ?= 4

# RVT cells at the slow corner; the layout adds the fast corner through syn/config.mk
ASAP7_VT := RVT
ASAP7_SS_LIBS := $(ASAP7_LIB)/asap7sc7p5t_AO_$(ASAP7_VT)_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB)/asap7sc7p5t_INVBUF_$(ASAP7_VT)_SS_nldm_220122.lib.gz \
  $(ASAP7_LIB)/asap7sc7p5t_OA_$(ASAP7_VT)_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB)/asap7sc7p5t_SEQ_$(ASAP7_VT)_SS_nldm_220123.lib \
  $(ASAP7_LIB)/asap7sc7p5t_SIMPLE_$(ASAP7_VT)_SS_nldm_211120.lib.gz
ASAP7_MACRO_LIBS := $(ASAP7_LIB)/fakeram7_64x256.lib $(ASAP7_LIB)/fakeram7_256x256.lib
ASAP7_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
ASAP7_CELL_MODELS := $(wildcard $(ASAP7)/verilog/stdcell/*$(ASAP7_VT)*.v) $(ASAP7)/verilog/stdcell/empty.v

# Units that synthesis and the router take alone, by file list
SYN_UNITS := bfec_regs bfec_bch_dec bfec_outer_dec bfec_rx_out bfec_tx bfec_handoff \
  bfec_framer bfec_ldpc_dec bfec_sc_window
unit_dir_bfec_regs := regs
unit_dir_bfec_bch_dec := bch
unit_dir_bfec_outer_dec := outer
unit_dir_bfec_rx_out := out
unit_dir_bfec_tx := tx
unit_dir_bfec_handoff := handoff
unit_dir_bfec_framer := framer
unit_dir_bfec_ldpc_dec := ldpc
unit_dir_bfec_sc_window := window
# The window instantiates the component decoders, whose list it does not name.
unit_extra_bfec_sc_window := rtl/bch/bch.f
unit_filelists = rtl/common.f $(unit_extra_$(1)) rtl/$(unit_dir_$(1))/$(unit_dir_$(1)).f

# SYNTHESIS
# $(call gatesyn_run,TOP,FILELISTS,OUT)
gatesyn_run = mkdir -p $(3) && \
  SYN_TOP='$(1)' SYN_FILELISTS='$(2)' SYN_SDC='$(abspath $(SYN_SDC))' \
  SYN_LIBS='$(ASAP7_SS_LIBS) $(ASAP7_MACRO_LIBS)' SYN_DONT_USE='$(ASAP7_DONT_USE)' \
  SYN_OUT='$(3)' SYN_THREADS='$(SYN_THREADS)' TMPDIR=/tmp \
  /usr/bin/time -v gatesyn tools/synth.tcl > $(3)/synth.log 2>&1; \
  rc=$$?; grep -E 'FLOW-04[0-2]|PROOF-001|Maximum resident' $(3)/synth.log; exit $$rc

.PHONY: synth $(addprefix synth-,$(SYN_UNITS))
synth:
	$(call gatesyn_run,bfec_top,rtl/bfec.f,$(SYN_BUILD)/bfec_top)

$(addprefix synth-,$(SYN_UNITS)): synth-%:
	$(call gatesyn_run,$*,$(call unit_filelists,$*),$(SYN_BUILD)/$*)

# LAYOUT
# The stock flow runs with laypnr in place of openroad and takes the netlist above as it
# is. Naming the synthesis results with -o keeps the flow from building them again, so
# every layout starts from an empty folder.
LAYPNR := $(shell command -v laypnr)
PNR_CORES ?= 4
PNR_UNITS := bfec_regs bfec_bch_dec
pnr_results = $(PNR_BUILD)/$(1)/results/asap7/$(1)/base
pnr_reports = $(PNR_BUILD)/$(1)/reports/asap7/$(1)/base
pnr_flow = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(PNR_BUILD)/$(1) DESIGN_NAME=$(1) \
  SYNTH_NETLIST_FILES=$(SYN_BUILD)/$(1)/$(1).v OPENROAD_EXE=$(LAYPNR) NUM_CORES=$(PNR_CORES) \
  -o $(call pnr_results,$(1))/1_2_yosys.v -o $(call pnr_results,$(1))/1_2_yosys.sdc

# $(call pnr_run,UNIT): place, route, time both corners, then refuse a negative slack,
# an unrouted net or a router DRC violation.
define pnr_run
rm -rf $(PNR_BUILD)/$(1)
mkdir -p $(call pnr_results,$(1))
cp $(SYN_BUILD)/$(1)/$(1).v $(call pnr_results,$(1))/1_2_yosys.v
cp $(SYN_SDC) $(call pnr_results,$(1))/1_2_yosys.sdc
$(call pnr_flow,$(1)) finish > $(PNR_BUILD)/$(1)/flow.log 2>&1
$(call pnr_flow,$(1)) run RUN_SCRIPT=$(abspath syn/report_corners.tcl) \
  RUN_LOG_NAME_STEM=corners > $(PNR_BUILD)/$(1)/corners.log 2>&1
drc=$$(sed -n 's/.*Number of violations = \([0-9]*\).*/\1/p' \
    $(PNR_BUILD)/$(1)/logs/asap7/$(1)/base/5_2_route.log | tail -n 1); \
  echo "route_drc_violations $$drc" >> $(call pnr_reports,$(1))/corners.txt; \
  cat $(call pnr_reports,$(1))/corners.txt; \
  awk '/worst_slack_ps/ && $$4 < 0 { bad = 1 } /unrouted/ && $$4 != 0 { bad = 1 } \
    /route_drc_violations/ && $$2 != 0 { bad = 1 } END { exit bad }' \
    $(call pnr_reports,$(1))/corners.txt
endef

# EQUIVALENCE
# eqcheck refuses links and inputs in its own folder, so the inputs are copied one folder
# below the one it runs in. Only exit 0 is a pass.
EQ_WALL_S ?= 3600
comma := ,
quoted_list = [$(subst $(eval) ,$(comma) ,$(foreach word,$(1),'$(word)'))]
eq_dir = $(PNR_BUILD)/$(1)/eq

define eq_run
rm -rf $(call eq_dir,$(1))
mkdir -p $(call eq_dir,$(1))/in
cp $(call pnr_results,$(1))/6_final.v $(call eq_dir,$(1))/in/net.v
cp -r $(SYN_BUILD)/$(1)/stages $(call eq_dir,$(1))/in/stages
gatesyn ref --top $(1) $(addprefix --lib ,$(ASAP7_SS_LIBS) $(ASAP7_MACRO_LIBS)) \
  -o $(call eq_dir,$(1))/in/ref.v --findings $(call eq_dir,$(1))/in/ref.findings \
  $(addprefix -f ,$(call unit_filelists,$(1))) > $(call eq_dir,$(1))/ref.log 2>&1
printf '%s\n' \
  "input_paths:" \
  "  - ['in/ref.v', 'in/ref.v.boxes']" \
  "  - ['in/net.v', 'in/ref.v.boxes']" \
  "verilog_design1_top: '$(1)'" \
  "verilog_design2_top: '$(1)'" \
  "liberty_files: $(call quoted_list,$(ASAP7_SS_LIBS) $(ASAP7_MACRO_LIBS))" \
  "mode: replace" \
  "golden_x: free" \
  "coarse_cells: true" \
  "clock: ['i_clk']" \
  "hints: ['in/stages']" \
  "budget_wall_s: $(EQ_WALL_S)" \
  "report_json: 'report.json'" \
  "log_file: 'eq.log'" > $(call eq_dir,$(1))/job.yaml
cd $(call eq_dir,$(1)) && eqcheck --config job.yaml > run.log 2>&1; rc=$$?; \
  grep -h 'Verdict' run.log | cut -c 1-120; exit $$rc
endef

.PHONY: pnr $(addprefix pnr-,$(SYN_UNITS)) $(addprefix eq-,$(SYN_UNITS))
pnr: $(addprefix pnr-,$(PNR_UNITS))

$(addprefix pnr-,$(SYN_UNITS)): pnr-%: synth-%
	$(call pnr_run,$*)
	$(call eq_run,$*)

$(addprefix eq-,$(SYN_UNITS)): eq-%:
	$(call eq_run,$*)

# GATE-LEVEL RESET CHECK
# The netlist runs without timing, from unknown flops and inputs, on the platform's cell models.
GLS_CELL_MODELS := $(addprefix -v ,$(ASAP7_CELL_MODELS))

.PHONY: gls-reset-bfec_regs
gls-reset-bfec_regs: synth-bfec_regs
	mkdir -p $(SYN_BUILD)/bfec_regs/gls
	$(call sim_run,bfec_regs_reset_tb,1,-nospecify rtl/common/bfec_pkg.sv \
	  rtl/regs/bfec_regs_map_pkg.sv $(SYN_BUILD)/bfec_regs/bfec_regs.v \
	  dv/gls/bfec_regs_reset_tb.sv $(GLS_CELL_MODELS)) > $(SYN_BUILD)/bfec_regs/gls/reset.log 2>&1; \
	  rc=$$?; tail -n 3 $(SYN_BUILD)/bfec_regs/gls/reset.log; \
	  [ $$rc -eq 0 ] && grep -q '^TEST PASSED' $(SYN_BUILD)/bfec_regs/gls/reset.log
