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

// Shared packages: their constants serve every unit and both configurations; a build or a
// configuration that leaves one unused is not an error.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*.sv"
// The table builder's package serves its stages; a top that does not yet instance the builder
// leaves its constants unused.
lint_off -rule UNUSEDPARAM -file "*rtl/huff/amp_huff_pkg.sv"

// Interfaces carry clk_i and rst_ni for their monitor modports, which the bound protocol
// checkers use; a build without the checkers does not read them.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/*.sv" -match "*'clk_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/*.sv" -match "*'rst_ni'*"

// The records name their queue-index field `queue`, as doc/descriptors.rst does. Verilator
// only notes that the name is also a common C++ word; its generated C++ mangles member names.
lint_off -rule SYMRSVDWORD -file "*rtl/pkg/amp_pkg.sv" -match "*'queue'*"
lint_off -rule SYMRSVDWORD -file "*rtl/if/amp_rd_if.sv" -match "*'abort'*"

// With the protocol checkers bound, the port resets are also sampled at a clock edge by the
// checkers (to arm their checks once reset has been seen, out of random initial state), while
// the design takes them only through its reset synchronizers. Verification code only.
lint_off -rule SYNCASYNCNET -file "*rtl/top/amp_cde_top.sv" -match "*'rst_ni'*"
lint_off -rule SYNCASYNCNET -file "*rtl/top/amp_cde_top.sv" -match "*'reg_rst_ni'*"
