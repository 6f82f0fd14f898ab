# 4 MSHRs, 2 targets, 2 fill buffers, 4 LQ entries per thread, 9-bit addresses, 3-bit ROB ids

[options]
mode bmc
depth 14

[engines]
abc bmc3 -g

[script]
read_slang -DFV_TARGET -DFV_BOUND -G MSHRS=4 -G MSHR_IDX_W=2 -G SRC_W=2 -G PA_W=9 -G ROB_W=3 -I . lw_mshr_alloc.v lw_mshr_entry.v lw_fill_buffer.v lw_mshr.v fv_mshr.sv --top fv_mshr
prep -top fv_mshr
memory_map
opt -fast
# The AIGER writer refuses x bits, and techmap leaves them for shifts and writes past the
# end of a vector. They are made free inputs, which only adds behaviour to the model.
techmap
opt -fast
setundef -anyseq

[files]
build/formal/rtl/lw_defs.vh
build/formal/rtl/lw_mshr_alloc.v
build/formal/rtl/lw_mshr_entry.v
build/formal/rtl/lw_fill_buffer.v
build/formal/rtl/lw_mshr.v
dv/formal/fv_mshr.sv
