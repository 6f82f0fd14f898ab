+incdir+rtl/include
rtl/mshr/lw_mshr_alloc.v
rtl/mshr/lw_mshr_entry.v
rtl/mshr/lw_fill_buffer.v
rtl/mshr/lw_mshr.v
dv/checkers/lw_mshr_checker.sv
dv/unit/mshr/tb_mshr.sv
dv/unit/mshr_small/tb_mshr_small.sv
