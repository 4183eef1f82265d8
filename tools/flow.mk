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

# Units that bfec_top instantiates
TOP_UNITS := bfec_framer bfec_ldpc_dec bfec_handoff bfec_sc_window bfec_outer_dec bfec_rx_out \
  bfec_regs bfec_tx
TOP_INSTANCES := u_framer u_ldpc_dec u_handoff u_sc_window u_outer_dec u_rx_out u_regs u_tx

# Sub-module tops, their file lists and parameters come from syn/modules.mk.
include syn/modules.mk
SYN_BLOCKS := $(SYN_UNITS) $(SUB_MODULES)
block_filelists = $(if $(filter $(1),$(SYN_UNITS)),$(call unit_filelists,$(1)),$(module_filelists_$(1)))
block_params = $(module_params_$(1))
block_sources = $(call block_filelists,$(1)) $(shell grep -hv '^-f' $(call block_filelists,$(1)))
block_netlist = $(SYN_BUILD)/$(1)/$(1).v

# SYNTHESIS
# $(call gatesyn_run,TOP,FILELISTS,OUT,PARAMETERS,BLACKBOXES)
gatesyn_run = rm -f $(3)/$(1).v && mkdir -p $(3) && \
  SYN_TOP='$(1)' SYN_FILELISTS='$(2)' SYN_SDC='$(abspath $(SYN_SDC) $(module_sdc_$(1)))' \
  SYN_LIBS='$(ASAP7_SS_LIBS) $(ASAP7_MACRO_LIBS)' SYN_DONT_USE='$(ASAP7_DONT_USE)' \
  SYN_PARAMS='$(4)' SYN_BLACKBOXES='$(5)' \
  SYN_OUT='$(3)' SYN_THREADS='$(SYN_THREADS)' TMPDIR=/tmp \
  /usr/bin/time -v gatesyn tools/synth.tcl > $(3)/synth.log 2>&1; \
  rc=$$?; grep -E 'FLOW-04[0-2]|PROOF-001|Maximum resident|Elapsed' $(3)/synth.log; exit $$rc

# A netlist is built again only when its sources, the constraints or the script change, or
# for a sub-module its settings.
define block_synth_rule
$(call block_netlist,$(1)): $(call block_sources,$(1)) $(SYN_SDC) $(module_sdc_$(1)) tools/synth.tcl \
  $(if $(filter $(1),$(SUB_MODULES)),syn/modules.mk)
	$$(call gatesyn_run,$(1),$(call block_filelists,$(1)),$(SYN_BUILD)/$(1),$(call block_params,$(1)),)

synth-$(1): $(call block_netlist,$(1))
endef
# A unit with parts has its own top synthesized with the parts as black boxes, and the part
# netlists are appended to it.
define unit_parts_rule
$(call block_netlist,$(1)): $(foreach part,$(unit_parts_$(1)),$(call block_netlist,$(part))) \
  $(call block_sources,$(1)) $(SYN_SDC) tools/synth.tcl
	$$(call gatesyn_run,$(1),$(call block_filelists,$(1)),$(SYN_BUILD)/$(1)/top,,$(unit_parts_$(1)))
	cat $(SYN_BUILD)/$(1)/top/$(1).v $(foreach part,$(unit_parts_$(1)),$(call block_netlist,$(part))) \
	  > $(call block_netlist,$(1))

synth-$(1): $(call block_netlist,$(1))
endef
$(foreach block,$(SYN_BLOCKS),$(eval $(call \
  $(if $(unit_parts_$(block)),unit_parts_rule,block_synth_rule),$(block))))

.PHONY: synth $(addprefix synth-,$(SYN_BLOCKS))

# The full design is built bottom-up: every unit alone, then bfec_top with the units as black
# boxes, linked over the unit netlists as they are and timed as a whole.
SYN_TOP_BUILD := $(SYN_BUILD)/bfec_top
TOP_NETLISTS := $(SYN_TOP_BUILD)/bfec_top.v $(foreach unit,$(TOP_UNITS),$(call block_netlist,$(unit)))

$(SYN_TOP_BUILD)/bfec_top.v: rtl/top/bfec_top.sv rtl/common.f $(SYN_SDC) $(module_sdc_bfec_top) tools/synth.tcl
	$(call gatesyn_run,bfec_top,$(RTL_F),$(SYN_TOP_BUILD),,$(TOP_UNITS))

synth: $(TOP_NETLISTS)
	rm -rf $(SYN_TOP_BUILD)/linked
	mkdir -p $(SYN_TOP_BUILD)/linked
	printf '%s\n' $(TOP_NETLISTS) > $(SYN_TOP_BUILD)/netlists.f
	SYN_TOP=bfec_top SYN_NETLISTS='$(TOP_NETLISTS)' SYN_INSTANCES='$(TOP_INSTANCES)' SYN_SDC='$(abspath $(SYN_SDC) $(module_sdc_bfec_top))' \
	  SYN_LIBS='$(ASAP7_SS_LIBS) $(ASAP7_MACRO_LIBS)' SYN_OUT='$(SYN_TOP_BUILD)/linked' \
	  SYN_THREADS='$(SYN_THREADS)' TMPDIR=/tmp \
	  /usr/bin/time -v gatesyn tools/time_top.tcl > $(SYN_TOP_BUILD)/linked/time.log 2>&1; \
	  rc=$$?; grep -E '^ERROR|^STEP|^boundary|Maximum resident|Elapsed' $(SYN_TOP_BUILD)/linked/time.log; \
	  [ $$rc -eq 0 ] || exit $$rc; \
	  [ -s $(SYN_TOP_BUILD)/linked/paths_out.txt ] || { echo 'link stopped before its last report'; exit 1; }
	@for unit in $(TOP_UNITS); do \
	  printf '%-16s ' $$unit; grep -h 'FLOW-040' $(SYN_BUILD)/$$unit/synth.log | cut -c 16-; \
	done
	@cat $(SYN_TOP_BUILD)/linked/slack.txt $(SYN_TOP_BUILD)/linked/area.txt
	@echo 'worst paths between units and at the ports:'
	@cat $(SYN_TOP_BUILD)/linked/crossing_pairs.txt

# LAYOUT
# The stock flow runs with laypnr in place of openroad and takes the netlist above as it
# is. Naming the synthesis results with -o keeps the flow from building them again, so
# every layout starts from an empty folder.
LAYPNR := $(shell command -v laypnr)
PNR_CORES ?= 4
PNR_UNITS := bfec_regs bfec_bch_dec bfec_outer_dec bfec_rx_out bfec_tx bfec_handoff bfec_framer
PNR_BLOCKS := $(PNR_UNITS) $(SUB_MODULES)
pnr_results = $(PNR_BUILD)/$(1)/results/asap7/$(1)/base
pnr_reports = $(PNR_BUILD)/$(1)/reports/asap7/$(1)/base
pnr_flow = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(PNR_BUILD)/$(1) DESIGN_NAME=$(1) \
  SYNTH_NETLIST_FILES=$(call block_netlist,$(1)) OPENROAD_EXE=$(LAYPNR) NUM_CORES=$(PNR_CORES) \
  $(module_layout_$(1)) \
  -o $(call pnr_results,$(1))/1_2_yosys.v -o $(call pnr_results,$(1))/1_2_yosys.sdc

# $(call pnr_run,UNIT): place, route, time both corners, then refuse a negative slack,
# an unrouted net or a router DRC violation. A sub-module's own constraints from
# syn/modules.mk are appended to the common ones.
define pnr_run
rm -rf $(PNR_BUILD)/$(1)
mkdir -p $(call pnr_results,$(1))
cp $(call block_netlist,$(1)) $(call pnr_results,$(1))/1_2_yosys.v
cat $(SYN_SDC) $(module_sdc_$(1)) > $(call pnr_results,$(1))/1_2_yosys.sdc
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
  $(addprefix -G ,$(call block_params,$(1))) \
  -o $(call eq_dir,$(1))/in/ref.v --findings $(call eq_dir,$(1))/in/ref.findings \
  $(addprefix -f ,$(call block_filelists,$(1))) > $(call eq_dir,$(1))/ref.log 2>&1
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

.PHONY: pnr $(addprefix pnr-,$(SYN_BLOCKS)) $(addprefix eq-,$(SYN_BLOCKS))

# The layouts run one at a time, because the largest needs most of the machine. A failed
# layout does not stop the ones after it, and the failures are listed at the end.
pnr:
	@failed=; \
	for block in $(PNR_BLOCKS); do \
	  echo "layout: $$block"; \
	  $(MAKE) --no-print-directory pnr-$$block || failed="$$failed $$block"; \
	done; \
	[ -z "$$failed" ] || { echo "layouts failed:$$failed"; exit 1; }

# A block with a reset bench also leaves reset known on its routed netlist.
$(addprefix pnr-,$(SYN_BLOCKS)): pnr-%: synth-%
	$(call pnr_run,$*)
	$(call eq_run,$*)
	$(if $(filter $*,$(GLS_RESET_BLOCKS)),$(call gls_reset_run,$*,$(call pnr_results,$*)/6_final.v,$(PNR_BUILD)/$*/gls))

$(addprefix eq-,$(SYN_BLOCKS)): eq-%:
	$(call eq_run,$*)

# LAYOUT TABLE
# One row a layout folder of this build and of the builds that PNR_TABLE_ROOTS names (their
# build/pnr folders). A missing or unreadable report fails the target.
PNR_TABLE_ROOTS ?=
.PHONY: pnr-table
pnr-table:
	python3 tools/layout_table.py --reset-blocks '$(GLS_RESET_BLOCKS)' $(wildcard $(PNR_BUILD)) $(PNR_TABLE_ROOTS)

# GATE-LEVEL SIMULATION
# The netlist runs without timing on the platform's cell models, from unknown flops.
# GLS_NETLIST_DIR and GLS_TOP_NETLISTS may name the netlists of another build, read in place,
# and GLS_PNR_BUILD the layout folder of another build.
GLS_CELL_MODELS := $(addprefix -v ,$(ASAP7_CELL_MODELS))
GLS_PACKAGES := rtl/common/bfec_pkg.sv rtl/common/bfec_gf_pkg.sv rtl/common/bfec_ldpc_pkg.sv
GLS_NETLIST_DIR ?= $(SYN_BUILD)
GLS_TOP_NETLISTS ?= $(TOP_NETLISTS)
GLS_PNR_BUILD ?= $(PNR_BUILD)
gls_unit_netlist = $(GLS_NETLIST_DIR)/$(1)/$(1).v
gls_routed_netlist = $(GLS_PNR_BUILD)/$(1)/results/asap7/$(1)/base/6_final.v

# Sub-modules with a reset bench. The block memory has no control output. The check-node unit
# and layer stage of the inner decoder have no reset, and their bench checks instead that the
# first word from unknown state leaves every output known.
GLS_WINDOW_RESET_MODULES := bfec_sc_win_sched bfec_sc_win_syn bfec_sc_win_rec bfec_sc_win_commit \
  bfec_sc_win_track bfec_sc_win_dq bfec_sc_win_drain
GLS_LDPC_FLUSH_MODULES := bfec_ldpc_cnu bfec_ldpc_layer
GLS_RESET_MODULES := $(GLS_WINDOW_RESET_MODULES) $(GLS_LDPC_FLUSH_MODULES)
GLS_RESET_BLOCKS := $(SYN_UNITS) $(GLS_RESET_MODULES)

gls_reset_sources_bfec_regs := rtl/regs/bfec_regs_map_pkg.sv dv/gls/bfec_regs_reset_tb.sv
$(foreach module,$(GLS_WINDOW_RESET_MODULES),$(eval \
  gls_reset_sources_$(module) := rtl/window/bfec_sc_win_pkg.sv dv/gls/bfec_gls_reset_check.sv \
  dv/gls/$(module)_reset_tb.sv))
$(foreach module,$(GLS_LDPC_FLUSH_MODULES),$(eval \
  gls_reset_sources_$(module) := rtl/ldpc/bfec_ldpc_dec_pkg.sv dv/gls/bfec_gls_flush_check.sv \
  dv/gls/$(module)_reset_tb.sv))
gls_reset_sources = $(or $(gls_reset_sources_$(1)),dv/gls/bfec_gls_reset_check.sv dv/gls/$(1)_reset_tb.sv)

# $(call gls_reset_run,TOP,NETLISTS,OUT): pass only on exit 0 and the line TEST PASSED.
define gls_reset_run
mkdir -p $(3)
/usr/bin/time -v $(call sim_run,$(1)_reset_tb,1,-nospecify -f $(MACRO_F) $(GLS_PACKAGES) $(2) \
  $(call gls_reset_sources,$(1)) $(GLS_CELL_MODELS)) > $(3)/reset.log 2>&1; \
  rc=$$?; grep -E '^(ERROR|FATAL)' $(3)/reset.log | head -n 3 | cut -c 1-240; \
  grep -E '^TEST PASSED|Maximum resident|Elapsed' $(3)/reset.log; \
  [ $$rc -eq 0 ] && grep -q '^TEST PASSED' $(3)/reset.log
endef

define gls_reset_rule
gls-reset-$(1): $(call gls_unit_netlist,$(1))
	$$(call gls_reset_run,$(1),$(call gls_unit_netlist,$(1)),$(SYN_BUILD)/$(1)/gls)
endef
$(foreach block,$(GLS_RESET_BLOCKS),$(eval $(call gls_reset_rule,$(block))))

.PHONY: $(addprefix gls-reset-,$(GLS_RESET_BLOCKS) bfec_top) $(addprefix gls-reset-routed-,$(GLS_RESET_BLOCKS))
$(addprefix gls-reset-routed-,$(GLS_RESET_BLOCKS)): gls-reset-routed-%:
	$(call gls_reset_run,$*,$(call gls_routed_netlist,$*),$(PNR_BUILD)/$*/gls)

gls-reset-bfec_top: $(GLS_TOP_NETLISTS)
	$(call gls_reset_run,bfec_top,$(GLS_TOP_NETLISTS),$(SYN_TOP_BUILD)/gls)

# TOP-LEVEL CASE ON NETLISTS
# The noise-free case of dv/tb against the model, as in RTL, over fewer frames, in four states
# from unknown flops and RAM words, with the eight control outputs of bfec_top checked in every
# cycle out of reset.
GLS_TOP_SEED := 11
GLS_TOP_FRAMES ?= 6
GLS_TOP_ARGS = +test=noise-free +frames=$(GLS_TOP_FRAMES) +known_check
GLS_TB_SOURCES := $(shell grep "^dv/" $(TOP_TB_F))
GLS_TB_DPI = $(call sim_dpi,$(MODEL_SO)) $(call sim_dpi,$(TOP_TB_SO))

# $(call gls_top_run,DESIGN_FILES,LOG): pass only on exit 0 and the line TEST PASSED.
define gls_top_run
mkdir -p $(dir $(2))
/usr/bin/time -v $(call sim_run,bfec_tb,$(GLS_TOP_SEED),-nospecify -f $(MACRO_F) $(1) \
  $(GLS_TB_SOURCES) $(GLS_CELL_MODELS) $(GLS_TB_DPI) $(GLS_TOP_ARGS)) > $(2) 2>&1; \
  rc=$$?; grep -E 'TEST PASSED|frames out|control outputs checked|Error|Maximum resident|Elapsed' $(2) | head; \
  [ $$rc -eq 0 ] && grep -q '^TEST PASSED' $(2)
endef

# The whole linked netlist.
.PHONY: gls-top-noise-free
gls-top-noise-free: $(GLS_TOP_NETLISTS) $(MODEL_SO) $(TOP_TB_SO)
	$(call gls_top_run,$(GLS_PACKAGES) $(GLS_TOP_NETLISTS),$(SYN_TOP_BUILD)/gls/noise-free.log)

# bfec_top in RTL with one unit's netlist in place of its RTL. The unit keeps its package, which
# the RTL around it may import. The window netlist holds the component decoders, and the top's
# own netlist takes the units in RTL. A window part's netlist can stand in the same way. One
# assertion of the window reads registers of the commit stages and the queues by name, and it
# is compiled only while both are in RTL.
gls_unit_defines_bfec_sc_win_commit := $(call sim_define,BFEC_COMMIT_DQ_NETLIST)
gls_unit_defines_bfec_sc_win_dq := $(call sim_define,BFEC_COMMIT_DQ_NETLIST)
GLS_UNITS := $(TOP_UNITS) bfec_bch_dec bfec_top $(WINDOW_PARTS)
GLS_RTL_FILES := $(foreach list,$(shell sed -n 's/^-f //p' $(RTL_F)),$(shell cat $(list))) \
  $(shell grep -v '^-f' $(RTL_F))
gls_unit_lists_bfec_sc_window := rtl/window/window.f rtl/bch/bch.f
gls_unit_lists = $(or $(gls_unit_lists_$(1)),rtl/$(unit_dir_$(1))/$(unit_dir_$(1)).f)
gls_unit_rtl_bfec_top := rtl/top/bfec_top.sv
$(foreach part,$(WINDOW_PARTS),$(eval gls_unit_rtl_$(part) := rtl/window/$(part).sv))
gls_unit_rtl = $(or $(gls_unit_rtl_$(1)),$(filter-out %_pkg.sv,$(shell cat $(call gls_unit_lists,$(1)))))
gls_unit_design = $(filter-out $(call gls_unit_rtl,$(1)),$(GLS_RTL_FILES)) $(call gls_unit_netlist,$(1))

define gls_unit_rule
gls-unit-noise-free-$(1): $(call gls_unit_netlist,$(1)) $(MODEL_SO) $(TOP_TB_SO)
	$$(call gls_top_run,$(gls_unit_defines_$(1)) $(call gls_unit_design,$(1)),$(SYN_BUILD)/$(1)/gls/noise-free.log)
endef
$(foreach unit,$(GLS_UNITS),$(eval $(call gls_unit_rule,$(unit))))
.PHONY: $(addprefix gls-unit-noise-free-,$(GLS_UNITS))
