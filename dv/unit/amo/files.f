+incdir+rtl/include
rtl/amo/lw_amo_alu.v
rtl/amo/lw_amo_resv.v
dv/unit/amo/tb_amo.sv
