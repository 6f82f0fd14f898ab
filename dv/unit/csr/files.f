+incdir+rtl/include
rtl/common/lw_rst_sync.v
rtl/csr/lw_csr.v
dv/checkers/lw_csr_checker.sv
dv/unit/csr/tb_csr.sv
