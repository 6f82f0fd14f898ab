# 4 LQ entries per thread, 12-bit addresses, 4 sets, 4-bit ROB ids. Induction, so no depth limits the result.

[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -G LQ_IDX_W=2 -G PA_W=12 -G SET_W=2 -G ROB_W=4 -I . lw_load_pipe.v fv_pipe.sv --top fv_pipe
prep -top fv_pipe
memory_map
opt -fast

[files]
build/formal/rtl/lw_defs.vh
build/formal/rtl/lw_load_pipe.v
dv/formal/fv_pipe.sv
