Coverage
========

``make coverage`` measures how much of the RTL the tests of ``make test`` run, and which cover
points they reach. The requirement (specification, "Verification and sign-off") is 90% of the
RTL's lines and branches, every exclusion with a reason, and the test plan's cover points.

How it is collected
-------------------

* ``make test`` builds every simulation with Verilator's line coverage and user coverage
  (``--coverage-line --coverage-user``; ``COVERAGE=0`` builds without them). Toggle coverage
  is not collected: the requirement is lines and branches. The top-level builds live in
  ``build/test/top_cfg<n>_assert[_macros]_cov``; the unit builds keep their folders and are
  marked by a file ``coverage.on``.
* Each top-level run writes ``coverage.dat`` in its run folder, each unit test module
  ``coverage_<module>.dat`` in its build folder (``+verilator+coverage+file+``). A run that
  passes without writing its file fails (``dv/tests/top/amp_sim.py``,
  ``dv/tests/unit/unit_sim.py``).
* ``make coverage`` (``dv/coverage/amp_coverage.py``) finds every coverage run under
  ``build/test`` (it runs ``make test`` first when there is none), merges the files with
  ``verilator_coverage --write`` into ``build/coverage/merged.dat`` (also ``merged.info`` for
  lcov and ``annotated/`` sources) and writes ``build/coverage/report.txt``.

What is counted
---------------

* Files under ``rtl/`` only: checkers, models and harnesses are not counted.
* A *line* is one of Verilator's line-coverage points (a statement block: the body of an
  ``always`` block, of an ``if`` or ``else`` arm, of a ``case`` item); a *branch* is one of its
  branch points (each arm of an ``if``, including the implicit ``else``, and of a ``?:``).
* A point is counted once over every instance, configuration and build (top level and unit
  benches): it is hit when any run hit it. Generate branches that a build does not take are not
  elaborated and have no points; the RAM wrappers' ASAP7 macro branch has points only in the
  macro builds (``test_top_macros``, ``test_match_lane_macros``).
* The table gives each ``rtl/`` folder and the total; ``make coverage`` fails below 90% of
  lines or of branches, on a run that passed without its coverage file, when no coverage data
  is found, and on any line of the data it cannot read.
* Verilator puts line and branch points on procedural code only: continuous assignments and
  instances carry none, so a file of wiring alone (``amp_encoder``, ``amp_regs``, the flat-port
  wrappers) has no point, and the logic in its ``assign`` statements is not measured.
* Files with no point in any build are listed: packages and interfaces, the structural files
  above, the flat-port wrappers made for unit-by-unit synthesis that no test builds, and the
  common cells that no unit instantiates (``amp_arb_wrr``, ``amp_clk_gate``,
  ``amp_fifo_async``, ``amp_fifo_ram``, ``amp_sync_pulse`` in this release).

Exclusions
----------

All exclusions are in ``dv/coverage/exclusions.txt``, one rule a line with its reason, and
the report prints each with the number of points it removed; a rule that removes nothing fails
``make coverage``. Only code that no simulation can execute is excluded: the constant functions
that Verilator evaluates while it elaborates the design (the RAM wrappers' macro tiling choice,
the CRC-32 tables of the checksum units, the zlib FLG byte, the configuration functions of
``amp_cfg_pkg``). ``default`` arms of state machines and other defensive code stay counted.

Cover points
------------

* The checkers' cover properties (``cover property`` in ``dv/assertions``, 61 in this
  release) and any covergroup bins are listed, each hit (with its count and the parameter sets
  of the modules that hit it) or missed. A miss needs a ``miss`` line in
  ``dv/coverage/exclusions.txt`` saying why no test can hit it; a miss without one fails.
* The test plan's hash-table cover points (``dv/tests/unit/match_lane/ml_cover.py``) are
  counted by the match-lane unit tests from the model and written to ``build/test/cover/``;
  the report lists them, and a miss fails (the tests already fail on it).

Measured
--------

Not measured by one ``make test``: on this machine, shared with other jobs, the data came from
coverage runs of ``pytest -n 2`` in four parts over every test of ``make test`` into one
``build/test`` (``AMP_COVERAGE=1``; the new ``rd_test_abort_held`` ran in a separate pytest run on
the same tree and its two coverage files were added), then ``make coverage``. Not in the
data: ``test_top_inflate[cfg0-tools-static]`` (pigz, zopfli and libdeflate-gzip are not
installed here; ``.ci/run`` installs them) and ``test_chk_faults`` (checker harnesses, no RTL).
The expected failure ``test_top_errors_axi[cfg1-src-DECERR-mixed]`` is counted (its run
failed on its precondition, the report says so).

The figures of this release's ``make coverage``, on the coverage data of its ``.ci/run``'s
``make test`` (one clone, 577 coverage files):

============================= ======================================================
Figure (``make coverage``)    Value
============================= ======================================================
RTL lines (Verilator points)  96.9% (3,249 of 3,354); the debug unit 84.3%, the
                              lowest folder, the inflate path 94.8%
RTL branches                  98.2% (4,680 of 4,764); the debug unit 84.9%
Excluded points               134 (constant functions, seven rules)
Cover points                  86 of 87 hit (60 of the checkers' 61 cover
                              properties, 26 of 26 test-plan points of the
                              hash table); ``amp_rdma_ring_chk.RingFull_C`` listed
                              as a miss with its reason (at most three of the
                              replay ring's four slots are ever in use; argued from
                              the RTL, not proved)
============================= ======================================================

The figures of the release before this one (lines 96.8%, 3,189 of 3,294; branches 98.3%,
4,577 of 4,658; 78 of 79 cover points); before that, lines 96.8%, 3,170 of 3,275; branches
98.2%, 4,552 of 4,634; 77 of 78 cover points; before that, lines 96.8%, 3,133 of 3,238; branches
98.2%, 4,509 of 4,590; 76 of 77 cover points. Before that: lines 96.6%, 2,996 of 3,103; branches
98.1%, 4,298 of 4,380; 68 of 68 cover points. Before that, from four ``pytest -n 2`` parts
into one ``build/test``:

============================= ======================================================
Figure (``make coverage``)    Value
============================= ======================================================
RTL lines (Verilator points)  99.1% (2,307 of 2,327); every folder 98.2% or more
RTL branches                  98.9% (3,318 of 3,354); every folder 97.3% or more
Excluded points               100 (constant functions, five rules)
Checkers' cover properties    26 of 26 hit (``WrLimit_C`` in bring-up only)
Hash-table cover points       8 of 8 (``ml_test_corner``) and 5 of 5 (``ml_test_rules``),
                              both configurations
Coverage files merged         321; ``make coverage`` took 16 s
============================= ======================================================

Three cover properties were reached only by tests added for them: ``amp_axil_sub_chk``'s
``BothPending_C`` and ``amp_qm_ring_chk``'s ``RegWaited_C`` (``test_top_jobpath_reg_pair``,
``test_top_jobpath_qm[*-head_poll]``) and ``amp_rd_if_chk``'s ``AbortBeat_C``
(``rd_test_abort_held`` of ``test_rdma``).

Of the 56 points left (``build/coverage/unhit.txt``), 13 are ``default`` arms of
state machines and decoders, kept counted. Verilator 5.052 does not count an ``if`` arm or a
``case`` item of a function that ends in ``return`` (seen on a small example: the arm ran five
times, its point read 0), so the points of ``litlen_sym`` and ``dist_sym``
(``amp_tok_hist``) and ``resume_next`` (``amp_inf_restore``) stay at 0 although their code
runs (10 of the 56); they are not excluded.

Cost
----

Measured on this machine while other jobs loaded it (load average 15 to 30 on 8 cores), so the
figures are rough. Builds: the bring-up top level took 294 s with coverage against 219 s
without (+34%), the server top level 1,118 s against 922 s (+21%). Simulation: the CPU time of
one top-level test (pytest, reference model and simulation, ``/usr/bin/time``) grew by 15%
(bring-up zlib compress, 2.22 s to 2.56 s), 21% (server dynamic inflate set, 9.34 s to
11.34 s), 20% (server multi-segment jobs of ``test_top_segments_lanes[cfg0-lanes0]``,
34.6 s to 41.6 s), 28% (bring-up dynamic inflate set, 6.49 s to 8.30 s) and 50% (two short
server compress sets, 3.0 s to 4.6 s and 3.1 s to 4.8 s). Because ``make test``'s own builds carry the
coverage, ``make coverage`` adds no simulation of its own: it merges and reports, 16 s for 321
coverage files here.
