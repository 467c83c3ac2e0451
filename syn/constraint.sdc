# Timing constraints for amp_cde_top: 500 MHz core and AXI clock, 200 MHz register clock,
# asynchronous to each other. Units are picoseconds (ASAP7).
set core_period 2000
set reg_period 5000
set io_pct 0.2

create_clock -name core_clk -period $core_period [get_ports clk_i]
create_clock -name reg_clk -period $reg_period [get_ports reg_clk_i]

# The two clocks are asynchronous: the only crossing is the register access handshake and the
# reset synchronizers, whose first flops are synchronizers (amp_sync_2ff, amp_rst_sync).
set_clock_groups -asynchronous -group {core_clk} -group {reg_clk}

set core_inputs [remove_from_collection [all_inputs] [get_ports {clk_i reg_clk_i}]]
set reg_ports [get_ports {s_axil_* reg_rst_ni}]
set core_ports [remove_from_collection $core_inputs $reg_ports]

set_input_delay [expr $core_period * $io_pct] -clock core_clk $core_ports
set_input_delay [expr $reg_period * $io_pct] -clock reg_clk $reg_ports
set_output_delay [expr $core_period * $io_pct] -clock core_clk \
  [remove_from_collection [all_outputs] [get_ports s_axil_*]]
set_output_delay [expr $reg_period * $io_pct] -clock reg_clk [get_ports s_axil_*]
