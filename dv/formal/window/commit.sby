[tasks]
prove
bmc

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 8

[engines]
prove: abc pdr
bmc: smtbmc yices

[script]
read_slang -DSYNTHESIS bfec_pkg.sv bfec_gf_pkg.sv bfec_sc_win_pkg.sv bfec_sc_win_dq.sv bfec_sc_win_track.sv bfec_sc_win_commit.sv commit_props.sv --top commit_props
prep -top commit_props

[files]
rtl/common/bfec_pkg.sv
rtl/common/bfec_gf_pkg.sv
rtl/window/bfec_sc_win_pkg.sv
rtl/window/bfec_sc_win_dq.sv
rtl/window/bfec_sc_win_track.sv
rtl/window/bfec_sc_win_commit.sv
dv/formal/window/commit_props.sv
