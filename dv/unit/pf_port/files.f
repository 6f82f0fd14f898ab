+incdir+rtl/include
rtl/pf/lw_pf_port.v
rtl/pf/lw_pf.v
rtl/pf/lw_pf_table.v
rtl/pf/lw_pf_queue.v
dv/checkers/lw_pf_checker.sv
dv/checkers/lw_pf_port_checker.sv
dv/unit/pf_port/tb_pf_port.sv
