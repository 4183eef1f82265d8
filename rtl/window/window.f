rtl/window/bfec_sc_win_pkg.sv
rtl/window/bfec_sc_win_sched.sv
rtl/window/bfec_sc_win_syn.sv
rtl/window/bfec_sc_win_dq.sv
rtl/window/bfec_sc_win_track.sv
rtl/window/bfec_sc_win_rec.sv
rtl/window/bfec_sc_win_commit.sv
rtl/window/bfec_sc_win_flip.sv
rtl/window/bfec_sc_win_mem.sv
rtl/window/bfec_sc_win_drain.sv
rtl/window/bfec_sc_window.sv
