Mutants
=======

``make mutants`` checks that the tests catch faults in the RTL. Each mutant is a deliberate
test bug: one RTL line changed by hand (an operator flipped, a condition inverted, an
off-by-one, a bit dropped, a wrong state or operand). The mutants stand in one table,
``dv/mutants/mutants.tsv``; the runner ``dv/mutants/run_mutants.py`` applies each to its own
copy of ``rtl/``, ``dv/`` and ``sw/`` under ``build/mutants/<id>/``. The product holds no
switch for any of them.

Draw
----

The lines were drawn once, before any mutant was written. The candidates are the logic lines
of the simulated RTL in ``rtl/<unit>/``, without ``rtl/pkg``, ``rtl/if`` and the ``*_flat.sv``
synthesis wrappers, and without comments, blank lines, declarations, module headers, port and
parameter connections, enum bodies, elaboration checks, loop headers, lint sinks of unused
bits and the macro-only branches of the RAM wrappers (``run_mutants.py candidates`` lists
them: 7,642 lines). The list was shuffled with GNU ``shuf`` from a seeded stream (seed
20261219; the command is in the table's header) and walked in order; each line was classed by
hand as control (FSM state, handshake, valid, counter, enable, select, error or check
condition) or datapath (data, address, length, code, checksum, record field, constant table
value) and taken while its class had fewer than 15. ``dv/mutants/draw.tsv`` keeps the walk:
64 lines, 30 taken, 32 control lines past the quota and two lines that are no circuit logic
(an elaboration-time function and a parameter check that the filter missed). No line taken was
re-drawn.

Run
---

For each mutant the runner checks that the table's old text is on the line exactly; where a
later edit moved the line, it takes the one line of the file that holds that text exactly
(none, or more than one, is an error, and the table's line is then corrected to the drawn
line), writes the new text and runs the table's pytest node in the copy, in
the bring-up configuration (every line of the table is in it): the unit benches of
``dv/tests/unit`` where the line's unit has one (match-search lane, Huffman table builder,
inflate lane with its copy engine, read DMA), otherwise a short top-level test of
``amp_cde_top`` with ``Config`` = 1. Each test also runs once on an unmutated copy
(``build/mutants/base``) and must pass there.

A mutant is killed when its test fails by a concurrent assertion (Verilator's ``Assertion
failed``), by the testbench's checks against the reference model or Python's zlib (the
bench's ``FAILED at cycle`` report, or an ``AssertionError`` of the pytest function) or by
the testbench's cycle watchdog. A build error, a wall-clock time-out (40 minutes a test), a
simulation that crashes or writes no result and a failure of any other kind are errors. The
run fails on an error, on a base test that fails and on a mutant that survives, unless the
table marks it waived (at most two, each with a reason) or equivalent; an equivalent mutant
has eqy scripts ``dv/mutants/eqy/<id>*.eqy`` that the runner runs against the tree (``gold/``)
and the mutated copy (``gate/``), and that must prove the two equivalent.

The runner runs the base tests first, then the mutants, ``nproc / 2`` tests at a time (each
build uses two compile jobs), and writes ``build/mutants/results.tsv`` and one pytest log per
test. With ccache on PATH (``.ci/run`` installs it) every copy's build shares one compiler
cache: a copy differs from the base copy in one line, so most of Verilator's generated C++ is
taken from the cache. The whole run took 335 to 447 seconds on 8 cores with the cache, and 31
minutes without it (``make mutants``).
