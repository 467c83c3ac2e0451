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
Dynamic-Huffman inflate                     Not built. A stream with a dynamic block completes
                                            with ``UNSUPPORTED`` at that block. The two-level
                                            table structure is in place (fixed blocks decode
                                            through it); the header decoder and table fill are
                                            planned in ``doc/units/inflate_lane.rst``.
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
``INF_STATUS.LAST_ERR``                     Reads 0: the inflate path reports only each lane's
                                            busy flag to the status register.
Hash-bank drop count                        Readable in ``HASH_BANK_DROP[lane]``; the
                                            performance unit's event select is not built.
=========================================== ==================================================

Tests that fail or are expected to fail
---------------------------------------

=================================================== ===========================================
Test                                                Reason
=================================================== ===========================================
``test_top_compress_dynamic``                       xfail: the table builder is not built.
``test_top_inflate[*-dynamic]`` (zlib default,      xfail: dynamic inflate is not built; each
filtered, Huffman-only and RLE strategies, other    stream completes with ``UNSUPPORTED``.
writers, fixtures)
``test_top_errors`` (corrupted dynamic streams)      xfail: same reason.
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
Inflate of zlib level-6 streams at >= 3     Not measurable: level-6 streams hold dynamic
B/cycle per lane, both lanes busy           blocks. On Z_FIXED level-6 streams of the mix
                                            (``make test``, ``test_top_inflate_perf``): one
                                            lane 4.0 B/cycle (met), both lanes busy 1.55
                                            B/cycle per lane (missed), bring-up's lane 2.9
                                            B/cycle (missed). The two lanes together give
                                            3.2 B/cycle, less than one lane alone, so a shared
                                            resource limits them (the write DMA's arbitration
                                            or the host-memory model); not analysed yet.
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
* The copy engine's assembly path has the least margin: +38.2 ps alone
  (``make synth SYNTH_TOP=amp_copy_engine CONFIG=0``) and +112.2 ps, the worst path of the
  bring-up top (``make synth SYNTH_TOP=amp_cde_top CONFIG=1``). Per-byte selects computed one stage earlier
  (described in ``doc/units/copy_engine.rst``) are not built; the path is unlikely to survive
  placement as it is.
* The clock-gate wrapper maps to the ASAP7 ICG cell, which the platform marks don't-use for
  synthesis; no clock gate is instanced yet.
* The paths between the two clocks are bounded to one core period by ``set_max_delay
  -ignore_clock_latency`` in ``syn/constraint.sdc``, and the stages of each synchronizer to
  20% of it. The commands were checked with OpenSTA on ``amp_axil_sub`` synthesized alone by
  Yosys to the ASAP7 slow-corner cells (crossing slack +1,827 ps, stage-to-stage +254 ps),
  not in a ``make synth`` or ``make pnr`` run of the top.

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
* Each hash-table slot stores 2W+1 bytes of the candidate (about 1.3 Mbit per server lane,
  192 register-file macros), which dominates the lane's area.
* The position width of the match lane (20 bits) is a literal in four files with no check
  against the segment length; it is safe for segments of up to 512 KiB plus priming only.
* ``HASH_BANK_DROP`` counts in 32 bits and wraps.
* The selector's extension loop (``amp_match_sel``) is a one-cycle recurrence with about
  +320 ps before placement; the distance decode could be registered one-hot to shorten it.
