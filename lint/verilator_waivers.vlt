`verilator_config

// Common-cell checkers: the checkers in dv/assertions disable their concurrent assertions
// with `disable iff (!rst_ni)` on the synchronous reset of the bound cell. A disable of an
// assertion is not a flop reset, so a report there of a reset used both synchronously and
// asynchronously is no design hazard. The waiver covers only the checker files and only reset
// nets; a raw reset that also drives synchronous logic in the RTL stays an error.
lint_off -rule SYNCASYNCNET -file "*dv/assertions/amp_*_chk.sv" -match "*rst_n*"

// Formal harnesses of the common cells (read with FORMAL defined): init_q takes its value
// from its declaration to mark the first step of a proof, where reset is assumed. The
// harnesses are only read by the proof tools, never simulated or synthesized.
lint_off -rule PROCASSINIT -file "*dv/formal/amp_*_fv.sv" -match "*'init_q'*"
