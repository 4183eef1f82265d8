# Sub-module tops laid out alone: file lists and parameter overrides (NAME=VALUE)
WINDOW_PARTS := bfec_sc_win_sched bfec_sc_win_syn bfec_sc_win_rec bfec_sc_win_commit \
  bfec_sc_win_track bfec_sc_win_dq bfec_sc_win_mem bfec_sc_win_drain
SUB_MODULES := $(WINDOW_PARTS)

$(foreach part,$(WINDOW_PARTS),$(eval module_filelists_$(part) := rtl/common.f rtl/window/window.f))

# LAYOUT SETTINGS BY MODULE
# The window parts have thousands of pins on a small core, so pins take every track.
$(foreach part,$(WINDOW_PARTS),$(eval module_layout_$(part) := \
  PLACE_PINS_ARGS='-min_distance 1 -min_distance_in_tracks'))

# The records part has 35,473 pins, and a core at 45% utilization has a perimeter of 814 um,
# 16,828 positions at every track. Pin placement asks for 1,703 um, and a core at 9% gives 1,800.
module_layout_bfec_sc_win_rec := PLACE_PINS_ARGS='-min_distance 1 -min_distance_in_tracks' \
  CORE_UTILIZATION=9

# UNIT LAYOUT SETTINGS
# The handoff has 24,404 pins, and a core at 45% utilization has 14,052 positions at every
# second track. Its pins take every track on a core at 35%, which gives 31,000 or so.
module_layout_bfec_handoff := PLACE_PINS_ARGS='-min_distance 1 -min_distance_in_tracks' \
  CORE_UTILIZATION=35

# The output stage routed with congestion at 45% utilization between its eight memory macros,
# where 4,233 nets crossed a channel of 3,663 tracks. A core at 40% and a wider halo give the
# channels more room.
module_layout_bfec_rx_out := CORE_UTILIZATION=40 MACRO_PLACE_HALO='4 4'

# The framer's LLR delay line has register-to-register paths of almost no delay on a clock
# tree of 245 to 290 ps at BC, and one missed hold by 0.3 ps after routing with the common
# margin of 10 ps. Repair aims at 20 ps here.
module_layout_bfec_framer := HOLD_SLACK_MARGIN=20

# Drain inputs arrive behind the window's clock tree, not at the ideal edge (the file says why).
module_sdc_bfec_sc_win_drain := syn/bfec_sc_win_drain.sdc

# UNITS BUILT FROM PARTS
# The window is too large to synthesize whole with headroom on a 24 GB machine, so its parts
# are synthesized alone and joined under its own top.
unit_parts_bfec_sc_window := $(WINDOW_PARTS) bfec_bch_dec

# INNER DECODER
# One check-node unit, one layer stage of one codeword, and one codeword of six stages.
LDPC_PARTS := bfec_ldpc_cnu bfec_ldpc_layer bfec_ldpc_codeword
SUB_MODULES += $(LDPC_PARTS)
$(foreach part,$(LDPC_PARTS),$(eval module_filelists_$(part) := rtl/common.f rtl/ldpc/ldpc.f))
module_params_bfec_ldpc_layer := LAYER=0
$(foreach part,$(LDPC_PARTS),$(eval module_layout_$(part) := \
  PLACE_PINS_ARGS='-min_distance 1 -min_distance_in_tracks'))

# PORT BUDGETS BY MODULE
# Read after the common constraints. Ports that a part shares with its neighbours inside the
# window get the time they have there, not the budget between units.
module_sdc_bfec_sc_win_commit := syn/bfec_sc_win_commit.sdc
module_sdc_bfec_sc_win_dq := syn/bfec_sc_win_dq.sdc
module_sdc_bfec_sc_win_mem := syn/bfec_sc_win_mem.sdc
module_sdc_bfec_sc_win_rec := syn/bfec_sc_win_rec.sdc
module_sdc_bfec_sc_win_sched := syn/bfec_sc_win_sched.sdc
module_sdc_bfec_sc_win_syn := syn/bfec_sc_win_syn.sdc
module_sdc_bfec_sc_win_track := syn/bfec_sc_win_track.sdc

# PORTS OF BFEC_TOP
# Read after the common constraints. Unit ports wired straight to a port of bfec_top keep the
# budget of the neighbour outside the block, and so does bfec_top itself.
module_sdc_bfec_regs := syn/bfec_regs.sdc
module_sdc_bfec_rx_out := syn/bfec_rx_out.sdc
module_sdc_bfec_tx := syn/bfec_tx.sdc
module_sdc_bfec_top := syn/bfec_top.sdc

# MINIMUM DELAYS BETWEEN UNITS
# The handoff takes its data inputs at 180 ps at the earliest, and its drivers hold their
# outputs until then.
module_sdc_bfec_handoff := syn/bfec_handoff.sdc
module_sdc_bfec_ldpc_dec := syn/bfec_ldpc_dec.sdc
module_sdc_bfec_framer := syn/bfec_framer.sdc
