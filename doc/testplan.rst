Test plan
=========

This plan lists the features of Amphora-CDE against the tests and cover points that check
them, and the specification's verification corner cases against the tests that reach them.
A feature with no test is marked *not yet covered*. The "Status" column says what was seen
in the ``make test`` run of ``.ci/run`` on this release's tree: *pass* for tests that were run
and passed in both configurations, *xfail* for the expected failures that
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
                                      the model's tokenizer, token for token;
                                      ``test_match_lane_macros.py`` runs the same tests on the
                                      RAM wrappers' macro branch with the macro models
                                      (``doc/units/common_cells.rst``), as
                                      ``dv/tests/top/test_top_macros.py`` does for a compress
                                      and two inflate job sets
``dv/tests/unit/test_huff.py``        Huffman table builder (``amp_huff_builder``) against the
                                      model's result beats
``dv/tests/unit/test_rdma.py``        read DMA (``amp_rdma``) against a Python memory image
``dv/tests/unit/test_rdma_rate.py``   read DMA against the testbench host memory: rate figures
``dv/tests/unit/test_cksum_comb.py``  CRC-32 and Adler-32 combine (``amp_cksum_comb``) against
                                      Python's zlib and the model's combine
``dv/tests/unit/test_inflate*.py``    inflate lane with its copy engine (``amp_inf_lane``) against
                                      the model and Python's zlib
``dv/tests/unit/test_chk_faults.py``  planted faults of the bus protocol checkers
``dv/tests/top/test_top_*.py``        ``amp_cde_top`` with the protocol checkers bound
===================================== ===========================================================

Match-search lane unit test
---------------------------

``tb_match_lane`` (``dv/tests/unit/match_lane``) drives one lane of the configuration with
segment commands and byte streams and takes its token stream. The scoreboard compares every
segment's tokens with ``ampmodel.tokenizer.tokenize_segment`` for the same bytes, priming
length, level and configuration, and the bank-drop count with the model's: ``drop_count_o``
carries no segment tag, so each cycle's drops go to a segment whose span (command accepted to
last token beat) holds that cycle, the earliest one still short of its model count first, and
every segment must get exactly its count with none left over (exact per segment where spans
do not overlap; the pass line logs the drops that fell in cycles of two segments); the sum of
``drop_count_o`` must equal the change of ``bank_drops_o`` over each segment. The token
monitor checks each beat's form (at most ``W`` tokens, no empty beat but the last,
``in_bytes`` equal to the tokens' lengths, literals with distance 0, a beat held while not
taken) and the base test checks that ``busy_o`` falls at the end.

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
``ml_test_rules``      the hash-table rules: 100,000 bytes of one value (every position of   pass
                       a window shares the owner's bucket: the model gives ``W`` literals,
                       387 matches of 258 and one of 146 (server) or 150 (bring-up), 396
                       and 392 tokens); runs of period 2, 3, ``W - 1`` and ``W + 1`` at
                       every offset of a window; 40 three-byte repeats whose fourth byte
                       differs (no match at level default, 3-byte matches at level fast);
                       one exact 3-byte match (length code 257) at level fast that is
                       literals at level default; for every ``E mod W`` a segment whose last
                       three bytes repeat an earlier string followed by 0x00, and one that
                       ends in a 4-byte match at ``E - 4``; a conflict segment; both levels
====================== ===================================================================== ======

Every module compares with the model of the hash width by level (three bytes at level fast,
four at level default) and shared reads. The case builders and construct checks of the rules,
corner, stall and mix modules were run against the model alone, in both configurations. On
the free-running lane (output credits, bank request registers) all five modules pass in both
configurations, on the behavioural RAMs (``test_match_lane``, 10 of 10) and on the macro
models (``test_match_lane_macros``, 10 of 10). No module reads the hash table's debug window
(``doc/known_issues.rst``). At level
default no match of exactly 3 bytes can be found (``doc/compressed_output.rst``, "Hash
table"), and the rules test checks that no expected match of its cases is 3 bytes long there.

Each corner case checks with the model that its expected tokens hold the construct it is
built for (a ``(258, WIN)`` match, no match beyond ``WIN``, a bank drop, a match longer than its
distance), so a case that misses its target fails instead of passing without testing it.

Cover points of the hash table (``match_lane/ml_cover.py``), counted from the definition for
the conflict cases of ``ml_test_corner``, which fails if any is not reached (``ml_test_rules``
requires the shared-read points and ``conflict_other_row`` of its run and conflict cases):

=========================== ===================================================================
Cover point                 Meaning
=========================== ===================================================================
``conflict_other_row``      a hashed position dropped: its bank's owner has another row
``conflict_same_bucket``    a hashed position sharing the read of its bank's owner
``conflict_three``          three or more hashed positions of a window in one bank
``reread_next_window``      a bucket written by window ``k - 1`` and read by window ``k``
``reread_with_conflict``    as above, while a second position of window ``k`` maps to the same
                            bank: two hash updates to a bank in the cycle it is read
``share_reread``            a sharing position of window ``k`` whose bucket window ``k - 1``
                            wrote (the forwarded write reaches the sharing position)
``share_with_match``        a sharing position with a match of 3 bytes or more
``share_and_drop``          one bank of one window with a sharing and a dropped position
=========================== ===================================================================

Figure: ``lane_input_rate_server`` and ``lane_input_rate_bringup``, the lowest input rate of
the three segments of ``ml_test_throughput`` in bytes a cycle from the first to the last
accepted beat (target ``W``: 8 and 4), written to ``figures/`` by ``make test``.

Huffman table builder unit test
-------------------------------

``tb_huff`` (``dv/tests/unit/huff``) connects every compression lane's histogram read-out
(``amp_hist_if``) and code-table result (``amp_htab_if``) of ``amp_huff_builder`` to flat,
lane-packed ports; a driver per lane sends histograms (``ceil(316 / K)`` beats, request fields
held, optional idle cycles), a monitor per lane takes results under random ``htab.ready``
back-pressure and checks that a stalled beat holds its fields and its valid. The scoreboard
pairs each lane's results with its requests in order and compares every beat with
``ampmodel.huffman.HtabLaneModel`` (which follows the lane's bit position ``p`` from
``blk_first`` and the chosen costs): ``HtabInfo`` choice, cost and ``last``; ``HtabCode``
lengths and, where the length is not 0, the bit-reversed code; ``HtabHdr`` bit count and its
bits; bins past 315 must have length 0. Histograms come from ``dv/tests/cases/huff_hists.py``;
where a case needs a property (a 7-bit limit, a stored choice at a given ``p``, a tie) the
inputs are picked with the model and the property is checked again after the run. Every test
has a cycle watchdog and ends with ``busy_o`` low; the common cells' checkers are bound.

====================== ===================================================================== ======
Test (module)          Stimulus and checks                                                   Status
====================== ===================================================================== ======
``hb_test_random``     random token blocks (1 to ``TB`` tokens, stored-candidate literal     pass
                       blocks among them), dynamic and auto, ``blk_first`` at random, from
                       all lanes at once; read-out idle before 20% of beats, ``htab.ready``
                       low in 30% of cycles; auto must pick the cheapest of the three costs
``hb_test_corner``     only the end-of-block code; one literal (two symbols; once and a      pass
                       full block); single distance codes 0, 1 and 29; no distance code;
                       all 286 and 30 bins equal; Fibonacci literal/length and distance
                       frequencies (15-bit limits, server); dyadic histograms whose
                       code-length code needs the 7-bit limit; a full block of the longest
                       extra bits; each under dynamic and auto, spread over the lanes
``hb_test_auto``       a stored choice at each ``p mod 8`` (after a block that ends there);  pass
                       the four ties (stored = fixed, stored = dynamic, fixed = dynamic,
                       all three) at their ``p``; blocks of 65,534 to 131,071 bytes
``hb_test_reset``      two resets under traffic (histograms in flight, results leaving),     pass
                       then random requests that must all match fresh lane models, with no
                       result left over from before the reset
``hb_test_hold``       lane 0's result port held off for 6,000 cycles while every lane       pass
                       sends eight requests; all results must arrive and match, and every
                       other lane must get a result during the hold (the count is logged)
``hb_test_latency``    one request at a time on an idle builder (a 128-bin block, all bins   pass
                       used, both limits, a full token block), then every lane sending
                       six 128-bin blocks back to back; figures below
====================== ===================================================================== ======

Figures (``make test``, no target in the specification; they feed the 4 KiB dynamic
compress target): ``builder_latency_128_<configuration>`` (first histogram beat taken to
last result beat taken, one 128-bin dynamic block, idle builder, ``htab.ready`` high),
``builder_latency_worst_<configuration>`` (the largest of the single requests) and
``builder_issue_interval_<configuration>`` (cycles between results with all lanes requesting
back to back).

A stored choice for a block of 65,535 bytes or more is out of reach of a consistent histogram:
with at most 16,384 tokens, the fixed cost is at most ``9 L + 31 M + 10`` bits (``L`` literals,
``M`` matches; a match costs at most 8 + 5 + 5 + 13 bits), below the stored cost
``8 B + 35`` for any ``B >= 65535`` that the tokens cover. ``hb_test_auto`` therefore checks
the blocks around the 65,535-byte piece with a fixed or dynamic choice; the piece split itself
is checked on the model (``test_huffman.py``, costs against written blocks). A tree deeper
than 15 from Fibonacci weights (the lightest chain found) needs 4,180 symbols, more than a
bring-up block (4,096 tokens and the end-of-block code) holds, so ``hb_test_corner`` asks for
the 15-bit limit in the server configuration only.

Read-DMA unit test
------------------

``tb_rdma`` (``dv/tests/unit/rdma``) connects every requester of the configuration (12 server,
7 bring-up) to a driver and a response monitor, and the AXI4 read channels to a memory model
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
``rd_test_idcap1`` requester 1 holds ``rsp_ready`` low from the start and asks IdCap + 8     pass
                   bursts, the others 3 ranges from cycle 1,200; 150 to 200-cycle memory:
                   requester 1 alone holds ``IdCap`` IDs and never more; the IDs in use
                   (its IDs and the others' bursts in flight) reach ``MO`` and never pass
                   it; every other requester has ``IdMin`` bursts in flight and ends its
                   ranges while requester 1 is held; then requester 1 must receive all its
                   data in order
``rd_test_idcap``  as ``rd_test_idcap1`` with requesters 1 and 2 held (2 from cycle 600):    xfail
                   requester 1 alone holds ``IdCap`` IDs, each held requester at most
                   ``IdCap``, the two together ``MO``; once released both must receive all
                   their data in order. Expected to fail: the others' ``IdMin`` bursts in
                   flight and ranges ended while the two are held (the two hold every ID);
                   the mark takes only that failure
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

Inflate-lane unit test
----------------------

``tb_inf_lane`` (``dv/tests/unit/inflate``) drives one ``amp_inf_lane`` (through
``amp_inf_lane_flat``, with a read cap of 4 chunks of 8 beats) at the bus width of the
configuration (256 bits server, 128 bring-up) with decompress jobs, one at a time. The
source memory (``inf_src_mem.py``) serves the lane's read range (a first-beat latency, idle
beats, abort); the destination (``inf_dst_sink.py``) takes the write command and data as the
write DMA does (bytes past the capacity dropped, ``OUT_OVERFLOW`` in the done report) with
``dat_ready`` stalls. Each job's result (error code, consumed, produced, checksum, error bit
offset) and written bytes must be the model's, and a valid stream's output the original
(checked with Python's zlib). Two probes of the harness (the input buffer's bit position and
the decode loop's start) time every dynamic block from its header's first bit to the decode
start. Every job has a cycle limit (a hang fails) and ``busy_o`` must fall at the end.

====================== ===================================================================== ======
Test (module)          Stimulus                                                              Status
====================== ===================================================================== ======
``inf_test_streams``   Python's zlib at levels 1, 6, 9 in every strategy and format; the     pass
                       bit writer's valid dynamic shapes (15-bit codes, every symbol, single
                       codes, no distance code, repeats across the two length lists, mixed
                       block types); every dynamic-header error class; the dynamic fixtures;
                       a dynamic stream cut by its capacity; the largest two-level tables
                       (852 literal/length and 592 distance entries)
``inf_test_stall``     every third stream of the above with idle source beats (30%), a       pass
                       40-cycle first beat and ``dat_ready`` low in 30% of cycles
``inf_test_tables``    zlib streams of many dynamic blocks (short blocks from a small        pass
                       ``memLevel``; level 9 on 16 KiB): header and table-build cycles per
                       block, worst and mean
====================== ===================================================================== ======

Figures: ``inf_dyn_header_cycles_worst_<configuration>`` and ``_mean_`` (cycles from a dynamic
block's first header bit to its decode start; the specification gives no target), written to
``figures/`` by ``make test``.

Multi-segment compress tests
----------------------------

``dv/tests/top/test_top_segments.py`` runs compress jobs of more than one segment
(``doc/compressed_output.rst``, "Segments") through ``amp_cde_top``. Each output must equal
the model's byte for byte and inflate with Python's zlib, which checks the zlib trailer's
Adler-32 and the gzip trailer's CRC-32 and ISIZE of the whole job; every record field
(consumed, produced, checksum, status) is compared with the model. The expectations are the
specification's, not a build's limits: a build whose testbench statement of its limits
(``amp_predictor.unsupported``) lists multi-segment jobs marks these tests as expected
failures (``xfail_unbuilt``); this release's does not. The status column is that of this
file's run (``pytest -n 2``) on this release, both configurations.

=============================== ============================================================ ======
Test                            Stimulus and checks                                          Status
=============================== ============================================================ ======
``test_top_segments_cases``     the model alone: each lanes job below has one segment per    pass
                                lane; segment 1 of the far-match case starts with the
                                258-byte match at ``WIN`` at level fast and default (no
                                simulation, no mark)
``test_top_segments_lanes``     lanes 2, 3, 4 and 0 (server), 2 and 0 (bring-up); one job    pass
                                per prime (0, 1 KiB, 8 KiB, 32 KiB; bring-up 0, 1 KiB, 4
                                KiB), each just past the size that gives one segment per
                                lane; formats and codings (fixed, dynamic, auto) rotated;
                                100-cycle memory, 20% back-pressure, or all jobs at once on
                                two queues with a small job among them
``test_top_segments_edges``     65536 and 65537 bytes on two lanes, 131073 on three, 524288  pass
                                and 524289 on one lane (two segments one after the other,
                                the second of one byte primed with 32 KiB)
``test_top_segments_1m``        1 MiB on one lane (two 512 KiB segments; make test-long)     pass
``test_top_segments_576k``      a 512 KiB then a 64 KiB segment on one lane                  pass
``test_top_segments_far_match`` the corner case (``dv/tests/cases/seg_cases.py``): two       pass
                                lanes, ``prime = WIN``; segment 1 starts with a match of 258
                                at distance exactly ``WIN`` into its priming bytes; gzip
                                dynamic fast and zlib fixed default; both configurations
``test_top_segments_errors``    ``tc_seg_errors``: SLVERR inside segment 2's own bytes       pass
                                (bring-up: segment 1): the job ends with ``RD_SLVERR``,
                                reads less than 60% (bring-up 80%) of its source ranges, and
                                the queue goes on; abort once reads of three segments are in
                                flight (``ABORTED``, ``QSTATUS.ABORTED``, the queue goes
                                on); caps from the model's staging slots: the second or the
                                first segment too large for its slot although the whole
                                output fits the cap (``OUT_OVERFLOW``), and all slots just
                                large enough (full check); 4 KiB guard bytes on each side of
                                every buffer must be unchanged
``test_top_segments_rate_512k`` ``tc_seg_rate``: the specification's figure (below)          pass
=============================== ============================================================ ======

Figure: ``cmp_512k_mix_rate_lanes4_server`` (``test_top_segments_rate_512k``): 512 KiB of the
mix, lanes=4, level fast, huff dynamic, prime 8 KiB, gzip, input bytes per cycle from the
doorbell to the completion record (target 27); 200-cycle reads returned out of order across
IDs with at most 64 in flight, 200-cycle write responses. Measured: 17.22 B/cycle (30,439
cycles), target missed after two attempts (``doc/known_issues.rst``, "Targets").

Host memory and read-DMA rate
-----------------------------

The top-level host memory (``dv/tb/amp_host_mem.py``) is cocotbext-axi's ``AxiRam`` memory with
its read and write sides replaced: every AR is taken at once and answered after a programmed
latency (fixed or random per burst), bursts of one ID in order; ``set_read_reorder`` returns
the due bursts of different IDs in random order also at a fixed latency, ``set_max_reads``
holds ARREADY low at a number of bursts in flight, ``set_backpressure`` pauses any channel,
write responses have their own latency, and address ranges can answer SLVERR or DECERR. A
read-only form serves unit benches with read channels only.

``test_rdma_rate`` (``dv/tests/unit/rdma_rate``) puts the read DMA's harness (``tb_rdma``)
on it with 200-cycle reads, reordering and the configuration's reads in flight: one requester
reads 512 KiB (64 KiB in bring-up, whose eight reads in flight make a long read slow to
simulate) and four requesters read 128 KiB (16 KiB) together. The bytes must be the memory's
and some bursts must have returned out of AR order. Figures (no target: the bus width bounds
them): ``rdma_read_512k_one_requester_server``, ``rdma_read_128k_four_requesters_server``,
``rdma_read_64k_one_requester_bringup``, ``rdma_read_16k_four_requesters_bringup``.

Checksum combine unit test
--------------------------

``test_cksum_comb`` drives ``amp_cksum_comb`` (``doc/units/checksum.rst``, "Checksum
combine") through a pass-through harness (``dv/tests/unit/cksum``). Expected values come from
Python's zlib over the concatenated bytes, or, for lengths of B too long to hash, from the
model's ``crc32_combine`` and ``adler32_combine`` (``dv/model/ampmodel/checksum.py``, written
from the checksum definitions of the zlib and gzip specifications), which the same file checks
against zlib up to 2**24 bytes. The monitor checks the handshake rules of the unit page:
``req_ready`` low from the cycle after a request until the cycle after its result is taken,
the result first valid exactly 33 cycles after the request, held and stable until taken, and
idle in the cycle after ``clear_i``.

====================== ===================================================================== ======
Test (module)          Stimulus                                                              Status
====================== ===================================================================== ======
``cc_test_values``     lengths of B 0, 1, 2, 31 to 33, 65520 to 65522, 2**16, 2**16 + 1,     pass
                       2**20 (zlib); 2**29, 2**29 + 65521, 65521**2, 2**31, 2**32 - 1
                       (model); empty A, empty A and B; all-0xFF and zero parts that wrap
                       both Adler-32 sums; halves at 0 and 65520
``cc_test_b2b``        60 random requests back to back, results taken at once: one request   pass
                       taken every 34 cycles; 60 more with ``res_ready`` low in half of the
                       cycles
``cc_test_clear``      20 requests, each cleared 1 to 40 cycles after it was taken (during   pass
                       the combine or while its result is held), then a request whose result
                       must be its own
====================== ===================================================================== ======

Without ``rtl/feed/amp_cksum_comb.sv`` the three modules are expected failures, decided from
the file's presence. They were also run against a behavioural stand-in of the unit page (not
committed), which passed them and failed them with a latency of 34, a wrong Adler-32 at the
longest length and a ``clear_i`` that is ignored. The unit holds ``req_ready_o`` low in a
cycle with ``clear_i``, which the monitor allows (no request is taken then).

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

Compress tests: dynamic and auto Huffman coding
-----------------------------------------------

``test_top_compress_cross.py``, ``test_top_compress_dyn.py`` and the dynamic latency figure run
compress jobs through ``amp_cde_top`` (``tc_cmp_jobs``, lanes = 1). Every output is compared
byte for byte with the reference model and inflated by Python's zlib. A job with a ``stream``
check also walks the model's stream with ``dv/tb/amp_stream_parse.py`` (a parser independent of
the model) and fails unless the stream holds the case's construct (block types, a 15-bit
limit, a 7-bit limit of the code-length code, distance codes, a length code); every dynamic
block so walked must send complete codes of at most 15 bits (7 for the code-length code).
Because the block must match the model byte for byte, the construct is then in the block's
output too.

While the build answers ``UNSUPPORTED`` to ``huff = dynamic`` and ``auto`` (``cmp_huff.py``
reads this from ``amp_predictor.unsupported``), the same tests run, their scoreboards check that
answer and every fixed job against the model, and the test then fails with ``FeatureMissing``,
the only failure its xfail mark accepts.

The statuses of this section come from runs of these test files alone (``pytest`` with two
workers), not from a ``make test`` run.

The cross (``test_top_compress_cross``, 33 jobs in six simulations by configuration and huff)
covers format (raw, zlib, gzip) x level (fast, default) x huff (fixed, dynamic, auto) x size
x configuration pairwise: every pair of values of any two factors is in at least one job, which
the module checks when it is collected. Sizes: 0, 1, 3, 257, 258; ``WIN - 1``, ``WIN``,
``WIN + 1`` (32 KiB server, 4 KiB bring-up); ``TB - 1``, ``TB``, ``TB + 1`` literal tokens
(16K server, 4K bring-up). Data kinds text, random, runs, all 256 byte values and the
text-and-binary mix are taken in turn. The jobs (format/level/huff/configuration, input):

======== =====================================================================================
Size     Jobs
======== =====================================================================================
0        raw/fast/fixed/0 ``empty``; zlib/default/dynamic/1 ``empty``; gzip/default/auto/0
         ``empty`` (fixed block)
1        raw/fast/dynamic/1 ``one``; zlib/fast/auto/0 ``one`` (fixed block);
         gzip/default/fixed/1 ``one``
3        raw/default/auto/0 ``text:3``; zlib/fast/fixed/1 ``random:3``;
         gzip/fast/dynamic/0 ``runs:3``
257      raw/default/fixed/1 ``all256:257``; zlib/default/dynamic/0 ``mix:257``;
         gzip/fast/auto/1 ``text:257``
258      raw/fast/dynamic/0 ``random:258``; zlib/default/auto/1 ``runs:258``;
         gzip/default/fixed/0 ``all256:258``
WIN - 1  raw/fast/auto/1 ``mix:4095``; zlib/fast/fixed/0 ``text:32767``;
         gzip/default/dynamic/1 ``random:4095``
WIN      raw/default/fixed/0 ``runs:32768``; zlib/fast/dynamic/1 ``all256:4096``;
         gzip/fast/auto/0 ``mix:32768``
WIN + 1  raw/default/dynamic/1 ``text:4097``; zlib/default/auto/0 ``random:32769`` (all
         stored); gzip/fast/fixed/1 ``runs:4097``
TB - 1   raw/fast/auto/0 ``literals:16383`` (stored); zlib/default/fixed/1 ``literals:4095``;
         gzip/default/dynamic/0 ``literals:16383`` (one dynamic block)
TB       raw/fast/fixed/1 ``literals:4096`` (one block); zlib/fast/dynamic/0
         ``literals:16384`` (one block); gzip/default/auto/1 ``literals:4096`` (stored)
TB + 1   raw/default/dynamic/0 ``literals:16385`` (two blocks); zlib/fast/auto/1
         ``literals:4097`` (stored, then a one-literal fixed block); gzip/fast/fixed/0
         ``literals:16385`` (two blocks)
512 KiB  gzip/fast/dynamic/0 ``mix512k.bin`` (``test_top_compress_cross_512k``, 20-cycle
         memory; server only)
======== =====================================================================================

Status: all six groups and the 512 KiB job pass.

The block types in brackets are checked. Not in the cross: three-way combinations (for
example every format with every huff in each configuration), and sizes between those listed.

``test_top_compress_dyn`` (one simulation per case):

========================= ======================================================== ========
Case                      Stimulus and checks                                      Status
========================= ======================================================== ========
``kinds_dynamic_*``,      text, random, runs, all 256 byte values and the mix      pass
``kinds_auto_*``          (5,000 and 6,000 bytes) under dynamic and auto, both
                          configurations, formats and levels in turn; random
                          under auto must be all stored blocks; fixed on
                          ``all256`` and ``mix``
``zeros_*``               zlib of 65,521 zero bytes (Adler-32 ``s2`` reaches the   pass
                          modulus), dynamic and auto; raw 499 zero bytes, fixed
                          and dynamic: length symbol 284 used, one distance
                          symbol
``dist_codes_*``          a 12-byte period (one distance symbol other than 0) and  pass
                          literals only (none): the block uses that many distance
                          symbols and sends two distance codes of length 1
``deep_code_server``      ``deep_code``: a literal histogram of a Fibonacci chain  pass
                          beside 31 near-equal counts, whose unlimited Huffman
                          code is 16 bits deep; the block must send 15-bit codes,
                          complete; dynamic, and auto (which must pick dynamic).
                          Server only: the bring-up block of 4K tokens cannot
                          hold such a histogram
``deep_cl_code_bringup``, ``deep_cl_code``: literals whose code lengths spread     pass
``deep_code_server``      over 4 to 11 bits in no order; the code-length code's
                          unlimited tree is 9 deep and must be sent within 7
                          bits, complete; both configurations
``auto_each_*``           auto picks stored (20,000 random bytes), fixed (5        pass
                          bytes), dynamic (4 KiB text), and all three in one
                          stream, block after block (``three_codings``)
``blocks_bringup``        40,000 bytes of the mix, dynamic (five dynamic blocks,   pass
                          each with its own codes) and auto
``backpressure_*``,       dynamic and auto jobs with 30% / 40% paused cycles on    pass
``latency200_*``          every channel and unaligned buffers, and with
                          200-cycle memory: the same bytes as the model
========================= ======================================================== ========

Figure: ``cmp_4k_dynamic_latency_server`` (``test_top_compress_latency_4k_dynamic``): the
4 KiB text job of ``cmp_4k_fixed_latency_server`` with ``huff = dynamic``, measured in the same
``make test`` run (target 2,400 cycles from doorbell to completion; fixed: 1,200). The same
target on data that uses most bins: ``cmp_4k_fixed_latency_bins_server`` and
``cmp_4k_dynamic_latency_bins_server`` (``test_top_compress_latency_4k_bins[fixed]``,
``[dynamic]``): fourteen 4 KiB binary-record inputs (``field_records`` of thirteen seeds: a
4-byte counter with a flag byte, random 8-byte groups, runs of 1 to 40 bytes, rising 16-bit
values; and ``bin_records``: counters, random bytes and runs; the test checks that the model's
tokens of each use at least 272 of the 286 literal/length bins) and thirteen 4 KiB inputs of
random bytes with no three-byte string repeated (``literals`` of thirteen seeds: no match, so
4,096 literal tokens; the test checks that each uses all 257 literal and end-of-block bins),
each raw, zlib and gzip, one job at a time on an idle block, 81 jobs in one simulation. The
figure is the worst job's cycles from the doorbell write to the completion record's last data
beat, naming its input and format, with the range of each input kind; the test fails when it
is over its target, and a wrong answer fails the simulation.

Debug and performance unit tests
--------------------------------

``dv/tests/top/test_top_dbg.py`` (tests in ``dv/tests/top/tc/tc_dbg_*.py``), from
``doc/registers.rst`` and ``doc/units/debug_perf.rst``. Expected counts come from the model
(``ampmodel.perf``: the compress counts from the tokens of each segment and the coding of its
blocks, the inflate counts from the model's inflate of the stream), the bus counts from the
test's own count of the AXI4 handshakes, and every record and output from the scoreboards as
in any top-level test. ``dv/tests/model/test_perf.py`` checks the model's counts against the
bins of PERF_SEL, the token sums, a walk of the output stream, streams of Python's zlib of
known structure (Huffman-only, level 0 with a full flush) and the symbol count of
``gen_inf_cases``' own decoder.

======================================== ============================================================ ======
Test                                     Checks                                                       Status
======================================== ============================================================ ======
``test_top_dbg_counts[*-compress]``      every compression-lane event on every lane (bytes in and     pass
                                         out, literal and match tokens, the eight match-length
                                         bins, bank drops, blocks by coding, six stall stages),
                                         runs of a known 6 KiB raw dynamic job and a BAD_LEVEL job
                                         as the counters allow: per event the sum over lanes equals
                                         the model's count, one lane counts bytes; DOORBELLS 2,
                                         JOBS_DONE 2, JOB_ERRORS 1; AXI_RD_BEATS, AXI_WR_BEATS and
                                         the eight AXI_RD_LAT_BIN bins against the port's own
                                         handshakes; no AXI error; stalls at most CYCLES
``test_top_dbg_counts[*-inflate]``       the same for the inflate-lane events on a zlib level-6       pass
                                         stream with a full flush (INF_SYMBOLS and INF_BLOCKS are
                                         compared, and reported, apart)
``test_top_dbg_controls``                ENABLE, snapshot (held until the next), FREEZE over a job,   pass
                                         CLEAR (also under FREEZE), PERF_SEL setting its counter
                                         to 0, NONE; CYCLES against the test's cycle count; no
                                         overflow without a wrap; preload of each half; a carry
                                         into the upper half; DOORBELLS from 2**64-1 to 0 in each
                                         PERF_OVF word, IRQ_STATUS.CNT_OVF and ``irq_o``, CNT_OVF
                                         held while PERF_OVF is set, W1C order; CYCLES wrap
``test_top_dbg_ring``                    six jobs of every kind on two queues into a 4-record ring:   pass
                                         every field against the descriptor and completion record,
                                         stamps, seq, the wrap, TRACE_RING_HEAD, memory holding
                                         the newest records, RING_EN off, then on: slot 0, seq 1
``test_top_dbg_trace[queue]``,           TRACE_TRIG on queue, job_id 0x2a (not 0x29 or 0x12a), error  pass
``[job_id]``, ``[error]``,               code BAD_LEVEL (not BAD_FLAGS), any error: not fired by
``[error_any]``                          the jobs before, fired by the right event, the only marked
                                         entry, POST_DEPTH entries after it, then stopped; every
                                         entry (kind, queue, code, value, path, stamp) against the
                                         jobs in order; TRACE_RD_DATA_HI latch rule; restart
``test_top_dbg_trace[none]``             bring-up: nops until the 256 entries wrap; neither           pass
                                         triggered nor stopped; the newest 256 events in order
``test_top_dbg_halt_job[compress]``,     HALT_JOB while idle (DBG_STATUS, STATUS.HALTED); two jobs    pass
``[inflate]``                            held; DBG_STEP releases exactly one; halted again; resume;
                                         both outputs equal the unhalted run's; DBG_WIN_DATA read
                                         while halted OKAY and SLVERR while running
``test_top_dbg_halt_block[compress]``,   HALT_BLOCK on a job of three or more blocks: WHERE_BLOCK,    pass
``[inflate]``                            one block a DBG_STEP, output equal to the unhalted run's
``test_top_dbg_cost``                    the figure below                                             pass
``test_top_dbg_halt_window[*-inflate]``  HALT_JOB after a job: WIN_INF_HIST of the lane that ran a     pass
                                         7,001-byte inflate holds its last 4 KiB of output (ring
                                         position ``n mod 32768``, the partial newest word too);
                                         word 8192 SLVERR; SLVERR after HALT_NONE; a second run
``test_top_dbg_halt_window[*-compress]`` the same for WIN_CODES after a raw dynamic compress: words   pass
                                         0 to 315 equal the canonical codes and lengths of the
                                         model's last dynamic block (parsed by
                                         ``amp_stream_parse``); word 316 SLVERR
``test_top_dbg_halt_block_window[*]``    HALT_BLOCK on a raw dynamic compress of three token blocks   pass
                                         of literals: at each block boundary after the first,
                                         WIN_HIST of the lane holds the last closed block's
                                         literal/length and distance counts and WIN_CODES its
                                         codes (the model's blocks, parsed by
                                         ``amp_stream_parse``); one block a DBG_STEP
``test_top_regs[PERF-*]``,               every register of the regions; counters 8 to 47 of           pass
``[TRACE-*]``, ``[DBG-*]``               bring-up answer SLVERR; PERF_CNT writes (preload) and the
                                         trace read-back tested above
======================================== ============================================================ ======

Figures: ``dbg_trace_on_loss_compress_server`` and ``dbg_trace_on_loss_inflate_server``
(``test_top_dbg_cost``): the cycles from doorbell to completion record of a 64 KiB compress
(lanes 1, fast, dynamic) and a 32 KiB zlib level-6 inflate of the mix, 200-cycle memory, with
every counter selected and enabled, the on-chip trace recording (TRIG_NONE) and the trace ring
written, against the mean of a run before and a run after with all of them off, in one
simulation (target under 1%).

``make ratio`` (``dv/ratio.py``) prints the model's sizes (bit-exact to the block) at level
fast and default, ``huff = auto``, beside zlib levels 1 and 6, per file and in total, with the
design's aims (fast at most 105% of zlib level 1, default at most zlib level 1); ``HUFF=fixed``
compares with zlib's ``Z_FIXED`` strategy. It is not part of ``make test``.

Driver, gather and inflate read tests
-------------------------------------

Written from ``doc/descriptors.rst``, ``doc/units/gather.rst``, ``doc/units/inflate_lane.rst``
and ``doc/registers.rst``; expected values from the model (``ampmodel.gather`` resolves a
gather list into the source the model compresses or inflates) and Python's zlib.

====================================== ============================================================ ======
Test                                   Checks                                                       Status
====================================== ============================================================ ======
``test_top_driver_builds``             ``sw/amp_cde.c`` compiles with ``-std=c11 -Wall -Wextra      pass
                                       -Werror`` into a shared library
``test_top_driver[cfg*]``              the C driver, loaded with ctypes in a cocotb bridge thread   pass
                                       with the testbench's register and memory hooks: init and
                                       CAPS, two queues with MSIs, compress (zlib dynamic, gzip
                                       fixed default, raw auto), decompress, nop, BAD_LEVEL, a
                                       first/middle/last stateful stream on one context record,
                                       HALT_JOB with one DBG_STEP and resume; every record and
                                       output against the model, the record the driver returns
                                       equal to the block's; counters (doorbells, jobs, errors,
                                       compress bytes in, inflate bytes in and out, summed over
                                       lanes) against the model; one trace-ring record per job;
                                       the job_id 0x2a trigger
``test_top_driver_gather[cfg*]``       the same with gather lists written by                        pass
                                       ``amp_cde_desc_gather`` for a compress, a decompress and
                                       each job of the stateful stream
``test_top_gather[cfg*-*]``            one element, 7 elements of 1 to 4,097 bytes with zero-length  pass
                                       ones, 100 elements with zero-length first, middle and last,
                                       entries past the last byte used (one with a bad address);
                                       compress one lane (fixed, dynamic, auto) and two lanes in
                                       segments with priming; decompress (zlib levels 0, 1, 6);
                                       list SLVERR, element SLVERR, a list short of the source
                                       (compress and decompress: GATHER_LIST), an entry address
                                       with bit 48 (GATHER_LIST), gather_count 0 (BAD_LENGTH),
                                       each followed by the good job
``test_top_inflate_reads[cfg0-*]``     server: every inflate lane busy, 200-cycle reads, write      pass
                                       back-pressure, a stateful last job reading its record:
                                       each job's bursts in flight on the AXI port at most the
                                       page's cap C (2 C at odd source offsets), its bytes at
                                       most C (K + one beat)
``test_inflate_fill[0]``, ``[1]``      unit: dynamic headers with mostly zero litlen lengths        pass
                                       (text, digits, four letters) and almost none (the mix,
                                       literal-heavy data): cycles from the header to the decode
                                       start at most the page's bound for that header (hand-over
                                       3, parse ``22 + ceil(S / 2)``, the longer fill with the
                                       zero-length skip, plus one) and at most 884
====================================== ============================================================ ======

Zstandard tests
---------------

``dv/tests/model/test_zstd_*.py`` (the model against the zstandard package and the zstd tool)
and ``dv/tests/top/test_top_zstd.py`` (tests in ``dv/tests/top/tc/tc_zstd_*.py``), from
``doc/descriptors.rst`` ("Zstandard frames") and the Zstandard format; frames are written at
test time by ``dv/tests/cases/gen_zstd_cases.py``. Expected records and outputs come from the
model (``ampmodel.zstd``), whose valid outputs equal the package's.

======================================== ============================================================ ======
Test                                     Checks                                                       Status
======================================== ============================================================ ======
``test_zstd_model``                      package levels -7 to 19 and the zstd tool's levels, with and pass
                                         without checksum and content size, empty and one-byte
                                         content, RLE blocks, windows 1 KiB to 8 MiB, far matches
                                         past 32 KiB, several and skippable frames: model output
                                         equals the package's; every literals type, stream count,
                                         tree form, sequence mode and repeat-offset case reached; the
                                         format's own FSE, Huffman and repeat-offset examples
``test_zstd_errors``                     68 frames corrupted at a known field, each with the code,    pass
                                         offset and surviving output worked out from the frame's
                                         layout; truncation at every byte and field; 1,000 random bit
                                         flips against the package
``test_zstd_job``                        format-3 descriptor checks (compress and stateful            pass
                                         UNSUPPORTED, format 5 BAD_FORMAT) and the record fields of a
                                         format-3 job
``test_top_zstd[*-raw_rle*]``            raw and RLE frames through the block in both configurations, pass
                                         also under memory stalls, and their frame and block header
                                         errors and truncations: records and outputs against the
                                         model
``test_top_zstd[*-mixed_formats]``       Zstandard jobs among zlib and gzip jobs                      pass
``test_top_zstd_gather``                 a format-3 job whose source is a gather list                 pass
``test_top_zstd_gather_far[*]``          a gather job of one frame whose match reaches 33,000 bytes   pass
                                         back (in the sequence holding the literals, or after a raw
                                         block), the list below or above the destination, both
                                         configurations: ZSTD_HISTORY at the sequence bitstream,
                                         nothing of the sequence written (gen_zstd_far.py)
``test_top_zstd[*-compressed*]``         frames with compressed blocks (package levels, the zstd      pass
                                         tool, text, zeros, treeless, four-stream and RLE-mode
                                         frames) and every error class inside them: records and
                                         outputs against the model
``test_top_zstd[cfg0-large]``            frames with windows past 32 KiB and far matches (offsets up  pass
                                         to 245 KiB): history read back from the destination after
                                         its write responses; records and outputs against the model
``test_top_zstd_rate``                   output bytes a cycle per lane, zstd level 3 of the 512 KiB   pass
                                         mix, both lanes busy (design aim 4; make test-long)
``test_top_zstd_block_edges[*]``         the frame layer's block-size and content-size corners,       pass
                                         both configurations, one queue, each error job followed by
                                         a valid one (``gen_zstd_block_edges.py``): empty raw and RLE
                                         blocks first, last, back to back, between others and alone
                                         (single-segment with a content size of 0 too); RLE blocks
                                         of 1 byte, 128 KiB and the window (1 KiB, 2,816 bytes, a
                                         single-segment size), raw blocks of 1 byte and of the
                                         window; 300 tiny blocks, 40 tiny frames; blocks one over
                                         the maximum (``ZSTD_BLOCK_SIZE``); ``Frame_Content_Size``
                                         of 1, 2, 4 and 8 bytes with and without
                                         ``Single_Segment_Flag`` equal to the content (200 tiny
                                         blocks too), one over and one under after a raw, RLE,
                                         compressed (literals only, and a sequence) or empty raw or
                                         RLE last block, after 120 tiny blocks and after a 128 KiB
                                         block, passed before the last block, ``2**32 + 5`` against
                                         5 bytes, and in a third frame (``ZSTD_CONTENT_SIZE``, at
                                         the last block header); the checksum right
                                         and wrong after an empty last block (``ZSTD_CHECKSUM``);
                                         frames and skippable frames mixed in one job, a last frame
                                         of empty blocks; a compressed block right after raw, RLE
                                         and empty blocks whose match reaches to its frame's first
                                         byte, or one byte before it (``ZSTD_OFFSET``, into the
                                         frame before); the empty-block and content-size groups
                                         again under 150-cycle reads, 40-cycle write responses and
                                         30% paused cycles. Each record field, the output and no
                                         write past it against the rule's answer (zstandard
                                         package, xxhash), which the model's must equal
======================================== ============================================================ ======

LZ4 block tests
---------------

``dv/tests/model/test_lz4_model.py`` (the model against Python's lz4.block and hand-made
blocks) and ``dv/tests/top/test_top_lz4*.py`` (tests in ``dv/tests/top/tc/tc_lz4_*.py``),
from ``doc/descriptors.rst`` ("LZ4 blocks", its error table, "Descriptor checks", the record's
checksum, "First error") and "LZ4 Block Format Description"; blocks are written at test time by
``dv/tests/cases/gen_lz4_cases.py`` (lz4.block of the project's inputs, and a block writer
whose invalid blocks carry the code, offset and output worked out from their layout).
Expected records and outputs come from the model (``ampmodel.lz4``), whose valid outputs
equal lz4.block's. Were ``lz4`` listed in the testbench's statement of the build's features
(``amp_predictor.UNBUILT``), the top-level tests would check the build's ``BAD_FORMAT`` answer
to every format-4 job and be strict expected failures (``lz4_top.xfail_unbuilt``); this build
has LZ4 blocks, so the list is empty and they check the specification's results.

======================================== ============================================================ ======
Test                                     Checks                                                       Status
======================================== ============================================================ ======
``test_lz4_model``                       literal lengths 0 to 15, 15 + 255 k and others, match        pass
                                         lengths 4 to 19, 19 + 255 k, offsets 1 to 15 overlapping,
                                         16, 32768, 32769, 40000, 65535, the empty block, a last
                                         token with its match nibble set; lz4.block of text,
                                         records, random and runs, 1 B to 65,553 B, in default, fast
                                         and two high-compression modes, and 200 KiB with offsets
                                         past 32 KiB: model output equals lz4.block's and the
                                         input, CRC-32, consumed; 25 invalid blocks (offset 0,
                                         offsets past the output, the source cut in every field,
                                         ending after a match, room for literals and for a match,
                                         a long match length, gather offsets past 32 KiB) each
                                         against its code, offset and output, and rejected by
                                         lz4.block where the format rejects it; lengths past
                                         ``2**32 - 1``; every cut of three blocks; exact room;
                                         format-4 descriptor checks; the record after a write
                                         error
``test_top_lz4[*-package*]``             lz4.block blocks of the project's inputs, 1 B to 20 KiB,     pass
                                         both configurations, batches on two queues (the server
                                         configuration must run two jobs at once), also under
                                         150-cycle reads, 40-cycle write responses and 30% paused
                                         cycles: records and outputs against the model
``test_top_lz4[*-hand]``                 the hand-made blocks of every length class, offsets 1 to 16, pass
                                         the edges and blocks that break the end-of-block
                                         conditions, one with a destination of its exact size
``test_top_lz4[*-invalid]``              the invalid blocks of jobs without gather                    pass
``test_top_lz4[*-far]``                  offsets 32769 and 65535 (server) and lz4.block of 70 KiB     pass
                                         with repeats 33,000 to 80,000 bytes back: history read back
                                         from the destination
``test_top_lz4[*-mixed]``                LZ4 jobs, valid and invalid, between zlib, gzip and          pass
                                         Zstandard jobs (each lane changes format from job to job)
``test_top_lz4[*-corrupt]``              40 (bring-up 20) lz4.block blocks with bytes replaced, cut   pass
                                         short or given a destination smaller than the output, by a
                                         fixed seed
``test_top_lz4[cfg0-large]``             200 KiB of the mix and of the far input, default and level   pass
                                         12 (make test-long)
``test_top_lz4_axi_err[*]``              a destination write burst answered SLVERR or DECERR (the     pass
                                         record of ``after_write_error``: produced X, the CRC-32 of
                                         the X bytes, the failed burst at X) and a source read
                                         answered SLVERR or DECERR (partial-job rules), a write error
                                         38,000 bytes into a block with offsets past 32 KiB, each
                                         followed by a good job
``test_top_lz4_gather[*]``               gather jobs: offset 32769 (``LZ4_HISTORY``, no byte of the   pass
                                         match written), an offset past the output
                                         (``LZ4_OFFSET``), offset 32768 and a five-element lz4.block
                                         block (decoded)
``test_top_lz4_desc[*]``                 format 4 on compress jobs and with first, middle or last     pass
                                         (``UNSUPPORTED``), a format above 4 (``BAD_FORMAT``),
                                         middle with last (``BAD_FLAGS``), first with last
                                         (decoded), each followed by a good LZ4 job
======================================== ============================================================ ======

Review findings, soak and sign-off
----------------------------------

Tests written from the pages and the specification for the defects and holes that review
found, the top-level soak, and the sign-off targets.

======================================== ============================================================ ======
Test                                     Checks                                                       Status
======================================== ============================================================ ======
``test_dbg_cnt_wrap[*]``                 unit bench of amp_dbg_cnt: a snapshot in every cycle around  pass
                                         the wrap of the low half and of the whole counter reads a
                                         whole number of counted cycles; the overflow flag set
                                         exactly at the wrap, and its clear
``test_top_dbg_win_hash[*]``             WIN_HASH rows at a job boundary after a level-fast and a     pass
                                         level-default job against the model's hash table (positions,
                                         W + 1 bytes, slot valid, current flag, epochs)
``test_top_dbg_cost_bench_*``            counters and trace on against off in one run on the 512 KiB  pass
                                         compress benchmark (make test-long) and the two-lane inflate
                                         benchmark
``test_top_dbg_trig[*]``                 queue trigger on dispatch entries, job-id trigger on a       pass
                                         completion, error trigger on the AXI error entry, POST_DEPTH
                                         above the trace size
``test_top_dbg_lat_wrap``                a read latency of 65,536 cycles or more counts in the last   pass
                                         bin
``test_top_dbg_step_one[*]``             one DBG_STEP runs one block on one lane with two lanes held; pass
                                         no dispatch under HALT_BLOCK
``test_top_qm_fault_holds[*]``           a faulted queue dispatches nothing more, also behind a nop   pass
                                         whose record write failed
``test_rdma_one_requester_ids``          one bring-up requester alone holds more than 2 of the 8 IDs  pass
                                         (its cap of 4)
``test_top_adler_edge_*``                Adler-32 sums reaching exactly 65521 in compress and inflate pass
                                         jobs
``test_top_cksum_combine_s1_zero``       the two-segment checksum combine with a first-part s1 of 0   pass
``test_top_compress_auto_tie``           huff=auto on a block whose fixed and dynamic costs are       pass
                                         equal: the choice and the size against the model
``test_top_jobpath_aw_hold_full``        AWREADY held until WVALID with the writes outstanding at     pass
                                         their limit: no deadlock
``test_top_segments_jobs_behind``        multi-segment jobs with jobs of every coding behind them,    pass
                                         posted at once and at six delays, two and four lanes
``test_top_jobpath_qm[*-head_poll]``     QHEAD read back to back during four queues' fetches: never   pass
                                         back, never past the posted jobs
``test_top_jobpath_reg_pair``            a register write and read issued in the same cycle, each     pass
                                         answered with its own value
``test_rdma[*-rd_test_abort_held]``      an abort while a beat is held: no beat of an aborted range   pass
                                         after it
``test_top_soak[*]``                     seeded random mix over every queue with classes and weights  pass
                                         2 to 15: compress of every coding, level, lane count, prime
                                         and format, decompress, stateful chains, gather lists, nops
                                         and aborts; latency, out-of-order reads with R beats
                                         interleaved across IDs, back-pressure; outstanding counts;
                                         three seeds in make test, four of 2,000 jobs under make
                                         test-long (not run this release)
every top-level test                     host-memory guard (dv/tb/amp_mem_guard.py): destination      pass
                                         poisoned before each job; every byte of [dst, dst +
                                         produced) written, nothing past produced or after the record
                                         (multi-segment compress excepted past produced);
                                         context-record and trace-ring writes inside their own places
``test_top_err_matrix[*]``               AXI error matrix: twelve requesters x SLVERR/DECERR x first, xfail
                                         middle and last beat, both configurations; consumed,
                                         produced and checksum against the model's partial answer;
                                         one case a requester and configuration in make test, the
                                         rest under make test-long (not run)
``test_top_err_dst_writes[*]``           the first, second or fourth destination burst answered       pass
                                         SLVERR (DECERR once): decompress of clean zlib, gzip and
                                         Zstandard streams (one frame, or frames of 200 bytes) and of
                                         streams failing later in the source, compress of every
                                         format and coding on one lane, both configurations: WR_*
                                         code, produced up to the failed burst, those bytes and
                                         their checksum; the queue continues
``test_top_zstd_frames_wr_err[*]``       12 to 30 Zstandard frames of 20 to 200 bytes (raw, RLE and   pass
                                         compressed blocks, with and without the content checksum) in
                                         one decompress job, reads 10 cycles, write responses 200 to
                                         650 cycles, the second, third or fourth destination burst
                                         answered SLVERR, the destination at offsets 0 to 200 of its
                                         burst block, both configurations: WR_SLVERR, produced the
                                         failed burst's first byte, the checksum of the last frame
                                         ending within it (or of none), those bytes; the queue
                                         continues
``test_top_zstd_wr_err_corners[*]``      Zstandard jobs with one failed write burst at the rule's     pass
                                         corners, both configurations: the first burst failed (X =
                                         0), a first burst of one byte, empty and skippable frames at
                                         X, six frames ending in one burst, a frame ending one byte
                                         before X, write responses of 1 to 4 cycles, responses 16 *
                                         MW * B cycles late (the write credits run out) with the
                                         failed burst past MW + 14 bursts of frame ends, three jobs
                                         back to back on one lane (offsets 0, B - 8, 11): record,
                                         bytes, checksum; the server's late-response case under make
                                         test-long
``test_top_zstd_frames_wr_stress[*]``    150 to 450 Zstandard frames of 1 to 40 bytes (raw, RLE and   pass
                                         compressed blocks, with and without the content checksum,
                                         skippable frames before one in ten) in one decompress job,
                                         so that nearly every destination burst holds frame ends;
                                         write responses 600 to 1,500 cycles, in four cases 6,000
                                         (bring-up) or 50,000 (server) for the job's bursts so that
                                         the configuration's 4 or 32 writes await B (the bus count
                                         must reach the limit); the first burst (X = 0), the second
                                         (an unaligned head of 1 or 5 bytes), the 20th (server) or
                                         30th (bring-up) with a frame ending at X (in bring-up then
                                         an empty frame, whose checksum is the record's), or the
                                         job's last burst answered SLVERR, both configurations:
                                         bursts start at their 8-beat blocks, WR_SLVERR, produced X,
                                         the checksum of the last frame ending within X (or of none),
                                         those bytes; the next job on the queue completes with the
                                         model's record
``test_top_seg_wr_err[*]``               multi-segment compress, a write burst of a segment's own     pass
                                         answered SLVERR or DECERR: segment 0's first burst, segment
                                         0's last while segment 1 still reads its source, a burst in
                                         the middle of a segment written at its final address after
                                         its release; lanes 2 (both configurations) and 4 (server),
                                         zlib and gzip, stored, fixed and dynamic: WR_* code,
                                         produced at the failed burst's first byte, those bytes the
                                         model's stream, consumed = src_len; the queue's next
                                         two-lane job against the model; the checksum compared with
                                         the source's in the four cases whose later segments had
                                         read their source, not in the five where they still read
                                         it (not specified after an error; a pytest run, not the
                                         ``.ci/run``)
``test_top_seg_table_move_err[*]``       two two-lane stored jobs in both job-table entries, each     pass
                                         with its segment 1 staged and moved, the second move given
                                         to the mover while the first runs (server side by side,
                                         bring-up as the lanes free); SLVERR on the first move's
                                         next burst or the second move's second: the failing
                                         record per "First error", the other job's record and output
                                         the model's, a job on each queue after them
``test_top_abort_matrix[*]``             aborts of five job kinds in their phases (queued, reads,     pass
                                         writes, move, unfetched), both configurations; ten in make
                                         test, the rest under make test-long; a job aborted before
                                         dispatch reads none of its source (for a gather job: its
                                         list and the elements it names)
``test_top_axi_limits[*]``               outstanding limits reached and never passed at the AXI port: pass
                                         every requester busy; 64 reads and 32 writes (server), 8 and
                                         4 (bring-up)
``test_top_axi_limits_subset[*]``        only the inflate lanes and two compression lanes (bring-up:  pass
                                         the inflate lane and one) busy on stored-block jobs,
                                         1,000-cycle reads and write responses: reads reach 64 (8),
                                         writes 32 (4), never more; outputs against the model
``test_top_inflate_bytes[*]``            stateful decompress fed one source byte a job (stored,       pass
                                         fixed, dynamic streams), two copies in turn; bring-up stored
                                         in make test, the rest under make test-long
``test_top_seg4_bench[*]``               the benchmark with, on the same data in one run, lanes=1 and pass
                                         lanes=4 prime=32K sizes (3% rule); nothing past produced
``test_top_seg4_random[*]``              random data on four lanes, huff=auto, every block stored,    pass
                                         rate as a figure
``test_top_seg4_held_overflow[*]``       compressible head, incompressible tail: later segments       pass
                                         larger than the on-chip hold
``test_top_seg4_back_to_back``           two four-lane jobs on one queue posted together; nothing     pass
                                         past produced
``test_top_seg4_jobs_behind[*]``         stored or auto-on-random four-lane job with jobs of every    pass
                                         coding behind it, and a dynamic one with stored jobs behind
``test_top_seg4_stop[*]``                abort or SLVERR while every lane holds encoded bytes:        pass
                                         record, a prefix-valid partial stream, reads and writes end,
                                         IDs reused, the queue continues
``test_top_seg4_small_jobs[*]``          64 KiB and 4 KiB jobs over 16 queues, four at once:          pass
                                         aggregate input bytes a cycle (design aim 28) as a figure
``test_top_seg4_table_back_to_back``     two multi-segment jobs back to back on one queue and on two  pass
                                         (bring-up on one): job 2's first source read before job 1's
                                         completion record (two-entry job table); both outputs
                                         against the model
``test_top_seg4_table_small_behind``     a four-lane dynamic job with eight whole 4 KiB jobs behind   xfail
                                         it on four queues: each lane's next source read within 800
                                         cycles of its last (bound derived from the specification's
                                         schedule)
``test_top_seg_whole_free[*]``           two two-lane jobs holding both job-table entries, their last pass
                                         write responses held back; a 4 KiB job behind them starts
                                         within 100 cycles of the first lane no segment wants (bound
                                         derived in the test) and completes before them
``test_top_seg_limit_timing[*]``         a job whose segment 1 outgrows its staging slot but fits the pass
                                         room after segment 0, run side by side and behind a busy
                                         lane: the model's record both times (two lanes:
                                         ``OUT_OVERFLOW``; one lane, two segments one after the
                                         other: complete, output against the model)
``test_top_err_matrix[*-move-*]``        a two-segment job whose second segment outgrows its output   pass
                                         hold, so it is staged and moved; SLVERR and DECERR on the
                                         move's reads: produced ends before the failed segment
``test_top_seg_move_err[*]``             a two-segment stored job of random bytes (80 KiB bring-up,   pass
                                         400 KiB server) whose second segment outgrows its output
                                         hold, is staged and moved; SLVERR on the move's first,
                                         second or twelfth write burst, raw, zlib and gzip:
                                         WR_SLVERR, produced at the failed burst's first byte (the
                                         write DMA's burst rule), those bytes the model's stream; the
                                         queue continues
``test_top_seg_move_err4[*]``            four-lane server job of 749,568 bytes (segments of 147,456   pass
                                         to 229,376 bytes) whose segments 1 to 3 outgrow their output
                                         holds, so each is staged and moved; fixed and dynamic coding
                                         of random bytes and of a text or mix head before random
                                         bytes; SLVERR or DECERR on the second or third move's first,
                                         second, sixth, ninth or thirtieth write burst (the earlier
                                         moves OKAY), the destination off word and burst boundaries:
                                         WR_* code, produced at the failed burst's first byte, those
                                         bytes the model's stream, consumed = src_len and the
                                         source's checksum; a four-lane job on the queue after it
                                         against the model; two cases in make test, four under make
                                         test-long
``test_top_seg_move_err_queued[*]``      a four-lane stored job of 768 KiB of random bytes (server)   pass
                                         whose segments 1 to 3 are staged and moved: the move of
                                         segment 2 or 3 (given to the mover while the one before it
                                         runs) or a late burst of segment 1's (moves behind it
                                         drained) takes SLVERR on a write burst, on a read of its
                                         staging slot, or on both (the write burst first in stream
                                         order); or segment 2's staged write fails while segment 1's
                                         move runs, with or without that move failing later; one case
                                         with ``F_2`` on a burst block boundary: WR_SLVERR and
                                         produced = X (the move's failed burst), ``F_2`` after the
                                         staged error alone, RD_SLVERR and produced = ``F_i`` after
                                         the read error alone, those bytes the model's stream; the
                                         queue continues; four cases in make test, six under make
                                         test-long
``test_tail_blocks`` (model)             the tail-block rule of doc/compressed_output.rst on the      pass
                                         model: each boundary, boundaries dropped for short segments,
                                         a TB close next to a boundary, a match across a boundary, no
                                         empty block, both configurations, dynamic and auto, fixed
                                         and one-segment jobs unchanged; outputs inflate
tail-block checker                       ``amp_tok_tail_chk`` bound on every token buffer: the        pass
                                         stage's handshake, a close beat holds a token, at most one
                                         boundary passed a beat; covers of a split beat
write-requester and job checkers         ``amp_wr_if_chk`` on every write-DMA requester port and      pass
                                         ``amp_job_if_chk`` on both job interfaces (every top-level
                                         build): handshakes, whole beats, dones in command order
                                         against a model of the commands, the per-requester cap,
                                         done tags as dispatched, class readiness at dispatch;
                                         planted faults in the unit pages' "Checks"
read-DMA list and ring checkers          ``amp_rdma_list_chk`` and ``amp_rdma_ring_chk`` bound in     pass
                                         every read-DMA and top-level test (issue-order lists, replay
                                         rings)
far-history checkers                     ``amp_inf_far_chk`` and ``amp_zstd_far_chk``: far reads      pass
                                         inside ``[dst, dst + produced)`` and after the write
                                         responses of their bytes
Zstandard write-error checksum checker   ``amp_zstd_wr_ck_chk`` on ``amp_zstd_wr_ck`` (every          pass
                                         top-level build; run in the Zstandard and destination
                                         write-error tests): the checksum changes only to that of a
                                         frame whose end the acknowledged bytes reach, in frame
                                         order; when not busy it is the last such frame's; after a
                                         dropped entry neither the acknowledged bytes nor the
                                         checksum change; cover ``FifoAtMaxWrOut_C``, the FIFO at
                                         ``MaxWrOut`` entries or more (reached by
                                         ``test_top_zstd_frames_wr_stress``, both configurations).
                                         ``test_unit_zstd_wr_ck``: the unit in a harness (DataW 128,
                                         MW 4), 300 random jobs with drops after the responses stop
                                         and a reset in a job, no assertion and the spec's checksum
                                         at each job's end; planted testbench faults fire
                                         ``AckedStableAfterDrop_A``, ``CkIsLastAcked_A`` and
                                         ``CkFromAckedFrame_A``
Huffman-table merge checker              ``amp_zstd_huf_pack_chk``: every table entry finds a slot,   pass
                                         one-hot slot select, a word write after each entry
``test_top_reg_first_edge[*]``           register accesses driven at the port from the first          pass
                                         register-clock edge after a reset of both domains, of the
                                         register domain alone and of the core domain alone, and 1
                                         to 3 edges later: a read of ID, writes with AW and W
                                         together, AW first and W first; exactly one response each
                                         (OKAY, or SLVERR after a core reset alone), then MSI_DATA
                                         reads the written value
``test_top_desc_flags_ctx[*]``           compress and decompress descriptors with middle + first,     pass
                                         middle + last and all three, ctx_addr with bit 63 set or
                                         not 64-byte aligned: BAD_FLAGS (the model's code)
``test_top_dbg_ring_drops``              trace ring with 3,000-cycle write responses, 20 nops and     pass
                                         descriptor errors on one queue: records dropped at the full
                                         FIFO, DROPS, seq gaps, each written record against its job;
                                         checkers bound (server only: in bring-up the write DMA's
                                         4 bursts awaiting B hold the completions back too)
``test_top_zstd_far_err[*]``             a far read-back answered SLVERR with more far reads          pass
                                         waiting: RD_SLVERR at the block header, the bytes produced,
                                         the checksum; then a valid job per inflate lane; checkers
                                         bound
``test_top_dbg_ring_checked[*]``         the job trace ring's records of 15 jobs, nops, compress and  pass
                                         decompress, that run or that the descriptor checks end
                                         (BAD_FLAGS, BAD_ADDR, BAD_OPCODE, UNSUPPORTED): opcode 0xFF
                                         and disp 0 for those (nops included), every field against
                                         the record layout and the completion record (a pytest
                                         run, not the ``.ci/run``)
``test_top_inf_far_drain[*]``            Zstandard far-match jobs ended by a far read's SLVERR or     pass
                                         DECERR, a destination write's SLVERR or a queue abort while
                                         far reads are in flight, Deflate and Zstandard jobs behind
                                         them at once on the lanes, three memory timing profiles
                                         (``ar_stall`` under ``make test-long``): outputs, records
                                         and offsets; every read of a job's buffers ended before
                                         its completion is taken and (bring-up) before the next
                                         dispatch; checkers bound (a pytest run, not the
                                         ``.ci/run``)
``make formal``                          the arbiter, credit-counter, FIFO and read-DMA ID proofs     pass
                                         with their covers and time-outs; ``test_chk_faults`` shows
                                         the same properties fire in simulation
``make mutants``                         30 deliberate one-line faults, each on a copy, against its   pass
                                         catching test (``dv/mutants/mutants.tsv``)
``make coverage``                        90% of rtl/ lines and branches, every checker cover property pass
                                         hit, the lane's cover points
======================================== ============================================================ ======

Features
--------

========================== ================================================================ ========
Feature                    Tests                                                            Status
========================== ================================================================ ========
Descriptors, doorbells,    ``test_top_nop``, ``test_top_queues``                            pass
nop fences, completion
order
Registers, access types    ``test_top_regs`` (every region; counters a configuration lacks  pass
                           answer SLVERR; DBG_WIN_DATA SLVERR while not halted)
Read DMA: unaligned        ``test_rdma`` (seven modules; ID cap and guaranteed minimum:     pass
ranges, 4 KiB splits,      ``rd_test_idcap1``; two stalled requesters, ``rd_test_idcap``,
                           xfail)
reorder, ID caps, errors,
abort
Source gather              ``test_top_gather``, ``test_top_driver_gather`` (section         pass
                           "Driver, gather and inflate read tests"); model:
                           ``ampmodel.gather``; empty list: ``test_top_queues``
                           (``desc_errors``, BAD_LENGTH)
Write DMA                  top-level compress and inflate tests; W before AW:               pass
                           ``test_top_jobpath_aw_hold``
Segment split, priming     model: ``dv/tests/model/test_segment.py``; top level:            pass
                           ``test_top_segments*``
Match search, bank drops,  ``test_match_lane``; top: ``test_top_compress_sizes``            pass
selection (fast, default)                                                                   (unit)
Token buffer, histograms   top-level compress tests (histograms through the dynamic         pass
                           codes); block hold and histogram window:
                           ``test_top_dbg_halt_block[compress]``,
                           ``test_top_dbg_halt_block_window``
Huffman table builder,     top: ``test_top_compress_cross``, ``test_top_compress_dyn``      pass
dynamic blocks, auto       model: ``test_huffman.py``
Encoder, framing (raw,     ``test_top_compress`` (fixed, stored) and                        pass
zlib, gzip)                ``test_top_compress_cross`` (fixed, dynamic, auto)
Inflate: stored, fixed     ``test_top_inflate``, ``test_top_inflate_mem``,                  pass
                           ``test_top_errors`` (static groups)
Inflate: dynamic blocks    ``test_top_inflate`` (dynamic groups: the zlib matrix, other     pass
                           writers, fixtures, ``dynamic_valid``, ``table_reuse``);
                           ``test_top_errors`` (``dynamic_errors``: every dynamic-header
                           error class from the bit writer of ``gen_inf_cases.py``, with
                           the bit offset each is made for; ``dynamic_corrupt``: 40
                           random faults on a fixed seed; flips and truncations of
                           ``corrupt_bits``); unit: ``test_inflate_lane``
Copy engine; context save  overlapping copies: ``test_top_inflate``; stateful jobs:         pass
and restore                ``test_top_inflate_state`` (section "Stateful decompress tests")
Queue QoS, drain, abort    abort: ``test_top_errors_abort``; cap, drain, ring wrap,         pass
                           class-1 latency, weights, nop fence timing:
                           ``test_top_jobpath_qm``
Debug, counters, trace,    ``test_top_dbg``, ``test_top_regs`` (above); model:              pass
halt                       ``test_perf.py``; block halt: ``test_top_dbg_halt_block*``
Reset under traffic        ``test_top_reset``; either domain alone under register traffic:  pass
                           ``test_top_jobpath_reg_reset``
Error interrupt order      ``test_top_jobpath_irq_order``                                   pass
AXI4, AXI4-Lite protocol   checkers bound in every top-level build; ``test_chk_faults``     pass
========================== ================================================================ ========

Stateful decompress tests
-------------------------

``test_top_inflate_state.py`` (``tc_inf_state``) and the model's ``test_context.py`` check the
stateful streams of ``doc/descriptors.rst`` (sections "Stateful streams" and "Context record").
Expected results come from ``ampmodel.context``: the model inflates the source of a stream's
jobs so far, so a job's output is what that inflate writes beyond the jobs before it, with the
job's consumed, produced, running checksum and bit offset; every record and output is
compared by the scoreboards, each stream's outputs, concatenated, must be Python's zlib's
inflate of the whole stream, no job writes past its produced bytes, and every write into the
context-record region lies in a posted record. After each job the record in host memory is
compared with the model's: the header fields (magic, open, format, queue, resume point,
BFINAL, stored bytes left, history count, output count, checksum, check word), the history
bytes, the tail's bits from its lead bit (exactly the source bits from the resume point to the
job's end) and, at resume 4, the replay's bits (the current dynamic header).

Streams (``dv/tests/cases/gen_state_cases.py``): Python's zlib in raw, zlib and gzip form at
levels 0, 1, 6 and 9, default and fixed strategies, on a text and a binary input, and a stored,
a fixed and a dynamic block in one stream from the project's bit writer; each cut into 1 to 8
jobs at random bytes on a fixed seed, and each cut at chosen places (checked against the model
when the cases are made): inside the zlib or gzip header, inside a dynamic block header, inside
a stored block's ``LEN``/``NLEN`` and inside its data, after a length code before its distance
is complete, and inside the trailer.

===================================== =================================================== ========
Test                                  Stimulus                                            Status
===================================== =================================================== ========
``test_top_inflate_state_cuts``       the cut cases, four streams at a time on queues of  pass
(``cfg0``/``cfg1`` x ``static``/      their own, one job of each open stream a round;
``dynamic``)                          ``static`` the streams of stored and fixed blocks,
                                      ``dynamic`` those with a dynamic block; bring-up
                                      (one lane) the cases cut on purpose
``test_top_inflate_state_one_queue``  the six static streams interleaved on one queue,    pass
                                      every job posted at once (the engine orders the
                                      jobs of one record)
``test_top_inflate_state_lanes``      a stream whose odd jobs start (first record read)   pass
(``static``, ``dynamic``)             while a long job of another queue holds lane 0, so
                                      that they run on lane 1, the even ones on lane 0
``test_top_inflate_state_reject``     middle jobs on a record with a corrupt header byte, pass
(``cfg0``/``cfg1`` x ``static``/      a random header, a record never written, the record
``dynamic``)                          from another queue, a closed record: CTX_INVALID,
                                      nothing written to the destination or the record;
                                      the stream then goes on to its end
``test_top_inflate_state_figure``     cycles to restore and save a context with 32 KiB of pass
(``fixed``, ``default``)              history, 200-cycle memory (figures
                                      ``inflate_ctx_restore_cycles_<strategy>``,
                                      ``inflate_ctx_save_cycles_<strategy>``)
``test_top_queues[desc_errors-*]``    the descriptor checks of the stateful flags: the    pass
                                      middle bit with first, on a nop, a misaligned
                                      ``ctx_addr``, a compress job with first or last, a
                                      last job on a record never written (CTX_INVALID);
                                      an empty gather list (BAD_LENGTH)
===================================== =================================================== ========

The statuses of this section are those of the ``make test`` run on the integrated build (the
dynamic-block cases passed there once the restore's skip after the table fill went to the
decode loop, and their expected-failure marks were then removed).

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
primed history             segments of a multi-lane job: ``test_top_segments_far_match``
overlapping copies at      inflate: ``test_top_inflate``; compress side: ``ml_test_corner``  pass
distances 1 to 15          (matches longer than their distance, distances 1 to 15)          (unit)
histograms that push a     compress: ``test_top_compress_dyn`` (``deep_code_server``,       pass
code past 15 bits, or      ``dist_codes_*``, ``zeros_*``); inflate of a single distance
leave a single distance    code: fixture ``libdeflate_singleton_offset_code.raw`` in
code                       ``test_top_inflate``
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
  strategies, raw, zlib and gzip: ``test_top_inflate`` (``zlib_<strategy>`` sets, 150 streams
  in the server configuration, the default and fixed strategies in bring-up); the other
  writers (gzip, pigz, zopfli, libdeflate) in the ``tools`` set; model:
  ``test_inflate_zlib.py``. Every stream must match the model; a set named in
  ``DYNAMIC_PENDING`` (``test_top_inflate.py``, empty in this release) may instead answer
  ``UNSUPPORTED`` on a dynamic stream, which is then checked (status, offset 0, the bytes
  written the start of the model's output, their checksum) and reported as an expected
  failure naming the streams.
* Streams from other implementations' test suites (``dv/tests/fixtures``, sources in its
  README): the model against each source's stated result and Python's zlib
  (``test_inflate_fixtures.py``), the block against the model (``fixtures`` set).
* Faults: random bit flips and truncations of dynamic streams on fixed seeds
  (``dynamic_corrupt``), each checked against the model, with the cycle watchdog (no hang)
  and the destination guard (``dv/tb/amp_dst_guard.py``: no byte written past the bytes
  produced).
* Protocol checkers bound on both bus ports: ``amp_top_bind.sv``, with ``test_chk_faults``
  showing that each rule can fire.
* Throughput and latency in cycles: lane input rate (above); top-level figures in
  ``test_top_compress_figures`` and ``test_top_inflate_perf``: the same two zlib level-6
  streams on one lane alone and on both lanes at once (``inflate_rate_<kind>_1lane_*`` and
  ``_2lanes_*``, kinds ``l6`` the text-and-binary mix with dynamic blocks, the
  specification's case, ``l6fixed`` the same data with fixed blocks, ``literal`` data of under
  1.5 bytes a symbol), 200-cycle reads, each job's rate in the figure's note;
  ``test_top_inflate_perf_mix`` (``tc_inf_perf_mix``): the specification's inflate case on
  streams that cover the whole mix, zlib level-6 streams of pieces of the 512 KiB mix on two
  queues, both lanes busy, 200-cycle reads, each output compared with Python's zlib
  (``inflate_rate_mix_sampled_2lanes_server``: a 16 KiB piece from each 64 KiB of the mix,
  ``make test``; ``inflate_rate_mix_whole_2lanes_server``: the whole mix in eight 64 KiB
  pieces, ``make test-long``), failing when the figure is under its target; dynamic-block
  header cycles in the inflate-lane unit test.

Not yet covered
---------------

* Histograms of the token buffer (no unit test; the top level checks them only through the
  output).
* The driver's memory-mapped hooks (``amp_cde_mmio_bus()``): compiled, run by no test; no
  test waits on the MSI through the driver.
* Gather: DECERR on a list, an abort during a gather job, and the rate with short elements.
* Zstandard history read-back past 32 KiB (not built); the Zstandard table units and block
  decoder have no unit bench (the top-level Zstandard sets exercise them); a trace event lost
  to a full holding register.
