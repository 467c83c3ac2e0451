# Timing constraints for one unit synthesized alone: a single 500 MHz clock on clk_i, with 20%
# of the period of delay on every input and output. Units are picoseconds (ASAP7).
set core_period 2000
set io_pct 0.2

create_clock -name core_clk -period $core_period [get_ports clk_i]
set_input_delay [expr $core_period * $io_pct] -clock core_clk [all_inputs -no_clocks]
set_output_delay [expr $core_period * $io_pct] -clock core_clk [all_outputs]
