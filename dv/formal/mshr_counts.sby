# 4 MSHRs, 2 targets, 2 fill buffers, 4 LQ entries per thread, 12-bit addresses, 4-bit ROB ids

[options]
mode prove
depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang -G MSHRS=4 -G TARGETS=2 -G FILL_BUFFERS=2 -G PA_W=12 -G ROB_W=4 -DFV_COUNTS -DFV_PF -I . lw_mshr_alloc.v lw_mshr_entry.v lw_fill_buffer.v lw_mshr.v fv_mshr.sv --top fv_mshr
prep -top fv_mshr
memory_map
opt -fast

[files]
build/formal/rtl/lw_defs.vh
build/formal/rtl/lw_mshr_alloc.v
build/formal/rtl/lw_mshr_entry.v
build/formal/rtl/lw_fill_buffer.v
build/formal/rtl/lw_mshr.v
dv/formal/fv_mshr.sv
