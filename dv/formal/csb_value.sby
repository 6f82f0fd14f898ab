[options]
mode bmc
depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang -DFV_VALUE -I . lw_csb.v lw_csb_drain.v fv_csb.sv --top fv_csb
prep -top fv_csb
memory_map
opt -fast

[files]
build/formal/rtl/lw_defs.vh
build/formal/rtl/lw_csb.v
build/formal/rtl/lw_csb_drain.v
dv/formal/fv_csb.sv
