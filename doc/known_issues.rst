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
Inflate table fill: zero lengths            The fill takes one symbol a cycle, those of length
                                            0 too (about 150 of a text block's 286): a
                                            find-first-set over a mask of the non-zero lengths
                                            would halve a typical fill.
Inflate: literal pairs                      Only a second literal code of at most 6 bits is
                                            paired, never at input end, and never in a fixed
                                            block (whose literal codes have 8 or 9 bits).
Inflate read requests per lane              Not capped to what the lane needs: a lane asks for
                                            its whole source range and its bit buffer takes
                                            two beats, so the read DMA's per-requester ID cap
                                            alone bounds its outstanding reads.
Source gather                               Specified in ``doc/descriptors.rst``; a descriptor
                                            with ``flags.gather`` completes with
                                            ``UNSUPPORTED``.
Stateful jobs and the context record        Specified in the inflate-lane and copy-engine
                                            pages; jobs with ``flags.first``/``flags.last``
                                            complete with ``UNSUPPORTED``. The descriptor's
                                            first/last flags cannot mark the middle job of a
                                            stream of three or more jobs: the flag encoding is
                                            to be revised with the feature.
Debug window                                Not built: the read ports into the hash tables,
                                            histograms, code tables and inflate history; every
                                            DBG_WIN_DATA read answers SLVERR
                                            (``doc/units/debug_perf.rst``).
Halt at a block boundary, block step        Not built: HALT_BLOCK halts at the next job
                                            boundary like HALT_JOB (WHERE reads WHERE_JOB), and
                                            DBG_STEP lets one job go; the lanes have no block
                                            hold.
Counter sources not tapped                  INF_SYMBOLS, INF_BLOCKS, STALL stage 1 (match
                                            search) and stage 6 (inflate decode) count 0: their
                                            handshakes are inside the match-search and inflate
                                            lanes, which have no event port yet.
Blocks by coding                            BLOCKS_STORED, _FIXED and _DYNAMIC count the table
                                            builder's answers, so blocks of segments whose
                                            coding the descriptor fixes (huff stored or fixed)
                                            are not counted.
Trace ring record opcode                    The queue manager keeps no opcode for a job ended
                                            before dispatch: its record says 0xFF.
Counter select area                         Each of the 48 counters has its own 128-to-1
                                            multiplexer of 6-bit increments (about 36,000
                                            two-input multiplexers); not synthesized yet.
=========================================== ==================================================

Tests that fail or are expected to fail
---------------------------------------

=================================================== ===========================================
Test                                                Reason
=================================================== ===========================================
``test_top_dbg_counts[cfg0-inflate]``,              xfail: INF_SYMBOLS and INF_BLOCKS are not
``[cfg1-inflate]``                                  counted (the unit page: not tapped); the
                                                    model counts 786 symbols and 3 blocks of
                                                    the known job, the counters 0. Every other
                                                    inflate and bus count matches.
``test_top_dbg_halt_job[compress]``, ``[inflate]``  xfail: DBG_WIN_DATA answers SLVERR while
                                                    halted (the window's read ports are not
                                                    built). Halt, step and resume pass, with
                                                    outputs equal to the unhalted run's.
``test_top_dbg_halt_block[compress]``,              xfail: HALT_BLOCK is not built; it acts as
``[inflate]``                                       HALT_JOB, so DBG_STATUS never reads
                                                    WHERE_BLOCK and no block is stepped.
=================================================== ===========================================

Targets
-------

=========================================== ==================================================
Target (server configuration)               State
=========================================== ==================================================
512 KiB compress at >= 27 B/cycle           Missed; the measured set-up is not the target's.
(lanes = 4, dynamic, prime 8 KiB)           Lanes = 1, fixed, fast, prime 0, 200-cycle reads:
                                            7.71 B/cycle (``make test``,
                                            ``test_top_compress_rate_mix512k``). Needs
                                            multi-lane segmenting.
Inflate of zlib level-6 streams at >= 3     Met in the server configuration (``make test``,
B/cycle per lane, both lanes busy           ``test_top_inflate_perf[cfg0-l6]``, two 16 KiB
                                            streams of the mix, 200-cycle reads): both lanes
                                            busy 3.10 B/cycle per lane, the same two streams
                                            on one lane alone 3.67. Each job's own rate is
                                            within 3% of its rate alone (4.34 and 3.11 against
                                            4.34 and 3.18): the two-lane figure is set by the
                                            slower stream. The earlier two-lane figure (1.55)
                                            compared other streams than the one-lane figure.
                                            Bring-up's one lane (8 KiB streams): 2.81 B/cycle.
Inflate of literal-heavy streams            Measured, no target of its own: zlib level 6 on
                                            data of 1.28 bytes a symbol, 1.18 B/cycle on one
                                            lane, 0.92 literal/length symbols a cycle from
                                            doorbell to record (``make test``,
                                            ``test_top_inflate_perf[cfg0-literal]``); its
                                            literals' codes are mostly longer than the 6 bits
                                            that the lane pairs.
4 KiB compress, lanes = 1, 100-cycle        Fixed: met (README, ``test_top_compress_latency_4k``).
memory                                      Dynamic: 1,605 cycles, met (target 2,400;
                                            ``make test``,
                                            ``test_top_compress_latency_4k_dynamic``; fixed 931
                                            in the same run).
Compressed size, ``huff = auto`` (design    Missed on the model, which is bit-exact to the
aims: level fast at most 105% of zlib       block (``make ratio``): on the Calgary corpus (18
level 1, level default at most zlib level   files, 3,251,493 bytes) fast 107.0% and default
1)                                          103.9% of zlib level 1; on the generated cases
                                            (``dv/tests/cases/gen_cases.py``) 102.8% and
                                            101.7%. Not analysed; the two-deep hash chain
                                            is the likely limit.
Output size lanes = 4, prime 32 KiB,        Not measurable: multi-lane segmenting is not
within 3% of lanes = 1                      built.
Counters and trace under 1% loss            Met on smaller jobs than the benchmarks: with
                                            every counter selected and enabled, the on-chip
                                            trace recording and the trace ring written,
                                            against both off in the same run, 0.017% more
                                            cycles for a 64 KiB compress of the mix (lanes 1,
                                            fast, dynamic) and 0.055% for a 32 KiB zlib
                                            level-6 inflate, 200-cycle memory (``make test``,
                                            ``test_top_dbg_cost``). The 512 KiB compress and
                                            the two-lane inflate benchmarks are not run with
                                            them on.
=========================================== ==================================================

Timing and layout
-----------------

* Slack figures are before placement (``make synth``) unless named: no wire delay and ideal
  clocks. ``make pnr`` lays the bring-up units out one by one from one ``config.mk`` and
  ``unit.sdc`` and checks router DRC and setup and hold slack from the flow's metrics
  (``syn/pnr_check.py``); it has not been run to its end. One unit was taken through the flow
  alone (``make -C syn pnr DESIGN=amp_copy_engine CONFIG=1``, on the copy engine as it was
  before its per-byte selects moved a stage earlier): after global routing the worst setup
  slack was +66.7 ps (fmax 517 MHz) with no hold violation; detailed routing was stopped at
  10% after 40 minutes, when it held 12.5 GB of memory on a machine shared with other builds.
  Units over 40,000 cells (the Huffman table builder, the match lane, the inflate lane, the
  encoder, the queue manager and both DMAs in the server configuration) are not expected to
  route on this machine as they are. The register block, the segment scheduler and the two
  path wrappers have interface ports and no flat wrapper, so ``make pnr`` does not lay them
  out, and the netlist and Icarus checks of the release sign-off are not set up.
* The server top has not been synthesized as a whole: one server match lane alone is about
  201,000 cells, and the run does not fit the build time available here. Its units are timed
  one by one (unit pages).
* The inflate lane misses 2 ns before placement: worst slack -54.6 ps, total -582.2 ps
  (``make synth SYNTH_TOP=amp_inf_lane CONFIG=0``), on paths that start at the bit buffer's
  window: the dynamic header's next state, the decode loop's stop (``run_q``) and the wrap
  count. A second attempt built the three changes of ``doc/units/inflate_lane.rst`` (section
  "Timing": the header loop stopped on a registered count, the input-end checks registered, a
  second window for the decode loop): those three paths then passed, but the worst slack
  became -90.8 ps (total -2,771 ps) on the bit buffer's ``avail`` count and pointers, which hang
  off the header's late advance, so it was not taken; -54.6 ps is the best figure. The lane
  still needs its advance decided from registers.
* The copy engine's assembly path, formerly the least margin (+38.2 ps), has +410.0 ps alone
  since C0 computes its per-byte selects (``make synth SYNTH_TOP=amp_copy_engine CONFIG=0``,
  ``doc/units/copy_engine.rst``); the bring-up top's figure (+112.2 ps on that path) is from
  before the change and was not run again.
* The clock-gate wrapper maps to the ASAP7 ICG cell, which the platform marks don't-use for
  synthesis; no clock gate is instanced yet.
* The paths between the two clocks are bounded to one core period by ``set_max_delay
  -ignore_clock_latency`` in ``syn/constraint.sdc``, and the stages of each synchronizer to
  20% of it. The commands were checked with OpenSTA on ``amp_axil_sub`` synthesized alone by
  Yosys to the ASAP7 slow-corner cells (crossing slack +1,827 ps, stage-to-stage +254 ps),
  not in a ``make synth`` or ``make pnr`` run of the top.

Verification and build
----------------------

* The debug unit's tests (``test_top_dbg.py``): a counter wrap is reached only through the
  preload (a PERF_CNT write), not by counting; the job trace ring is not tested with a full
  record FIFO (DROPS), with a write error on the ring, or with two jobs completing in one
  cycle; the on-chip trace is not tested with AXI-error, halt and step entries, with
  TRACE_STATUS.DROPS above 0, or with POST_DEPTH of ``T - 1`` or more; STALL counts are
  checked only against CYCLES of the same run, DESC_CACHE_FULL likewise. The model
  (``ampmodel.perf``) counts BLOCKS_STORED, FIXED and DYNAMIC as the blocks a lane emits (the
  register map's words), the unit as the table builder's answers (above, "Blocks by coding"):
  they also differ for stored blocks split at 65,535 bytes and for the empty stored block that
  closes a segment. The counter tests use one dynamic segment, where both agree, so the
  difference is not tested.
* ``make test`` is far over the ten minutes CI aims at: in ``.ci/run`` on an 8-core machine
  its 569 tests took 29 minutes 15 seconds (the whole run 36 minutes), and the last part of it
  is the two macro-branch top-level builds, which run with two compile jobs each. On a 2-core
  machine the run is estimated, not measured, at about an hour, inside CI's 120 minutes with
  little margin. The top-level simulation of the whole block in Verilator with cocotb runs at a few
  thousand cycles a second, and the unit benches of the read DMA, the table builder and the
  inflate lane build their own models.
* The token buffer's histograms have no unit test of their own: a wrong count changes the
  dynamic codes, which the top-level dynamic and auto tests compare byte for byte with the
  reference model, so they are covered there, not in isolation.
* The top-level Verilator build exhausts memory in the bring-up configuration when every
  variable of ``amp_cde_top`` is public to VPI; the build exposes only the top ports
  (``dv/tests/top/amp_top_public.vlt``).
* The compression path's segment command, token, block and row handshakes carry no bound
  checkers yet; the AXI4, AXI4-Lite, common-cell, token-buffer read-out, table-builder and
  encoder (code-table results, table sets, re-read, write data) checkers are bound.
* The checkers' cover properties are not collected into a coverage report; the coverage,
  formal-in-CI and mutant targets of the specification are added once every unit runs at the
  top level.
* The read DMA's throughput at 200-cycle latency is not measured: cocotbext-axi's AxiRam
  serves one burst at a time, so such a figure would measure the memory model.
* The macro-branch tests (``test_match_lane_macros``, ``test_top_macros``) count no cover
  point for a read-during-write collision or a read after an idle cycle in a macro model: they
  show that their job sets pass with the models' unknown words, not that every RAM user's
  collision path was reached. They add two top-level builds (both configurations) to
  ``make test``. The match-lane throughput test writes its figure on both branches to the same
  figure file; the values are the same (the wrappers are cycle-identical on both branches).

Structure found in review
-------------------------

* The feeder, token buffer, inflate lane and copy engine take their DMA and stream
  connections as flat ports (wired to the interfaces inside ``amp_cmp_path`` and
  ``amp_inf_path``), because a unit synthesized alone cannot have interface ports. The queue
  manager, the DMAs and the match lane keep interface ports and have flat-port wrappers
  (``*_flat.sv``) for synthesis instead; the units are to be brought to the second form.
* The encoder takes the token buffer's rows and the trailer values, and gives its result, as
  flat ports (its segment, code-table, re-read and write ports are interfaces, flat in
  ``amp_encoder_flat``).
* ``amp_rd_if_chk`` checks from the first cycle its reset input is high; inside the top that
  reset comes from a synchronizer, which out of random initial state may read high before its
  first clock edge, so the checker fired at time 0 when bound to the encoder's re-read port.
  It is not bound there: the encoder's own checker (``amp_enc_chk``, armed only after it has
  seen reset) checks the re-read requests and beats.
* The encoder's source re-read of a block stored under ``huff = auto`` is not cancelled by a
  job abort: it runs to its end (the segment still ends at the token buffer's last row).
* The encoder uses only the choice of each builder result, not its cost: no check compares the
  bits written for a block with the builder's cost.
* A match lane takes a new segment only when empty, which idles it about 17 cycles between
  segments.
* Each hash-table slot stores 2W+1 bytes of the candidate (about 1.3 Mbit per server lane,
  192 register-file macros), which dominates the lane's area.
* The position width of the match lane (20 bits) is a literal in four files with no check
  against the segment length; it is safe for segments of up to 512 KiB plus priming only.
* ``amp_lane_history``'s header says that a read and a write of one word in one cycle return
  the old word; ``amp_ram_2p`` leaves that word undefined (the macros do), so the header
  should say that the reader never uses it. The match-lane tests pass on the macro branch.
* ``HASH_BANK_DROP`` counts in 32 bits and wraps.
* The queue manager keeps its per-queue state (head, tail, size, class, weight, enables, sticky
  status, list tails, slot and round counts) in flops, and several arrays under 4,096 bits
  behind ``amp_ram_2p`` (ring base, done count, doorbell tails, cache info and result) map to
  flops too; moving the per-queue state into RAM (with a per-queue ready bit kept in flops for
  the scheduler) is not done.
* The bring-up write DMA has one 16-beat staging FIFO per requester (four of 16 x 144 bits, in
  flops); one shared staging RAM, which needs a write arbiter in front of it, is not built.
* Queue fairness: the dispatch round of a class is shared by the two paths, so picks of one
  path can restart the round of queues whose jobs go to the other (they then get more than
  their weight, never less); the weight bound of ``doc/units/queue_manager.rst`` holds for
  queues whose jobs go to one path. One dispatch every other cycle over both paths.
* The selector's extension loop (``amp_match_sel``) is a one-cycle recurrence with about
  +320 ps before placement; the distance decode could be registered one-hot to shorten it.
* Huffman table builder (``doc/units/huffman_builder.rst``):

  * Its issue interval is 222.8 cycles a table for 128-bin blocks (``make test``,
    ``hb_test_latency``) and about 455 for blocks with every bin used (a probe outside the
    project; the unit test does not measure it). The tree stage receives one sorted leaf a
    cycle and its merges of two leaves wait for them, so a code of ``m`` symbols takes up to
    ``1.5 m`` cycles; four last-block builds then take about 1,520 cycles (128-bin blocks) to
    2,900 (full blocks) instead of the 1,100 that the 27 B/cycle budget of
    ``doc/architecture.rst`` assumed, which puts that budget about 1% over its target. A
    sorter that gives out two keys a cycle would bring the tree stage to ``m`` cycles.
  * Its area, 194,928 cells with 30,187 flops and 19 register-file macros
    (``make synth SYNTH_TOP=amp_huff_builder_flat CONFIG=0``, +459.5 ps before placement),
    is far over the 40,000 cells past which the specification lays a design out unit by
    unit, and too large to route on this machine. The 316-cell insertion sorter is the largest part (about 75,000 generic gates
    alone); the four per-lane output stages, the stage record FIFOs and the flop arrays of
    the tree and the length buffer make most of the rest. A smaller sorter (runs of 64 keys
    merged), a sorter without symbol numbers (symbols found from the histogram by rank), and
    output stages that share their packer would shrink it; none is built.
  * Results of one lane pass another lane's held result port only while each lane has at most
    two results in the builder (its two result slots); a lane's token buffer, with two halves,
    cannot close a third block before its encoder takes the first, so the limit is not
    reached at the top. In the unit test, which sends a lane's requests without that limit,
    the other lanes get two results each during a long hold of lane 0 (``hb_test_hold``).
