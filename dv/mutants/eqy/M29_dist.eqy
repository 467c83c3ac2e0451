# M29 (a deliberate test bug, dv/mutants/mutants.tsv): in amp_inf_fill the SUB root entry starts
# from the registered entry instead of zero before its five fields are set. The entry struct
# (amp_inf_pkg::amp_inf_entry_t) has exactly those five fields, so every bit of data_o is
# written after that line: the mutant is equivalent. Gold is the tree, gate the mutated copy
# (run_mutants.py links them as gold/ and gate/); this script takes the parameters of the
# distance table's instance, M29_lit.eqy those of the literal/length table's.
[options]
splitnets on

[gold]
read_slang --ignore-assertions -G RootBits=6 -G SubAddrW=10 -G IsDist=1 -G Banked=0 --top amp_inf_fill gold/rtl/pkg/amp_cfg_pkg.sv gold/rtl/pkg/amp_pkg.sv gold/rtl/inflate/amp_inf_pkg.sv gold/rtl/inflate/amp_inf_fill.sv
prep -top amp_inf_fill
memory_map
opt_clean

[gate]
read_slang --ignore-assertions -G RootBits=6 -G SubAddrW=10 -G IsDist=1 -G Banked=0 --top amp_inf_fill gate/rtl/pkg/amp_cfg_pkg.sv gate/rtl/pkg/amp_pkg.sv gate/rtl/inflate/amp_inf_pkg.sv gate/rtl/inflate/amp_inf_fill.sv
prep -top amp_inf_fill
memory_map
opt_clean

[strategy sat]
use sat
depth 5
