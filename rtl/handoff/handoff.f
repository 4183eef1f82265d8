rtl/handoff/bfec_handoff_rsyn.sv
rtl/handoff/bfec_handoff_csyn.sv
rtl/handoff/bfec_handoff_tile.sv
rtl/handoff/bfec_handoff_corr.sv
rtl/handoff/bfec_handoff_burst.sv
rtl/handoff/bfec_handoff.sv
