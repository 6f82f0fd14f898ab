+incdir+rtl/include
rtl/common/lw_rst_sync.v
rtl/csb/lw_csb.v
rtl/csb/lw_csb_drain.v
dv/checkers/lw_csb_checker.sv
dv/unit/csb/tb_csb.sv
