# Pre-placement timing of the synthesized design at the slow corner, run by `make synth`
# through the flow's `run` target. Before placement only data paths are meaningful: clocks and
# resets are not buffered yet.
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc
report_checks -path_delay max -group_path_count 5 -fields {fanout} -digits 1
report_worst_slack -max -digits 1
report_tns -digits 1
