[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -I . lw_load_pipe.v fv_pipe.sv --top fv_pipe
prep -top fv_pipe
memory_map
opt -fast

[files]
build/formal/rtl/lw_defs.vh
build/formal/rtl/lw_load_pipe.v
dv/formal/fv_pipe.sv
