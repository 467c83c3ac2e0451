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
Multi-lane segmenting with priming          Built (``doc/units/segment_scheduler.rst``): split,
                                            priming, staging and moves, checksum combine,
                                            tested by ``test_top_segments``. One
                                            multi-segment job runs at a time: a second one,
                                            and the jobs behind it in dispatch order, wait for
                                            its result (a one-entry job table).
Multi-segment output share                  A segment may only write up to the next segment's
                                            staging base (``cap * start / N``): a job whose
                                            stream fits in ``cap`` can still end with
                                            ``ErrOutOverflow`` when one segment exceeds its
                                            share (incompressible input with ``cap`` close
                                            to the stored size).
Multi-segment moves: lanes' tail            The moves of a side-by-side job start only once
                                            segments 0 and 1 have both ended (their final
                                            ends are not known before) and then run at the
                                            read port's rate; the port idles for the 4,400
                                            cycles of the lanes' last blocks before that.
                                            Moving the acknowledged part of a running segment
                                            needs a per-requester count of acknowledged bytes
                                            from the write DMA (not built).
Sequential segments staged                  With more segments than lanes, the next segment
                                            is offered in the cycle after a lane of the job
                                            frees, before the ended segment is placed and
                                            final (two to three cycles later), so it is
                                            staged and moved (up to 512 KiB each) where it
                                            could have written in place; found by reading
                                            the RTL, not measured.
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
Source gather: list start                   Built (``doc/units/gather.rst``). A translator
                                            reads the list only from the job's first source
                                            range on, so every gather job, and every segment
                                            of a multi-segment one, waits one read latency
                                            for its first entries; a read at job load would
                                            need a longer walk generation than one bit.
Source gather: segments walk from entry 0   Each segment of a multi-segment gather job, and
                                            each encoder re-read port, walks the list from
                                            its first entry: a later segment reads the list
                                            entries before its start and passes over them
                                            at 2 cycles each (not measured).
Source gather: short elements               The walker takes about 4 cycles per element (2
                                            per element passed over) and list reads share
                                            the response stream: elements shorter than about
                                            four data beats read below one beat a cycle (not
                                            measured).
Source gather: element end past 2**48       An element whose address plus length passes
                                            2**48 is not rejected; its reads wrap.
Source gather: inflate last error           ``INF_STATUS.LAST_ERR`` shows ``RD_SLVERR`` for
                                            a job that completes with ``GATHER_LIST``: the
                                            lane's own result, before the path replaces
                                            the code.
Source gather: flops                        About 2,400 flops a translator in the server
                                            configuration (entry buffer, re-packer hold and
                                            response register), ten translators; not
                                            synthesized yet.
Source gather: model and tests              The reference model has no ``GATHER_LIST`` code,
                                            no ``BAD_LENGTH`` check of an empty list and
                                            still calls a gather job ``UNSUPPORTED`` (the
                                            predictor's build limits); the descriptor-check
                                            test (``test_top_queues``, ``desc_errors``)
                                            still expects ``UNSUPPORTED`` for its gather
                                            descriptor.
Multi-segment moves in series               A staged segment is moved only after its
                                            predecessor is final, so the moves run one after
                                            another at the end of a side-by-side job (worst
                                            case about 1.75 times the job's time on
                                            incompressible data on four lanes, computed in
                                            the unit page, not measured).
Inflate table fill: distance zero lengths   The litlen fill skips zero lengths; the distance
                                            fill still takes every one of its at most 30
                                            symbols a cycle (it runs beside the longer litlen
                                            fill, so the block start rarely waits for it).
Inflate: literal pairs                      Only a second literal code of at most 6 bits is
                                            paired, never at input end, and never in a fixed
                                            block (whose literal codes have 8 or 9 bits).
Inflate read cap and stored blocks          A lane keeps at most 1 KiB of chunk reads in
                                            flight (``doc/units/inflate_lane.rst``, "Source
                                            reads"): at 200-cycle reads a stored block passes
                                            at about 3.8 bytes a cycle, not 16; a source at an
                                            unaligned address costs one more burst a chunk.
Inflate read cap, bring-up literal rate     Bring-up inflate of literal-heavy level-6 streams
                                            fell from 1.106 to 1.046 bytes a cycle with the
                                            cap (``test_top_inflate_perf[cfg1-literal]``; 8-beat
                                            chunks gave 0.878): the read DMA splits each chunk
                                            at 8-beat aligned blocks, so an unaligned chunk
                                            takes one more of the 4 IDs a bring-up requester
                                            may hold. Chunk ends on the source's block
                                            boundaries (with a bit buffer that takes a partial
                                            beat inside the stream) would remove the loss; not
                                            built. The other inflate rates did not fall.
Source gather                               Specified in ``doc/descriptors.rst``; a descriptor
                                            with ``flags.gather`` completes with
                                            ``UNSUPPORTED``.
Stateful jobs: stream header over 1 KiB     A first or middle job whose source ends inside a
                                            zlib or gzip header (``FEXTRA``, ``FNAME``,
                                            ``FCOMMENT``) whose tail would pass the record's
                                            1024-byte tail field completes with
                                            ``UNSUPPORTED`` and closes the record: the header
                                            parser's state is not saved, only source bytes.
Stateful jobs: record coverage              The check word covers the 64-byte header only; a
                                            corrupt history, replay or tail byte gives wrong
                                            output or that source's error, not CTX_INVALID.
Stateful jobs: restore cost                 A restore always reads the whole 34,880-byte
                                            record and passes the history part at 16 bytes a
                                            cycle (skip or load), about 2,100 cycles whatever
                                            ``hist_valid``; reading only the valid history
                                            would make early jobs of a stream cheaper.
Stateful jobs: save writes                  The four writes of a save (history, replay, tail,
                                            header) are sequential, each waiting for its
                                            write responses; the replay and tail beats take
                                            ``D / 128 + 2`` cycles each. The save figure of
                                            ``test_top_inflate_state_figure`` (12,332 cycles,
                                            7,090 before the read cap) spans the next job's
                                            restore and closing header write too (its window
                                            ends at the stream's last record write), so the
                                            save alone is not measured; by difference it was
                                            about 3,800 cycles before the cap.
Stateful jobs: restore under the read cap   The context record (34,880 bytes) is read under
                                            the lane's 1 KiB read cap: a full restore takes
                                            8,097 to 8,319 cycles at 200-cycle reads
                                            (``test_top_inflate_state_figure``), 2,647 to
                                            3,083 before the cap. A larger cap for the
                                            record's range (it is consumed at 16 bytes a
                                            cycle) would restore the earlier figure; not
                                            built.
Stateful jobs: dispatch hold                A middle or last job whose record is in use by a
                                            running job holds the inflate path's job input,
                                            so a job of another queue behind it waits too.
Stateful jobs: aborted job                  An aborted stateful job writes no record: the
                                            record stays as the previous job left it (open),
                                            and software that goes on with the stream after
                                            an abort gets output without the aborted part.
Stateful jobs: bit offsets near 512 MiB     A restored job counts stream bits from the
                                            record's first byte in a 32-bit offset: a source
                                            within 34,880 bytes of the 2**29-byte limit would
                                            wrap it.
Inflate controller size                     ``amp_inf_ctrl`` has grown to about 890 lines
                                            with the restore states (record header, skips,
                                            history load, replay): past the coding standard's
                                            600 lines of logic; the restore sequence is to
                                            move into a module of its own.
Debug window targets                        The debug unit's window requester and the
                                            encoder's code-table target (WIN_CODES) are built;
                                            the hash-table, histogram and inflate-history read
                                            ports are not, and their paths answer every read
                                            with ``rsp_err`` (``amp_dbg_win_none``), so
                                            DBG_WIN_DATA of WIN_HASH, WIN_HIST and WIN_INF_HIST
                                            answers SLVERR.
WIN_CODES not tested                        No test reads the code-table window: the halt tests
                                            read WIN_HASH and WIN_INF_HIST only. Its word layout
                                            (``doc/units/encoder.rst``) is checked by lint and
                                            elaboration, not by simulation.
Halt at a block boundary, lane side         The debug unit drives every lane's hold and step
                                            and reads held, but no lane has a block hold yet:
                                            both paths tie held to 0, so HALT_BLOCK never reads
                                            HALTED and no block is stepped. The lint waiver for
                                            ``hold`` and ``step`` of ``amp_dbg_blk_if`` stays
                                            until the lanes read them.
HALT_BLOCK leaves dispatch running          A job the queue manager dispatches while the block
                                            is halted at block boundaries drops HALTED until it
                                            stands before its first block; a window read of its
                                            lane may wait for that lane's ``req_ready``.
Block step kept by idle lanes               A step reaches every held lane, idle ones too; an
                                            idle lane keeps it for the first block of its next
                                            job until hold drops, so such a job's first block
                                            runs without a step of its own.
Window read held past the router time-out   A target that keeps ``req_ready`` low (its owner
                                            busy, e.g. after HALT_NONE while the read waits)
                                            gets the read answered SLVERR by the router after
                                            256 cycles; the debug unit stays busy, and the
                                            router answers its other registers SLVERR, until
                                            the target has answered.
Counter sources driven 0                    INF_SYMBOLS, INF_BLOCKS, STALL stage 1 (match
                                            search) and stage 6 (inflate decode) are tapped in
                                            the debug unit, but the inflate lane's ``symbols``,
                                            ``block_end`` and ``stall_decode`` and the
                                            compression path's ``stall[1]`` are driven 0 until
                                            those lanes drive them, so the counts are 0.
Inflate controller size                     The restore sequence (record header, check,
                                            skips, history load) is in ``amp_inf_restore``;
                                            ``amp_inf_ctrl`` still has about 650 lines of
                                            logic (900 with ports and declarations), with the
                                            block hold: past the coding standard's 600. The
                                            save decision and the result are the next parts
                                            to move out.
Debug window                                Not built: the read ports into the hash tables,
                                            histograms and code tables, and the debug unit's
                                            side; every DBG_WIN_DATA read answers SLVERR
                                            (``doc/units/debug_perf.rst``). The inflate
                                            history's read port is built (``win_hist[i]`` of
                                            ``amp_inf_path``, ``doc/units/copy_engine.rst``).
Halt at a block boundary, block step        Not built in the debug unit: HALT_BLOCK halts at
                                            the next job boundary like HALT_JOB (WHERE reads
                                            WHERE_JOB), and DBG_STEP lets one job go. The
                                            inflate lanes take their block hold and step
                                            (``blk[i]`` of ``amp_inf_path``); the debug unit
                                            does not drive them yet.
Inflate block hold and the packer           While an inflate lane is held at a block boundary
                                            the copy engine's packer keeps the block's last
                                            partial beat (up to ``D/8 + 15`` bytes), because
                                            every beat but a write's last must be full; those
                                            bytes reach memory only after the hold ends.
Inflate history window: bytes never written The history RAMs are not cleared, so a debug-window
                                            read of history bytes that no job has written
                                            answers what the RAMs hold, not 0.
Inflate hold, window and events untested    No project test drives the inflate lanes' block
                                            hold and step, reads their history window or
                                            checks the symbols, block-end and decode-stall
                                            events yet: the debug unit does not connect them
                                            on this branch (``test_top_dbg`` stays expected
                                            to fail there).
Inflate lane timing after the read cap,     Not synthesized again: the fill's find-first-set
fill skip and window                        before the length read, the window's address
                                            multiplexer on the history read address (the copy
                                            engine's worst path) and the read-request unit
                                            are new logic on paths that had little margin.
                                            code tables and inflate history; every
                                            DBG_WIN_DATA read answers SLVERR
                                            (``doc/units/debug_perf.rst``). The histogram
                                            port is built in the token buffer, not yet
                                            connected to the debug unit.
Halt at a block boundary, block step        Not built: HALT_BLOCK halts at the next job
                                            boundary like HALT_JOB (WHERE reads WHERE_JOB), and
                                            DBG_STEP lets one job go; the compression lanes'
                                            token buffers have the block hold, not yet driven
                                            by the debug unit; the inflate lanes have none.
Counter sources not tapped                  INF_SYMBOLS, INF_BLOCKS, STALL stage 1 (match
                                            search) and stage 6 (inflate decode) count 0: the
                                            match-search lane has no event port yet, and the
                                            debug unit does not yet count the inflate path's
                                            ``symbols``, ``block_end`` and ``stall_decode``
                                            event fields, which the lanes now drive.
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
``test_top_dbg_counts[cfg0-inflate]``,              xfail: INF_SYMBOLS and INF_BLOCKS count 0
``[cfg1-inflate]``                                  (tapped, but driven 0 by the lane); the
                                                    model counts 786 symbols and 3 blocks of
                                                    the known job, the counters 0. Every other
                                                    inflate and bus count matches.
``test_top_dbg_halt_job[compress]``, ``[inflate]``  xfail: DBG_WIN_DATA answers SLVERR while
                                                    halted (the WIN_HASH and WIN_INF_HIST read
                                                    ports are not built). Halt, step and resume pass, with
                                                    outputs equal to the unhalted run's.
``test_top_dbg_halt_block[compress]``,              xfail: the lanes have no block hold yet
``[inflate]``                                       (held tied to 0), so DBG_STATUS never reads
                                                    WHERE_BLOCK and no block is stepped. Once
                                                    the lanes hold: after the last step the
                                                    test polls DBG_STATUS while the last block
                                                    runs, and a lane that has gone idle is held,
                                                    so the poll can see HALTED after the record
                                                    and report it as written while halted when
                                                    that block takes longer than the 200 cycles
                                                    the test waits.
``test_top_gather[*]`` (8),                         xfail: source gather is not built; every
``test_top_driver_gather[cfg0]``, ``[cfg1]``        gather descriptor completes with
                                                    UNSUPPORTED (tests written from
                                                    ``doc/descriptors.rst`` and
                                                    ``doc/units/gather.rst``).
``test_top_inflate_reads[cfg0-*]`` (2)              xfail: the read cap of
                                                    ``doc/units/inflate_lane.rst`` is not
                                                    built; a stored-block job was seen with 9
                                                    bursts (4,096 bytes) in flight against a
                                                    cap of 4 (1,152 bytes).
``test_inflate_fill[0]``, ``[1]``                   fail: with the zero-length skip, 10 of
                                                    the 39 headers are still above the page's
                                                    bound with the skip (for example 286
                                                    cycles against 283), in both
                                                    configurations.
``test_top_dbg_halt_window[*]`` (4),                xfail: the window's read ports into the
``test_top_dbg_halt_block_window[*]`` (2)           inflate history, histograms and code
                                                    tables answer SLVERR (tie-offs); HALT_BLOCK
                                                    acts as HALT_JOB.
``test_top_dbg_halt_block[compress]``,              xfail: HALT_BLOCK is not built; it acts as
``[inflate]``                                       HALT_JOB, so DBG_STATUS never reads
                                                    WHERE_BLOCK and no block is stepped.
``test_top_queues[desc_errors-0]``, ``[-1]``        fail: its gather descriptor (flags.gather,
                                                    ``gather_count`` 1, ``src_addr`` at
                                                    source bytes, not a list) is expected to
                                                    complete ``UNSUPPORTED`` (the predictor's
                                                    build limits); gather is now built, so the
                                                    block reads those bytes as a list entry and
                                                    completes ``GATHER_LIST``. Every other
                                                    descriptor check of the test matches. The
                                                    expectation and the model are to follow
                                                    ``doc/descriptors.rst``, "Gather list".
``test_top_errors_axi[cfg1-src-DECERR-mixed]``      fail: the test's own precondition, another
                                                    read burst in flight when the source's
                                                    error is answered, is not met (seed 62);
                                                    cause not yet found.
=================================================== ===========================================

Targets
-------

=========================================== ==================================================
Target (server configuration)               State
=========================================== ==================================================
512 KiB compress at >= 27 B/cycle           Missed: 17.22 B/cycle in the target's set-up
(lanes = 4, dynamic, prime 8 KiB)           (lanes = 4, dynamic, fast, prime 8 KiB, gzip,
                                            200-cycle reads out of order across IDs,
                                            30,439 cycles from doorbell to record;
                                            ``make test``, ``test_top_segments_rate_512k``;
                                            16.55 before the moves overlapped). Cause
                                            (``doc/units/segment_scheduler.rst``, "Cycle
                                            budget of the four-lane job"): the source,
                                            priming and the 239,362 moved bytes all cross
                                            the 32 B/cycle read port, a bound of 24,633
                                            cycles (21.3 B/cycle) for this scheme; the rest
                                            is the 4,400-cycle tail of the lanes' last
                                            blocks (table builder, encoder at 8 tokens a
                                            cycle) before the moves can start. 27 B/cycle
                                            needs at most 72,512 moved bytes (a quarter of
                                            the output). Lanes = 1, fixed, prime 0:
                                            7.71 B/cycle (``test_top_compress_rate_mix512k``).
Inflate of zlib level-6 streams at >= 3     Met in the server configuration (``make test``,
B/cycle per lane, both lanes busy           ``test_top_inflate_perf[cfg0-l6]``, two 16 KiB
                                            streams of the mix, 200-cycle reads): both lanes
                                            busy 3.16 B/cycle per lane, the same two streams
                                            on one lane alone 3.76, with the 1 KiB read cap
                                            per lane (3.10 and 3.67 before it). Each job's own rate is
                                            within 3% of its rate alone (4.34 and 3.11 against
                                            4.34 and 3.18): the two-lane figure is set by the
                                            slower stream. The earlier two-lane figure (1.55)
                                            compared other streams than the one-lane figure.
                                            Bring-up's one lane (8 KiB streams): 2.47 B/cycle
                                            with the read cap (2.39 before it; 2.81
                                            before the output mover and the
                                            trace ring took their requesters: its 8 reads in
                                            flight are shared by more requesters, each with
                                            its guaranteed ID (a one-requester read there
                                            fell from 1.80 to 1.20 B/cycle,
                                            ``test_rdma_rate``)); not analysed further.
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
                                            ``test_top_compress_latency_4k_dynamic``; fixed 934
                                            in the same run).
Compressed size, ``huff = auto`` (design    On the model (``make ratio``), with the hash
aims: level fast at most 105% of zlib       width by level and shared reads of
level 1, level default at most zlib level   ``doc/compressed_output.rst``: on the Calgary
1); ``huff = fixed`` (design aims: level    corpus (18 files, 3,251,493 bytes) fast 106.7%
fast at most zlib level 1 with Z_FIXED,     (missed) and default 98.7% (met) of zlib level
level default at most 95% of it)            1; on the generated cases
                                            (``dv/tests/cases/gen_cases.py``) 102.6% and
                                            98.3% (both met). With fixed codes
                                            (``make ratio HUFF=fixed``) missed: Calgary fast
                                            107.3% and default 99.8% of zlib level 1 with
                                            Z_FIXED, generated cases 106.1% and 100.1%. The
                                            three-byte hash of level fast finds lengths 3
                                            (geo, binary records, fell from 112.3% to 103.2%
                                            with fixed codes) but costs text about 6 points
                                            against the four-byte hash (Calgary fast was
                                            100.3% auto and 101.7% fixed with it); the worst
                                            files at fast are now paper2, progl and book2
                                            (109.0% to 109.3% fixed). The figures are the
                                            block's only where the lane RTL implements the
                                            same rules (``test_match_lane``). The bring-up
                                            configuration (4 KiB window, 512 entries) gives
                                            116.4% fast and 112.5% default (auto), 122.4%
                                            and 124.0% (fixed) on the Calgary corpus, and
                                            105.6%, 102.9%, 114.1% and 113.0% on the
                                            generated cases (``make ratio CONFIG=1``).
Output size lanes = 4, prime 32 KiB,        Met on the reference model, which the design
within 3% of lanes = 1                      matches byte for byte: on the Calgary corpus, level
                                            fast, huff = auto, 1,328,715 bytes with lanes = 4
                                            and prime 32 KiB against 1,328,830 with lanes = 1
                                            in the same run (100.0%, every file within
                                            0.2%; ``make ratio CORPUS=<folder> SEGMENTS=1``).
                                            No top-level run compares the two.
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
* The server top was synthesized once as a whole (``make synth SYNTH_TOP=amp_cde_top
  CONFIG=0`` with ``SYNTH_HIERARCHICAL=1`` in the environment, about 3 hours 10 minutes on 8
  cores), on the RTL as it stood before this release's changes to the match-search lane, the
  segment scheduler, the write DMA, the stateful inflate and the debug unit, so its figures
  are not those of this release: 2,559,586 cells, 792,255 um2 (16% in sequential cells), 1,686
  RAM macros (1,605 ``fakeregfile_128x64``, 65 ``fakeregfile_32x46``, 16 ``fakeram7_256x32``).
  Worst setup slack before placement -1,761.5 ps, total -9,993,064 ps: the worst path is the
  core reset synchronizer's output, whose fanout of 911 is not buffered before placement,
  into the register crossing's synchronizer under its 400 ps bound, and most of the total is
  that reset's fanout; the worst core-clock data paths (-756.6 ps, -744.5 ps, -743.1 ps) run
  from the inflate lane's bit-buffer pointer through the decoder back into its wrap count,
  across the module boundaries that hierarchical synthesis keeps (flattened, the lane alone
  gives -54.6 ps, next item). Neither is fixed yet; the run was not repeated on this
  release's RTL, which does not fit the build time available.
* The inflate lane misses 2 ns before placement: worst slack -54.6 ps, total -582.2 ps
  (``make synth SYNTH_TOP=amp_inf_lane CONFIG=0``, with the lane's flat ports of then; the
  synthesis top is now ``amp_inf_lane_flat``, not yet run), on paths that start at the bit
  buffer's window: the dynamic header's next state, the decode loop's stop (``run_q``) and the wrap
  count. A second attempt built the three changes of ``doc/units/inflate_lane.rst`` (section
  "Timing": the header loop stopped on a registered count, the input-end checks registered, a
  second window for the decode loop): those three paths then passed, but the worst slack
  became -90.8 ps (total -2,771 ps) on the bit buffer's ``avail`` count and pointers, which hang
  off the header's late advance, so it was not taken; -54.6 ps is the best figure. The lane
  still needs its advance decided from registers.
* The copy engine's assembly path, formerly the least margin (+38.2 ps), has +410.0 ps alone
  since C0 computes its per-byte selects (``make synth SYNTH_TOP=amp_copy_engine CONFIG=0``;
  the synthesis top is now ``amp_copy_engine_flat``, not run again;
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
  its 691 tests took 29 minutes 41 seconds (126 minutes of CPU; the whole run 34 minutes
  28 seconds). On a 2-core machine the run is estimated, not measured, at about 70 to 80
  minutes (the CPU time over two cores plus the top-level builds, which then run side by
  side with fewer tests), inside CI's 120 minutes with little margin. The largest parts are
  the four top-level builds (both configurations, with and without the macro models), the
  multi-segment tests (``test_top_segments``, about 1,400 s of simulation on a loaded
  machine), the stateful tests and the debug-unit tests. The top-level simulation of the whole
  block in Verilator with cocotb runs at a few thousand cycles a second.
* The token buffer's histograms have no unit test of their own: a wrong count changes the
  dynamic codes, which the top-level dynamic and auto tests compare byte for byte with the
  reference model, so they are covered there, not in isolation.
* The token buffer's block hold and histogram window (``doc/units/token_buffer.rst``) are
  exercised by no test in the repository: the top drives ``hold``, ``step`` and the window's
  requests to 0 until the debug unit's wiring lands (the HALT_BLOCK and window tests of
  ``test_top_dbg`` stay xfail until then). Their bound checks (``amp_tok_buf_chk``: held only
  while hold, a block starts from a held stop only after a step, one window read outstanding,
  each answered once) run in every top-level test but see only the tied-off values there.
* The top-level Verilator build exhausts memory in the bring-up configuration when every
  variable of ``amp_cde_top`` is public to VPI; the build exposes only the top ports
  (``dv/tests/top/amp_top_public.vlt``).
* The compression path's segment command, token, block and row handshakes carry no bound
  checkers yet; the AXI4, AXI4-Lite, common-cell, token-buffer read-out, table-builder and
  encoder (code-table results, table sets, re-read, write data) checkers are bound.
* The segment scheduler's job layer (``amp_seg_job``, ``amp_seg_split``, ``amp_seg_mover``,
  ``amp_cksum_comb``) was not synthesized or timed. The segment command's address adds now end
  in the job layer's own command register; likely long paths left: the CRC-32 combine step (a
  32:1 choice of a constant, a carry-less 32x32 product and its reduction) is one cycle, and
  the mover's command addresses (``dst`` plus a slot's base or the final offset, 48-bit adds
  after a 4:1 slot choice) go into its request registers in the same cycle.
* The job layer's checkers (destination bounds of every segment and move, index order,
  result and combine handshakes) do not check that a move's write starts only after the read
  data of the moves before it returned (the overlap rule of several moves in flight); that
  rule rests on the read DMA's in-order return per requester, and ``test_top_segments``
  checks its outcome byte for byte.
* The checkers' cover properties are not collected into a coverage report; the coverage,
  formal-in-CI and mutant targets of the specification are added once every unit runs at the
  top level.
* The read DMA's rate against the host memory (200-cycle reads, out of order across IDs) is
  measured by ``test_rdma_rate`` with the DMA's unit harness, not at the top level. In the
  bring-up configuration one requester alone reads at 1.20 B/cycle (64 KiB, ``make test``,
  ``test_rdma_rate[1]``; 1.80 before the output mover's read requester was added): its share
  of the eight reads in flight, about two bursts of 128 bytes per 200-cycle round trip, is
  what the other requesters' guaranteed IDs leave. The server figure is 31.26 B/cycle of 32.
* The host memory's out-of-order return happens only while more read bursts are due than the
  R channel sends; with few bursts in flight (bring-up, one requester) they return in order.
* The multi-segment tests (``test_top_segments*``) add about 23 minutes of simulation on a
  loaded 8-core machine (the 1 MiB and split-edge jobs the longest), far past what
  ``make test`` can carry in its ten-minute aim; they are not yet trimmed.
* Staging slots (``dv/model/ampmodel/segment.py``): slot ``i`` starts at
  ``dst + floor(cap * start_i / N)`` with the offset rounded down to 32 bytes. Whether the
  rounding is of the offset or of the address is not yet written in the segment scheduler's
  page; the overflow tests use 32-byte aligned buffers, where both readings agree. After a
  staging overflow only the status and error code are specified; the model cuts its output
  at the capacity as for one segment, and the tests check the status only.
* The abort and read-error tests of multi-segment jobs show that the other lanes stop by the
  share of the source the job read (under 60%, bring-up 80%), not by a cycle bound.
* The checksum-combine unit bench runs one configuration (the unit has no parameter) and
  checks the unit page's fixed cycle counts (33-cycle latency, 34-cycle issue) rather than
  measuring them as a figure.
* Staging overflow of segments beyond the lane count (jobs over 512 KiB on two or more lanes)
  depends on timing: such a segment writes in place if its predecessors are final when it is
  dispatched. The model takes it as staged (the stricter limit); no test has a cap near that
  limit.
* The macro-branch tests (``test_match_lane_macros``, ``test_top_macros``) count no cover
  point for a read-during-write collision or a read after an idle cycle in a macro model: they
  show that their job sets pass with the models' unknown words, not that every RAM user's
  collision path was reached. They add two top-level builds (both configurations) to
  ``make test``. The match-lane throughput test writes its figure on both branches to the same
  figure file; the values are the same (the wrappers are cycle-identical on both branches).

* The checksum field of a ``CTX_INVALID`` completion record is not specified
  (``doc/descriptors.rst`` gives offset, consumed and produced 0); the stateful tests do not
  check it.
* The stateful tests post a stream's jobs in rounds (each job after the record of the one
  before) except ``test_top_inflate_state_one_queue``, which posts every job at once on one
  queue; the engine's hold-back of a job whose record is in use on the other lane is
  exercised there and in ``test_top_inflate_state_lanes`` only.
* A stateful job whose tail would exceed 1,024 bytes (a gzip header of over about 1,000
  bytes cut by a job) is specified to complete ``UNSUPPORTED``; no test posts one.
* Saving a context with 32 KiB of history took 6,419 cycles with 200-cycle memory
  (``test_top_inflate_state_figure[fixed]``), about twice the design bound of the inflate-lane
  page (about 2,200 cycles plus four write latencies); restoring it took 2,646 cycles (bound
  about 2,400 plus the decode of the job's source). Not analysed.
* The save and restore figures are measured from the host side: restore from the middle job's
  first read of its record to its first write of the record (this includes decoding the job's
  4 source bytes and its destination write), save from that write to the last record write's
  response.

Structure found in review
-------------------------

* The inflate lane and copy engine take their DMA and stream
  connections as flat ports (wired to the interfaces inside
  ``amp_inf_path``), because a unit synthesized alone cannot have interface ports. The queue
  manager, the DMAs, the feeder, the match lane and the token buffer keep interface ports and
  have flat-port wrappers (``*_flat.sv``) for synthesis instead; the units are to be brought
  to the second form.
* The encoder takes the trailer values, and gives its result, as flat ports (its segment,
  token-row, code-table, re-read and write ports are interfaces, flat in ``amp_encoder_flat``).
* Inside ``amp_tok_buf`` the interface signals are renamed to the former port names
  (``seg_valid_i``, ``row_valid_o`` and so on) by wires, so that the logic kept its text; the
  suffixes ``_i``/``_o`` there name internal nets, not ports.
* ``amp_rd_if_chk`` checks from the first cycle its reset input is high; inside the top that
  reset comes from a synchronizer, which out of random initial state may read high before its
  first clock edge, so the checker fired at time 0 when bound to the encoder's re-read port.
  It is not bound there: the encoder's own checker (``amp_enc_chk``, armed only after it has
  seen reset) checks the re-read requests and beats.
* The encoder's source re-read of a block stored under ``huff = auto`` is not cancelled by a
  job abort: it runs to its end (the segment still ends at the token buffer's last row).
* The encoder uses only the choice of each builder result, not its cost: no check compares the
  bits written for a block with the builder's cost.
* A server match lane has 128 ``fakeregfile_128x64`` macros (96 for the hash table: 16 rows of
  256 x 192 bits; 32 for the history), bring-up 16 (8 and 8), counted on the elaborated lane
  (Yosys ``read_slang`` with ``AMP_ASAP7_MACROS`` and the macros as black boxes, then
  ``hierarchy`` and ``stat`` on ``amp_match_lane_flat``), not from a synthesis report; with
  its token buffer a lane is still over the aim of about 100 macros. Register bits counted
  the same way (after ``proc``, ``stat -width``): 13,080 a server lane, 31,173 before. The lane's cells, flops
  and timing after the bucket rows, epochs, shared reads and one-byte slot extension have not
  been measured (``make synth`` not run); the figures in its unit pages are older.
* Token buffer, block hold and window: the window reads the literal/length counts of the last
  dynamic or auto block only when it closed while ``hold`` was high (its read-out then keeps
  them); for a block that closed without hold they read 0, since the read-out clears them for
  the next block of the set. A stored segment stops only at segment commands, not between its
  stored blocks (the encoder cuts those, the buffer does not see them). After a block closed
  under hold, its set is cleared before the next block of that set counts: 64 cycles of the
  writer a block while stepping.
* Token buffer rows: each half's ``amp_ram_1p`` keeps a capture register of its whole word
  (512 bits server, the padding included, which synthesis removes) that the buffer does not
  need, since it takes the read data in the cycle after the read; the wrapper has no option
  without it. The wrapper picks macros by area alone, so the buffer pads its 396-bit word to
  512 bits to get 8 ``fakeram7_256x256`` a server half instead of 48 ``fakeram7_256x34``. The
  write of a completed pair takes its half's port ahead of a read, so the read choice depends
  on the lane's ``tok_valid`` and count in the same cycle; that path and the unpacking on
  ``row_tok_o`` into the encoder are not timed (``make synth`` not run on the buffer since the
  change; the synthesis figures of its unit page are of the earlier two-port organisation).
* The selector's history read for the first window of an extended match takes its address
  from the loop's choice of exit (RAM data, extension compare, entry choice, address), since a
  slot holds only ``W + 1`` bytes; the path is not timed.
* The hash table sweeps itself (writes every row empty) for 256 cycles (128 in bring-up) after
  reset and after every 127 segments, with ``seg.ready`` low.
* At level default (four-byte hash) no position gets a match of length 3
  (``doc/compressed_output.rst``, "Hash table"): a three-byte repeat is coded as literals, and in
  the bring-up configuration (``W = 4``) every match at level default is a full-window match, so
  the lazy step is never taken there. Lengths 3 are found at level fast only.
* The level-fast figures of the rules test's three-byte repeats are loose: about half of the
  planted repeats are found (the others are dropped by bank conflicts), and the test asks for a
  quarter.
* The position width of the match lane (20 bits) is a literal in four files with no check
  against the segment length; it is safe for segments of up to 512 KiB plus priming only.
* ``amp_lane_history``'s header says that a read and a write of one word in one cycle return
  the old word; ``amp_ram_2p`` leaves that word undefined (the macros do), so the header
  should say that the reader never uses it. The match-lane tests pass on the macro branch.
* ``HASH_BANK_DROP`` counts in 32 bits and wraps.
* The queue manager's ring base, size, head and tail, its MSI address and data with
  QDONE_COUNT, and its doorbell records are RAM words (``doc/units/queue_manager.rst``,
  *Per-queue state*); what the scheduler and the dispatch see for all queues at once (enable,
  class, fault, abort, non-empty, slot, waiting and round counts, weights, pending nops, list
  tails, record pointers) stays in flops, about 55 a queue, and the cache's completion-info and
  result arrays (16 x 108 and 16 x 136 bits) are below the macro threshold and map to flops.
  The server configuration has not been synthesized since the change (only the Yosys
  elaboration count, 25,031 to 14,344 flop bits, and the bring-up synthesis of the unit page,
  56,694 cells and 12,181 flops, ``make synth SYNTH_TOP=amp_qm_flat CONFIG=1``).
* The ring word's doorbell check runs in one cycle after the RAM read (forward select, mask
  decode, two 15-bit subtracts, a compare and the tail select into the RAM's write data);
  its slack at 2 ns is not known until the server configuration is synthesized.
* The ring word's forwarding (an op that reads the word written in the same cycle) is not
  known to be reached by a test: with the forward removed from ``amp_qm_ring``, the six
  bring-up cases of ``test_top_jobpath_qm`` still passed. The checker's shadow compare
  (``WordSeen_A``) would catch a wrong word when it happens; a directed test of a doorbell
  during its queue's fetch issue (the case that needs the forward) is not written.
* A register access to the ring registers, ``QTAIL`` or ``QCTRL`` waits for the ring port
  behind fetch set-backs, head advances and fetch reads; the bound of 24 cycles is asserted by
  ``amp_qm_ring_chk`` in the tests, not proved.
* The write DMA's staging is one RAM shared by all requesters (``doc/units/write_dma.rst``):
  its cells, flops and macros have not been measured with ``make synth`` since the change
  (server 144 x 288 bits and bring-up 96 x 144 bits with the mover and the trace ring, tiled
  by the wrapper). All requesters together write one beat a cycle into it, the W channel's
  rate; a requester waits for the write arbiter only while others offer beats in the same
  cycles.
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

Verification of the driver, gather, inflate reads and debug window
-------------------------------------------------------------------

* ``test_top_driver`` runs the C driver with the testbench's hooks: its memory hooks write host
  memory while the simulation is paused, so no memory ordering or barrier of a real platform
  is exercised, and ``amp_cde_mmio_bus()`` (the memory-mapped hooks) is compiled but run by no
  test. The driver waits by polling the record; no test waits on the MSI through the driver.
* INF_BYTES_IN is "source bytes consumed" in the register map and "bytes on the read
  requester's data handshake" in the inflate-lane page; for a middle or last stateful job
  (which reads its context record) and for bytes read past a stream's end the two differ. The
  driver test compares the counters only over stateless jobs.
* The read-cap test counts bursts on the AXI port from AR to the last R beat; a lane's credit
  lasts until the lane takes the chunk's last beat from the read DMA, later, so the test checks
  a necessary condition of the cap, not the lane's credit count itself. Reads are told apart
  by the job's source and context-record address ranges. It runs in the server configuration
  only: the bring-up cap (8 chunks of one burst) equals that configuration's 8 reads
  outstanding on the whole port, so the bus cannot show a lane passing it (a first run on the
  uncapped lane passed there, which is why it was taken out).
* The fill-bound test computes the page's per-header bound in the test (``inf_fill_bound``)
  from the header's fields; against the current lane (no skip) it was exact on some headers
  and never below the measurement (0 to 53 cycles above).
* The window tests pick the lane that ran a one-lane job by its contents (which lane takes a
  job is not specified); WIN_HIST is checked only at block boundaries reached under
  HALT_BLOCK, where the token buffer's page says its counts are exact. WIN_HASH is not tested.
* Gather with a stateful middle or last job: the gather page lets the job's first read range
  (the context record) pass untranslated and translates every later range, while the inflate
  lane's page requests the record in chunks of one burst, so all chunks of the record but the
  first would be taken as source ranges. ``test_top_driver_gather`` posts such jobs.
* Gather: a decompress whose list is shorter than ``src_len`` but whose stream ends before the
  missing bytes is not tested (whether the lane reads the missing part is timing-dependent),
  nor DECERR on a list, an abort during a gather job, or the rate with short elements.

