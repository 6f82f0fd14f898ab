+incdir+rtl/include
rtl/dtlb/lw_dtlb_port.v
rtl/dtlb/lw_dtlb_addr.v
rtl/dtlb/lw_dtlb_micro.v
rtl/dtlb/lw_dtlb_page_eq.v
rtl/dtlb/lw_dtlb_sum_eq.v
rtl/dtlb/lw_dtlb_walk.v
rtl/dtlb/lw_dtlb.v
dv/checkers/lw_dtlb_checker.sv
dv/unit/dtlb/tb_dtlb.sv
