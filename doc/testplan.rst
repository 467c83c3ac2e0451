Test plan
=========

This plan lists the features of Amphora-CDE against the tests and cover points that check
them, and the specification's verification corner cases against the tests that reach them.
A feature with no test is marked *not yet covered*. The "Status" column says what was seen
in the ``make test`` run of ``.ci/run`` for this release: *pass* for tests that were run and
passed in both configurations, *xfail* for the expected failures that
``doc/known_issues.rst`` lists; "(unit)" marks a result of the unit test only.

Environment
-----------

* pyuvm on cocotb over Verilator; cocotbext-axi ``AxiRam`` / ``AxiRamRead`` as host memory
  and ``AxiLiteMaster`` for the registers (``dv/tb``, ``dv/tests``).
* Expected values come from the reference model ``dv/model/ampmodel`` or Python's zlib, and,
  in the read-DMA unit test, from the memory image that the test writes; never from the
  design.
* Every cocotb simulation is built with ``--x-assign unique --x-initial unique`` and run with
  ``+verilator+rand+reset+2`` and a fixed seed (random initial state), with assertions on.
  Each test module runs in its own simulation, so a failing concurrent assertion (which stops
  Verilator) fails that test; a run that ends without a result, or whose log reports an
  assertion or an error, fails.
* Every test has a cycle watchdog and fails when it expires; the cocotb tests print their
  seed and configuration with every failure.
* ``make test`` runs everything below (``pytest dv/tests``). A single suite runs with, for
  example, ``AMP_BUILD=<build folder> python -m pytest dv/tests/unit/test_rdma.py``.

Suites
------

===================================== ===========================================================
Suite                                 Contents
===================================== ===========================================================
``dv/tests/model``                    the reference model against its definitions and zlib
``dv/tests/unit/test_match_lane.py``  match-search lane and selector (``amp_match_lane``) against
                                      the model's tokenizer, token for token
``dv/tests/unit/test_rdma.py``        read DMA (``amp_rdma``) against a Python memory image
``dv/tests/unit/test_chk_faults.py``  planted faults of the bus protocol checkers
``dv/tests/top/test_top_*.py``        ``amp_cde_top`` with the protocol checkers bound
===================================== ===========================================================

Match-search lane unit test
---------------------------

``tb_match_lane`` (``dv/tests/unit/match_lane``) drives one lane of the configuration with
segment commands and byte streams and takes its token stream. The scoreboard compares every
segment's tokens with ``ampmodel.tokenizer.tokenize_segment`` for the same bytes, priming
length, level and configuration, and the bank-drop count (sum of ``drop_count_o`` and the change
of ``bank_drops_o``) with the model's. The token monitor checks each beat's form (at most ``W``
tokens, no empty beat but the last, ``in_bytes`` equal to the tokens' lengths, literals with
distance 0, a beat held while not taken) and the base test checks that ``busy_o`` falls at the
end.

====================== ===================================================================== ======
Test (module)          Stimulus                                                              Status
====================== ===================================================================== ======
``ml_test_mix``        random, text-like, all-zero, low-entropy, short (1 to 20 bytes) and   pass
                       around-``W`` lengths, primed and not, empty segments, a segment of
                       priming only; segments ending on a full beat or with an extra beat
                       of 0 bytes; levels fast and default
``ml_test_corner``     258-byte match at distance ``WIN`` from the priming bytes (``WIN``    pass
                       32768 server, 4096 bring-up), a copy at ``WIN + 1``; bank conflicts;
                       data of period ``W``; overlapping matches at distances 1 to 15; both
                       levels
``ml_test_stall``      mixed and corner cases (one 258-byte match at ``WIN`` among them)     pass
                       with ``tok.ready`` low in 40% of cycles and the input idle before
                       30% of beats
``ml_test_throughput`` 16 KiB (server) / 8 KiB (bring-up) text-and-binary mix at both        pass
                       levels and primed with 1 KiB, ``tok.ready`` high; measures the
                       sustained input rate
====================== ===================================================================== ======

Each corner case checks with the model that its expected tokens hold the construct it is
built for (a ``(258, WIN)`` match, no match beyond ``WIN``, a bank drop, a match longer than its
distance), so a case that misses its target fails instead of passing without testing it.

Cover points of the hash table (``match_lane/ml_cover.py``), counted from the definition for
the conflict cases of ``ml_test_corner``, which fails if any is not reached:

=========================== ===================================================================
Cover point                 Meaning
=========================== ===================================================================
``conflict_other_row``      two hashed positions of a window in one bank, different rows
``conflict_same_bucket``    two hashed positions of a window in one bucket
``conflict_three``          three or more hashed positions of a window in one bank
``reread_next_window``      a bucket written by window ``k - 1`` and read by window ``k``
``reread_with_conflict``    as above, while a second position of window ``k`` updates the same
                            bank: two hash updates to a bank in the cycle it is read
=========================== ===================================================================

Figure: ``lane_input_rate_server`` and ``lane_input_rate_bringup``, the lowest input rate of
the three segments of ``ml_test_throughput`` in bytes a cycle from the first to the last
accepted beat (target ``W``: 8 and 4), written to ``figures/`` by ``make test``.

Read-DMA unit test
------------------

``tb_rdma`` (``dv/tests/unit/rdma``) connects every requester of the configuration (7 server,
4 bring-up) to a driver and a response monitor, and the AXI4 read channels to a memory model
(``rd_axi_mem.py``: ``AxiRamRead`` behind a latency, reorder and error-injection model). The
memory returns each burst 20 to 120 cycles after its AR, bursts out of order across IDs with
beats of different IDs interleaved, with idle R and AR cycles; the requesters drop
``rsp_ready`` in 20% of cycles. The scoreboard replays each requester's requests, aborts and
beats in cycle order against the memory image. The memory model checks every AR (INCR, at most
8 beats, bus-aligned, inside one 4 KiB page, inside a requested range, ``arcache`` and
``arprot``, ID not in flight, bursts in flight within 64 / 8). In the harness,
``amp_axi4_mgr_chk`` watches the AXI4 read channels and ``amp_rd_if_chk`` each requester port.

================== ========================================================================= ======
Test (module)      Stimulus and checks                                                       Status
================== ========================================================================= ======
``rd_test_random`` 14 random ranges a requester, 1 byte to 5000 bytes, aligned, unaligned    pass
                   and just before 4 KiB boundaries, back to back and after pauses; fails if
                   no range crosses 4 KiB
``rd_test_credit`` requester 1 asks for 24 KiB with ``rsp_ready`` held low; all other        pass
                   requesters' ranges must end while it is held, then it is released and
                   must receive all its data in order
``rd_test_error``  SLVERR and DECERR on the first beat, in a later burst and on the last     pass
                   beat of a range across 4 KiB, each followed by a range that must arrive
                   whole; a failed job whose requester aborts after the error beat and
                   starts a new job that must arrive whole; other requesters' reads in
                   flight throughout; the ranges ended by an error must equal those planted
``rd_test_abort``  two requesters each run four jobs, aborting the first three 0 to 300      pass
                   cycles after their requests, while bursts are in flight and freed IDs
                   are taken by other requesters; no beat of an aborted range may arrive
                   after the abort
``rd_test_idcap``  requesters 1 and 2 hold ``rsp_ready`` low and ask IdCap + 8 bursts each,   pass
                   the others 3 ranges; 150 to 200-cycle memory: requester 1 alone holds
                   ``IdCap`` IDs, each held requester at most ``IdCap``, the two together
                   at most ``MO - (N - 2) IdMin``; every other requester has ``IdMin``
                   bursts in flight and ends its ranges while the two are held
================== ========================================================================= ======

Checked per beat: data from the image, ``rsp_bytes`` (the bus width but on the last beat),
``rsp_last``; for a range with an error beat at input beat ``j``: ``j`` beats (``j - 1`` when the
range starts unaligned) and then one beat with the RRESP, ``rsp_last`` and no bytes.
Each test prints the number of bursts, the largest number in flight and the ranges ended by
an error or cancelled. At the end of every test the reorder buffer's ID counters must be at
their reset values (no ID held by any requester, ``MO`` free, no ID busy). Throughput of the read DMA is not measured by these tests.

Job-path tests
--------------

Top-level tests of the queue manager, the two DMAs and the register block
(``dv/tests/top/test_top_jobpath_*.py``, test classes ``tc/tc_jp_*.py``), in both
configurations; expected values from the model (records, outputs) and from the unit pages'
stated bounds. Dispatch order is taken from each job's first source read
(``dv/tb/amp_dispatch_log.py``); ``QSTATUS.SLOTS`` totals only from two equal consecutive
sweeps (``dv/tb/amp_slot_poll.py``). Status: each of these tests run alone, in both
configurations, on this release's design; *xfail* as listed in ``doc/known_issues.rst``.

====================================== ============================================================ ======
Test                                   Stimulus and checks                                          Status
====================================== ============================================================ ======
``test_top_jobpath_aw_hold[wvalid]``   host memory holds AWREADY of each burst until it has seen    pass
                                       the burst's first WVALID (``AmpHostMem.set_aw_hold``);
                                       compress (raw, zlib, gzip), decompress and nop jobs on two
                                       queues, unaligned destinations; records, MSI and outputs
                                       against the model; W must have led AW; cycle watchdog of
                                       5,000 cycles
``test_top_jobpath_aw_hold[wlast]``    as above, AWREADY only after the burst's last W beat (W of a pass
                                       whole burst before its AW)
``test_top_jobpath_irq_order``         ``irq_o`` (JOB_ERR unmasked) rises after the B handshake of  pass
                                       the failing job's record (BAD_OPCODE; a zlib stream with a
                                       bad Adler-32, with data writes first), monitored with cycle
                                       stamps; with B held 3,000 cycles ``irq_o`` stays low and
                                       ``IRQ_STATUS.JOB_ERR`` reads 0; ``IRQ_ERR_QUEUE``; no rise
                                       for jobs without error
``test_top_jobpath_qm[weights]``       class-0 queues with weights 1, 2, 4, 15/26/44 equal          pass
                                       decompress jobs at once: in every window of the backlogged
                                       stretch (at least 49 dispatches) ``|D_q - D w_q / W| <= 2
                                       w_q``; ``QSTATUS.SLOTS`` at most 8 a queue, 12 in all
``test_top_jobpath_qm[prio]``          class-1 decompress job under a flood of class-0 jobs on      pass
                                       three queues: latency at most one class-0 job time plus its
                                       own plus 150 cycles; at most one class-0 start per engine
                                       between its doorbell and its start
``test_top_jobpath_qm[cap]``           a long compress job and 10 nops on queue A, 31 jobs on two   pass
                                       other queues: all of them complete before A's long job; A's
                                       ``QSTATUS.SLOTS`` reaches 8 and never more; 12 in all
``test_top_jobpath_qm[fence]``         long job, job, nop, two jobs, nop, job on one queue: each    pass
                                       job behind a nop reads its source after the AW of the nop's
                                       record and of every earlier record; another queue is served
                                       meanwhile
``test_top_jobpath_qm[drain]``         doorbells written while draining: ``QSTATUS.DB_DROP`` set,   pass
                                       no DB_OVF or interrupt, tail unchanged, no record of the
                                       dropped descriptors, then IDLE and DRAINED; W1C clears it; a
                                       QTAIL write that does not move the tail leaves it clear;
                                       after drain is cleared the jobs run
``test_top_jobpath_qm[ring_wrap]``     20 nop, compress and decompress jobs a queue on two 4-entry  pass
                                       rings (five wraps), at most 3 posted, a slot reused only
                                       after its record; order per queue; QHEAD, QTAIL and
                                       QDONE_COUNT at the end
``test_top_jobpath_reg_reset``         8 trials per domain: core or register reset held 10 register pass
                                       cycles while a write, read or write-1-to-clear is in flight;
                                       answers are the access's own or SLVERR (read data 0); no
                                       write performed after a core reset; after a register reset
                                       a new write reads back at once and 500 cycles later, a
                                       DB_OVF set after the reset stays set; ID, VERSION and
                                       RING_SIZE read their own values after every trial
====================================== ============================================================ ======

Bus protocol checkers
---------------------

``dv/assertions/amp_axi4_mgr_chk.sv`` (AXI4 manager port) and ``amp_axil_sub_chk.sv``
(AXI4-Lite register port) are bound to ``amp_cde_top`` by ``amp_top_bind.sv`` (file list
``dv/assertions/amp_chk.f``, added to every top-level build with assertions); the common cells'
checkers are bound by ``amp_common_bind.sv`` (``amp_common_chk.f``).

``test_chk_faults.py`` drives each checker from a small SystemVerilog harness
(``dv/tests/unit/chk``): legal traffic must run to its end with no assertion, and each planted
fault must stop the run with the named assertion.

================================= =========================================================== ======
Rule (assertion)                  Planted fault                                               Status
================================= =========================================================== ======
valid held, payload stable on AR, ``ar_drop``, ``ar_change``, ``aw_drop``, ``w_change``,      pass
AW, W, R                          ``r_change``
INCR, full-width size, attributes ``ar_wrap``, ``ar_size``, ``ar_cache``                      pass
bursts of at most 8 beats         ``ar_len9``, ``aw_len9``                                    pass
no 4 KiB crossing                 ``ar_4k``, ``aw_4k``                                        pass
WLAST on the last beat only, W    ``wlast_early``, ``wlast_missing``, ``w_beats``             pass
beats equal to AWLEN + 1
reads and writes outstanding      ``rd_over`` (bring-up; in the server configuration the 65th pass
                                  read reuses an ID and ``ArIdFree_A`` fires first),
                                  ``wr_over``
read ID not reused before its     ``ar_id_busy``                                              pass
last beat (``ArIdFree_A``)
R and B only for IDs in flight,   ``r_stray``, ``b_stray``, ``r_last_early``,                 pass
RLAST placement                   ``r_last_missing``
no valid in reset                 ``valid_in_reset``                                          pass
AXI4-Lite: held and stable        ``aw_drop``, ``w_change``, ``ar_change``, ``b_change``,     pass
requests and responses            ``r_drop``
AXI4-Lite: response after         ``b_early``, ``r_stray``, ``two_reads``, ``two_writes``,    pass
request, one access of each kind, ``r_decerr``, ``valid_in_reset``
no DECERR
================================= =========================================================== ======

The checkers are bound in every top-level build; every top-level test of the ``.ci/run`` of
this release ran with them and none of them fired.

The checkers also hold cover properties (a stalled request on each channel, a full 8-beat
read, reads and writes at their limits, AXI4-Lite reads and writes answered); Verilator
coverage of them is not yet collected (the coverage target is not yet built).

Features
--------

========================== ================================================================ ========
Feature                    Tests                                                            Status
========================== ================================================================ ========
Descriptors, doorbells,    ``test_top_nop``, ``test_top_queues``                            pass
nop fences, completion
order
Registers, access types    ``test_top_regs`` (debug-unit regions: xfail)                    pass
Read DMA: gather,          ``test_rdma`` (five modules; ID cap and guaranteed minimum:      pass
unaligned ranges, 4 KiB    ``rd_test_idcap``)
splits, reorder, ID caps,
errors, abort
Write DMA                  top-level compress and inflate tests; W before AW:               pass
                           ``test_top_jobpath_aw_hold``
Segment split, priming     model: ``dv/tests/model/test_segment.py``; top level: not yet    pass
                           covered with several lanes
Match search, bank drops,  ``test_match_lane``; top: ``test_top_compress_sizes``            pass
selection (fast, default)                                                                   (unit)
Token buffer, histograms   top-level compress tests only; histograms not yet covered        pass
Huffman table builder,     not yet covered (model: ``test_deflate_enc.py``)                 --
dynamic blocks, auto
Encoder, framing (raw,     ``test_top_compress`` (fixed, stored)                            pass
zlib, gzip)
Inflate                    ``test_top_inflate``, ``test_top_inflate_mem``,                  pass
                           ``test_top_errors`` (dynamic streams: xfail)
Copy engine; context save  overlapping copies: ``test_top_inflate``; contexts not yet       pass
and restore                covered
Queue QoS, drain, abort    abort: ``test_top_errors_abort``; cap, drain, ring wrap,         pass
                           class-1 latency, weights, nop fence timing:
                           ``test_top_jobpath_qm``
Debug, counters, trace,    not yet covered                                                  --
halt
Reset under traffic        ``test_top_reset``; either domain alone under register traffic:  pass
                           ``test_top_jobpath_reg_reset``
Error interrupt order      ``test_top_jobpath_irq_order``                                   pass
AXI4, AXI4-Lite protocol   checkers bound in every top-level build; ``test_chk_faults``     pass
========================== ================================================================ ========

Verification corner cases
-------------------------

The corner cases of the specification's verification requirements:

========================== ================================================================ ========
Corner case                Tests                                                            Status
========================== ================================================================ ========
a match of length 258 at   lane: ``ml_test_corner`` (the match starts at the segment's      pass
distance exactly 32768     first position and its source is in the priming bytes,           (unit)
that reaches back across a ``P = WIN``; 4096 in bring-up) and ``ml_test_stall``; top, one
segment boundary into      segment: ``test_top_compress_sizes`` (``far258_*``); across the
primed history             segments of a multi-lane job: not yet covered
overlapping copies at      inflate: ``test_top_inflate``; compress side: ``ml_test_corner``  pass
distances 1 to 15          (matches longer than their distance, distances 1 to 15)          (unit)
histograms that push a     compress: not yet covered (dynamic Huffman not yet built);       --
code past 15 bits, or      inflate of a single distance code: fixture
leave a single distance    ``libdeflate_singleton_offset_code.raw`` in ``test_top_inflate``
code
two hash updates to a bank ``ml_test_corner``, cover point ``reread_with_conflict``; top:   pass
in the cycle it is read    ``test_top_compress_sizes`` (``bank_updates_*``)                 (unit)
a queue abort or AXI error unit: ``rd_test_error``, ``rd_test_abort``; top:                 pass
while the aborted job's    ``test_top_errors_abort``, ``test_top_errors_axi``               (unit)
reads are still returning
and its IDs are being
reused
========================== ================================================================ ========

Other verification requirements:

* Output byte for byte equal to the model: top-level compress tests; the lane
  unit test compares tokens, the lane's share of that output.
* Every output inflates to its input with Python's zlib: top-level compress tests.
* Every zlib stream at levels 0 to 9 with the default, filtered, Huffman-only, RLE and fixed
  strategies, raw, zlib and gzip: ``test_top_inflate``; model: ``test_inflate_zlib.py``.
* Protocol checkers bound on both bus ports: ``amp_top_bind.sv``, with ``test_chk_faults``
  showing that each rule can fire.
* Throughput and latency in cycles: lane input rate (above); top-level figures in
  ``test_top_compress_figures`` and ``test_top_inflate_perf``.

Not yet covered
---------------

* Dynamic Huffman coding, the table builder, code-length limits and ``huff = auto``.
* A 258-byte match at distance 32768 across the segments of a multi-lane job.
* Histograms of the token buffer (no unit test; the top level checks them only through the
  output).
* Stateful contexts, debug and trace.
* Read-DMA throughput at 200-cycle latency (no figure).
* Collected coverage of the checkers' cover properties and of the RTL lines and branches.
