[tasks]
small
full

[options]
mode prove

[engines]
abc pdr

[script]
# SYNTHESIS leaves out the sequence assertions inside the RTL, which the prover cannot read.
small: read_slang -D SYNTHESIS -D FORMAL --top bfec_framer_lock_fv bfec_pkg.sv bfec_framer_lock.sv bfec_framer_lock_props.sv bfec_framer_lock_fv.sv
full: read_slang -D SYNTHESIS -D FORMAL -G FRAME_WORDS=256 -G OFFSET_W=11 --top bfec_framer_lock_fv bfec_pkg.sv bfec_framer_lock.sv bfec_framer_lock_props.sv bfec_framer_lock_fv.sv
prep -top bfec_framer_lock_fv

[files]
rtl/common/bfec_pkg.sv
rtl/framer/bfec_framer_lock.sv
dv/formal/framer/bfec_framer_lock_props.sv
dv/formal/framer/bfec_framer_lock_fv.sv
