[tasks]
prove

[options]
prove: mode prove
prove: depth 12

[engines]
prove: smtbmc yices

[script]
read_slang -DSYNTHESIS bfec_pkg.sv bfec_gf_pkg.sv bfec_sc_win_pkg.sv bfec_sc_win_dq.sv dq_props.sv --top dq_props
prep -top dq_props

[files]
rtl/common/bfec_pkg.sv
rtl/common/bfec_gf_pkg.sv
rtl/window/bfec_sc_win_pkg.sv
rtl/window/bfec_sc_win_dq.sv
dv/formal/window/dq_props.sv
