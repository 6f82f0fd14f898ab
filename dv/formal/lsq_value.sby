# 4 LQ and 4 SQ entries per thread, 8-bit addresses, 5-bit ROB ids

[options]
mode bmc
depth 9

[engines]
smtbmc bitwuzla

[script]
read_slang -G LQ_ENTRIES=4 -G SQ_ENTRIES=4 -G PA_W=8 -G ROB_W=5 -DFV_VALUE -I . lw_lsq_ctrl.v lw_lq.v lw_lq_search.v lw_sq.v lw_sq_fwd.v lw_st_pipe.v lw_lsq.v fv_lsq.sv --top fv_lsq
prep -top fv_lsq
memory_map
opt -fast

[files]
build/formal/rtl/lw_defs.vh
build/formal/rtl/lw_lsq_ctrl.v
build/formal/rtl/lw_lq.v
build/formal/rtl/lw_lq_search.v
build/formal/rtl/lw_sq.v
build/formal/rtl/lw_sq_fwd.v
build/formal/rtl/lw_st_pipe.v
build/formal/rtl/lw_lsq.v
dv/formal/fv_lsq.sv
