# Sub-module tops laid out alone: file lists and parameter overrides (NAME=VALUE)
SUB_MODULES := bfec_sc_win_drain bfec_sc_win_rec bfec_sc_win_mem

module_filelists_bfec_sc_win_drain := rtl/common.f rtl/window/window.f
module_params_bfec_sc_win_drain :=

module_filelists_bfec_sc_win_rec := rtl/common.f rtl/window/window.f
module_params_bfec_sc_win_rec :=

module_filelists_bfec_sc_win_mem := rtl/common.f rtl/window/window.f
module_params_bfec_sc_win_mem :=
