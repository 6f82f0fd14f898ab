+incdir+rtl/include
rtl/pf/lw_pf.v
rtl/pf/lw_pf_table.v
rtl/pf/lw_pf_queue.v
dv/checkers/lw_pf_checker.sv
dv/unit/pf/tb_pf.sv
