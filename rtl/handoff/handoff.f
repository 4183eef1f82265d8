rtl/handoff/bfec_handoff.sv
