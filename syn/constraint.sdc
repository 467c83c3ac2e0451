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
# seen two destination cycles later; hold is not checked across the clocks.
set_max_delay $core_period -from [get_clocks reg_clk] -to [get_clocks core_clk]
set_max_delay $core_period -from [get_clocks core_clk] -to [get_clocks reg_clk]
set_false_path -hold -from [get_clocks reg_clk] -to [get_clocks core_clk]
set_false_path -hold -from [get_clocks core_clk] -to [get_clocks reg_clk]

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
