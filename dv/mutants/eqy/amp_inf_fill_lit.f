// amp_inf_fill with the parameters of the inflate lane's literal/length table, for the eqy
// scripts of the mutants (paths relative to this file)
--top amp_inf_fill
-G RootBits=9
-G SubAddrW=10
-G IsDist=0
-G Banked=1
../../../rtl/pkg/amp_cfg_pkg.sv
../../../rtl/pkg/amp_pkg.sv
../../../rtl/inflate/amp_inf_pkg.sv
../../../rtl/inflate/amp_inf_fill.sv
