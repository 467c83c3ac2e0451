# Elaboration check, run after read_slang by `make elab` (once per configuration).
# Fails on any latch, combinational loop, undriven or multiply driven net.
hierarchy -check -top amp_cde_top
proc
opt_clean
# The clock-gate wrapper's latch is the only intended one; read_slang inlines the wrapper, so
# its cells are recognised by their source file.
select -assert-none t:$dlatch t:$adlatch %u t:$dlatchsr %u t:$sr %u a:src=*amp_clk_gate.sv* %d
check -assert -noinit
