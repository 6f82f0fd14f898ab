+incdir+rtl/include
dv/models/fakeram_256x64.v
rtl/common/lw_sram_1p.v
rtl/array/lw_bank_arb.v
rtl/array/lw_array_tags.v
rtl/array/lw_array.v
rtl/pipe/lw_load_pipe.v
dv/checkers/lw_array_checker.sv
dv/checkers/lw_pipe_checker.sv
dv/unit/pipe/tb_pipe.sv
