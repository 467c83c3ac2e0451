# M29 (a deliberate test bug, dv/mutants/mutants.tsv): in amp_inf_fill the SUB root entry starts
# from the registered entry instead of zero before its five fields are set. The entry struct
# (amp_inf_pkg::amp_inf_entry_t) has exactly those five fields, so every bit of data_o is
# written after that line: the mutant is equivalent. Gold is the tree, gate the mutated copy
# (run_mutants.py links them as gold/ and gate/); this script takes the parameters of the
# distance table's instance, M29_lit.eqy those of the literal/length table's.
[options]
splitnets on

[gold]
read_slang --ignore-assertions -F gold/dv/mutants/eqy/amp_inf_fill_dist.f
prep -top amp_inf_fill
memory_map
opt_clean

[gate]
read_slang --ignore-assertions -F gate/dv/mutants/eqy/amp_inf_fill_dist.f
prep -top amp_inf_fill
memory_map
opt_clean

[strategy sat]
use sat
depth 5
