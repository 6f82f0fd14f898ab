// Netlist testbench, paths relative to the repository root. The make target adds the
// netlist and the kit's cell models after this list.
+incdir+rtl/include
+incdir+dv/tb
dv/tb/tb_pkg.sv
dv/tb/tb_top.sv
dv/models/fakeram_256x64.v
dv/gls/gls_checks.sv
