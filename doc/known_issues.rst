Known issues
============

Features of the specification that this release does not have yet, tests that fail, targets
that are missed or not measured, and weaknesses found by review. One line and a reason each.
Figures name the make target that measured them; the README's results table carries the same
figures.

Features not built
------------------

=========================================== ==================================================
Feature                                     State and reason
=========================================== ==================================================
Multi-lane segmenting with priming          Not built. A compress job that needs more than one
                                            segment (``lanes >= 2`` and over 64 KiB, or over
                                            512 KiB) completes with ``UNSUPPORTED`` (0x0A)
                                            without reading its source. The design is in
                                            ``doc/units/segment_scheduler.rst``.
Huffman table builder (dynamic and auto)    Not built. ``huff = dynamic`` and ``huff = auto``
                                            compress jobs complete with ``UNSUPPORTED``. The
                                            reference model has no definition of the dynamic
                                            tables yet either (its code-length and RLE policy
                                            is fixed together with the builder).
Inflate table fill: zero lengths            The fill takes one symbol a cycle, those of length
                                            0 too (about 150 of a text block's 286): a
                                            find-first-set over a mask of the non-zero lengths
                                            would halve a typical fill.
Inflate: literal pairs                      Only a second literal code of at most 6 bits is
                                            paired, never at input end, and never in a fixed
                                            block (whose literal codes have 8 or 9 bits).
Inflate read requests per lane              Not capped to what the lane needs: a lane asks for
                                            its whole source range and its bit buffer takes
                                            two beats, so the read DMA's per-requester credits
                                            alone bound its outstanding reads.
Source gather                               Specified in ``doc/descriptors.rst``; a descriptor
                                            with ``flags.gather`` completes with
                                            ``UNSUPPORTED``.
Stateful jobs and the context record        Specified in the inflate-lane and copy-engine
                                            pages; jobs with ``flags.first``/``flags.last``
                                            complete with ``UNSUPPORTED``. The descriptor's
                                            first/last flags cannot mark the middle job of a
                                            stream of three or more jobs: the flag encoding is
                                            to be revised with the feature.
Debug and performance unit                  Not built: counters, snapshot and freeze, job trace
                                            ring, on-chip event trace, halt, step and the debug
                                            window. The PERF, TRACE and DBG register regions
                                            answer from the map (registers read 0, writes are
                                            dropped), as ``doc/registers.rst`` says.
Counter-overflow interrupt cause            Tied to 0 until the performance unit exists.
Hash-bank drop count                        Readable in ``HASH_BANK_DROP[lane]``; the
                                            performance unit's event select is not built.
=========================================== ==================================================

Tests that fail or are expected to fail
---------------------------------------

=================================================== ===========================================
Test                                                Reason
=================================================== ===========================================
``test_top_compress_dynamic``                       xfail: the table builder is not built.
``test_top_inflate[*-dynamic]`` (zlib default,      Marked xfail (not strict) from before dynamic
filtered, Huffman-only and RLE strategies, other    inflate was built; they now report XPASS
writers, fixtures)                                  (server configuration, ``pytest``); the
                                                    marks are to be removed with the tests.
``test_top_errors`` (corrupted dynamic streams)      Same marks.
``test_top_regs[PERF-*]``, ``[TRACE-*]``,           xfail: the debug and performance unit is
``[DBG-*]``                                         not built; its regions read 0 and drop
                                                    writes, so the read-write checks fail.
=================================================== ===========================================

Targets
-------

=========================================== ==================================================
Target (server configuration)               State
=========================================== ==================================================
512 KiB compress at >= 27 B/cycle           Missed; the measured set-up is not the target's.
(lanes = 4, dynamic, prime 8 KiB)           Lanes = 1, fixed, fast, prime 0, 200-cycle reads:
                                            7.7 B/cycle (``make test``,
                                            ``test_top_compress_rate_mix512k``). Needs
                                            multi-lane segmenting and the table builder.
Inflate of zlib level-6 streams at >= 3     Not measured: dynamic blocks now inflate, but
B/cycle per lane, both lanes busy           ``test_top_inflate_perf`` measures Z_FIXED
                                            level-6 streams of the mix (``make test``,
                                            ``test_top_inflate_perf``): one lane 4.47 B/cycle
                                            (met), both lanes busy 1.64 B/cycle per lane
                                            (missed), bring-up's lane 3.38 B/cycle (met). The
                                            two lanes together give 3.3 B/cycle, less than one
                                            lane alone, so a shared resource limits them (the
                                            write DMA's arbitration or the host-memory model);
                                            not analysed yet.
4 KiB compress, lanes = 1, 100-cycle        Fixed: met (README, ``test_top_compress_latency_4k``).
memory                                      Dynamic (2,400 cycles): not built.
Output size lanes = 4, prime 32 KiB,        Not measurable: multi-lane segmenting is not
within 3% of lanes = 1                      built.
Counters and trace under 1% loss            Not measurable: the performance unit is not built.
=========================================== ==================================================

Timing and layout
-----------------

* All slack figures are before placement (``make synth``): no wire delay and ideal clocks.
  ``make pnr`` has not been run. The bring-up top synthesizes to about 386,000 cells, far past
  the 40,000 at which the specification asks for a unit-by-unit layout; that flow is not set up.
* The server top has not been synthesized as a whole: one server match lane alone is about
  201,000 cells, and the run does not fit the build time available here. Its units are timed
  one by one (unit pages).
* The inflate lane misses 2 ns before placement: worst slack -54.6 ps, total -582.2 ps
  (``make synth SYNTH_TOP=amp_inf_lane CONFIG=0``), on paths that start at the bit buffer's
  window: the dynamic header's next state, the decode loop's stop (``run_q``) and the wrap
  count. The changes to make are listed in ``doc/units/inflate_lane.rst`` (section "Timing");
  they are not built.
* The copy engine's assembly path, formerly the least margin (+38.2 ps), has +410.0 ps alone
  since C0 computes its per-byte selects (``make synth SYNTH_TOP=amp_copy_engine CONFIG=0``,
  ``doc/units/copy_engine.rst``); the bring-up top's figure (+112.2 ps on that path) is from
  before the change and was not run again.
* The clock-gate wrapper maps to the ASAP7 ICG cell, which the platform marks don't-use for
  synthesis; no clock gate is instanced yet.
* The paths between the two clocks are bounded to one core period by ``set_max_delay`` in
  ``syn/constraint.sdc``; this was checked by a timing run on the synthesized bring-up top
  (worst crossing slack +1,821 ps before placement), not in a ``make synth`` run of its own.

Verification and build
----------------------

* ``make test`` took 7 minutes 33 seconds in ``.ci/run`` on an 8-core machine, within the
  ten minutes CI aims at with little margin: the top-level simulation of the whole block in
  Verilator with cocotb runs at a few thousand cycles a second.
* The top-level Verilator build exhausts memory in the bring-up configuration when every
  variable of ``amp_cde_top`` is public to VPI; the build exposes only the top ports
  (``dv/tests/top/amp_top_public.vlt``).
* The compression path's internal handshakes (segment command, token, block and row) carry no
  bound checkers yet; the AXI4, AXI4-Lite, read-requester and common-cell checkers are bound.
* The checkers' cover properties are not collected into a coverage report; the coverage,
  formal-in-CI and mutant targets of the specification are added once every unit runs at the
  top level.
* The read DMA's throughput at 200-cycle latency is not measured: cocotbext-axi's AxiRam
  serves one burst at a time, so such a figure would measure the memory model.

Structure found in review
-------------------------

* The encoder, feeder, token buffer, inflate lane and copy engine take their DMA and stream
  connections as flat ports (wired to the interfaces inside ``amp_cmp_path`` and
  ``amp_inf_path``), because a unit synthesized alone cannot have interface ports. The queue
  manager, the DMAs and the match lane keep interface ports and have flat-port wrappers
  (``*_flat.sv``) for synthesis instead; the units are to be brought to the second form.
* ``amp_enc_seq`` has one long next-state block that should be split by function.
* A match lane takes a new segment only when empty, which idles it about 17 cycles between
  segments.
* ``amp_axil_sub`` can change its request (read or write choice) while the crossing's
  request is high and not yet acknowledged; it works because the crossing samples at the
  handshake, but the choice should be registered and held.
* ``amp_reg_router``: after a unit time-out, a late response of that unit can be taken as the
  answer to the next access to it; the late response should be dropped.
* The two resets are synchronized separately: a core-only reset during a register access
  replays the held request afterwards. ``doc/integration.rst`` asks for both resets together;
  nothing in the block enforces it.
* Each hash-table slot stores 2W+1 bytes of the candidate (about 1.3 Mbit per server lane,
  192 register-file macros), which dominates the lane's area.
* The position width of the match lane (20 bits) is a literal in four files with no check
  against the segment length; it is safe for segments of up to 512 KiB plus priming only.
* ``HASH_BANK_DROP`` counts in 32 bits and wraps.
* The selector's extension loop (``amp_match_sel``) is a one-cycle recurrence with about
  +320 ps before placement; the distance decode could be registered one-hot to shorten it.
