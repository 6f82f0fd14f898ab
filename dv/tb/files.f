// Testbench sources, paths relative to the repository root.
+incdir+rtl/include
+incdir+dv/tb
-f dv/sim.f
dv/tb/tb_pkg.sv
dv/tb/tb_top.sv
