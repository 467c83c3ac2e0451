# Elaboration check, run after read_slang by `make elab` (once per configuration).
# Fails on any latch, combinational loop, undriven or multiply driven net.
hierarchy -check -top amp_cde_top
proc
opt_clean
# The clock-gate wrapper's latch is the only intended one; no unit instances it yet.
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
check -assert -noinit
