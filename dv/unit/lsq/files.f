+incdir+rtl/include
rtl/lsq/lw_lsq_ctrl.v
rtl/lsq/lw_lq.v
rtl/lsq/lw_lq_search.v
rtl/lsq/lw_sq.v
rtl/lsq/lw_sq_fwd.v
rtl/lsq/lw_st_pipe.v
rtl/lsq/lw_lsq.v
dv/checkers/lw_lsq_checker.sv
dv/unit/lsq/tb_lsq.sv
