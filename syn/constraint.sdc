# Timing constraints for amp_cde_top: 500 MHz core and AXI clock, 200 MHz register clock,
# asynchronous to each other. Units are picoseconds (ASAP7).
set core_period 2000
set reg_period 5000
set io_pct 0.2

create_clock -name core_clk -period $core_period [get_ports clk_i]
create_clock -name reg_clk -period $reg_period [get_ports reg_clk_i]

# The two clocks are asynchronous. Every path between them belongs to the register crossing
# (amp_sync_handshake: request fields held stable in a source register while the request and
# acknowledge go through two-flop synchronizers) or to a reset synchronizer. Such a path is
# bounded to one core period, so the held fields settle before the synchronized request is
# seen two destination cycles later. The bound is a data-path delay: -ignore_clock_latency
# drops the clock insertion delays of both ends (which are unrelated between asynchronous
# clocks and, after clock-tree synthesis, would otherwise eat into or pad the bound). Hold is
# not checked across the clocks.
set_max_delay -ignore_clock_latency $core_period \
  -from [get_clocks reg_clk] -to [get_clocks core_clk]
set_max_delay -ignore_clock_latency $core_period \
  -from [get_clocks core_clk] -to [get_clocks reg_clk]
set_false_path -hold -from [get_clocks reg_clk] -to [get_clocks core_clk]
set_false_path -hold -from [get_clocks core_clk] -to [get_clocks reg_clk]

# Synchronizer flops: the chain registers of amp_sync_2ff and amp_rst_sync are named sync_q,
# and no other register of the design is; the flow names each flop after its register. The
# stages of a chain are kept next to each other: the path from one stage to the next is
# bounded to 20% of the core period, which leaves the rest of the cycle for the first flop to
# resolve. (Before a netlist is loaded no cell matches and the bound is skipped.)
set sync_cells [get_cells -hierarchical -quiet *sync_q*]
if {[llength $sync_cells] > 0} {
  set_max_delay -ignore_clock_latency [expr $core_period * 0.2] -from $sync_cells -to $sync_cells
}

# Ports of the register domain: the AXI4-Lite subordinate and its reset; all others belong to
# the core domain.
set core_in {}
set reg_in {}
foreach port [all_inputs -no_clocks] {
  set name [get_full_name $port]
  if {[string match s_axil_* $name] || $name eq "reg_rst_ni"} {
    lappend reg_in $port
  } else {
    lappend core_in $port
  }
}
set core_out {}
set reg_out {}
foreach port [all_outputs] {
  if {[string match s_axil_* [get_full_name $port]]} {
    lappend reg_out $port
  } else {
    lappend core_out $port
  }
}

set_input_delay [expr $core_period * $io_pct] -clock core_clk $core_in
set_input_delay [expr $reg_period * $io_pct] -clock reg_clk $reg_in
set_output_delay [expr $core_period * $io_pct] -clock core_clk $core_out
set_output_delay [expr $reg_period * $io_pct] -clock reg_clk $reg_out
