+incdir+rtl/include
rtl/evict/lw_evict.v
rtl/evict/lw_evict_wbb.v
rtl/coh/lw_coh.v
rtl/coh/lw_coh_probe.v
dv/checkers/lw_evict_checker.sv
dv/checkers/lw_coh_checker.sv
dv/unit/evict/tb_evict.sv
