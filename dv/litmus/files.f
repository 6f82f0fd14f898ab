// Multi-core litmus testbench, paths relative to the repository root.
+incdir+rtl/include
+incdir+dv/tb
-f dv/sim.f
dv/tb/tb_pkg.sv
dv/litmus/lit_pkg.sv
dv/litmus/tb_litmus.sv
