// amp_inf_fill with the parameters of the inflate lane's distance table, for the eqy
// scripts of the mutants (paths relative to this file)
--top amp_inf_fill
-G RootBits=6
-G SubAddrW=10
-G IsDist=1
-G Banked=0
../../../rtl/pkg/amp_cfg_pkg.sv
../../../rtl/pkg/amp_pkg.sv
../../../rtl/inflate/amp_inf_pkg.sv
../../../rtl/inflate/amp_inf_fill.sv
