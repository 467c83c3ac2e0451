Known issues
============

Features of the specification that this release does not have yet, tests that fail, targets
that are missed or not measured, and weaknesses found by review. One line and a reason each.
Figures name the make target or test that measured them; the README's results table carries
the same figures; cycle figures are from the ``.ci/run`` of this release's tree unless they
name an earlier run.

Features not built and limits of built features
-----------------------------------------------

=========================================== ==================================================
Feature                                     State and reason
=========================================== ==================================================
Multi-lane segmenting with priming          Built (``doc/units/segment_scheduler.rst``): the
                                            weighted split (side-by-side segment i of n weighs
                                            9 - n + i, ``doc/compressed_output.rst``),
                                            priming, tail blocks (a multi-segment dynamic or
                                            auto segment's last blocks close at boundaries G,
                                            2G, 4G and 8G bytes before its end,
                                            ``doc/compressed_output.rst``, "Blocks"), segment
                                            output held on chip in each lane's output hold
                                            (``amp_seg_hold``: 128 KiB a lane in the server
                                            configuration, 16 KiB in bring-up) and written
                                            once at its final address when the sizes before it
                                            are known, staging and moves for a segment whose
                                            output outgrows its hold, checksum combine, and a
                                            job table of two entries (a second multi-segment
                                            job splits and dispatches while the first one's
                                            tail, releases and moves run; a third waits at the
                                            intake with the jobs behind it); tested by
                                            ``test_top_segments``, ``test_top_seg4_*`` and
                                            ``test_top_seg4_table``.
Multi-segment output share                  On two or more lanes every segment after the
                                            first may write only the size of its staging slot
                                            (about ``cap * len_i / N``), whether it is written
                                            in place, held or spilled, so that the output does
                                            not depend on the lanes' timing: a job whose
                                            stream fits in ``cap`` can still end with
                                            ``ErrOutOverflow`` when one segment exceeds its
                                            share (incompressible input with ``cap`` close to
                                            the stored size).
Multi-segment moves and releases            A held segment that outgrows its hold spills whole
                                            to its staging slot and is moved as before (the
                                            part already held does not stay on chip); in
                                            bring-up the 16 KiB hold makes most segments
                                            spill. Sizes are not taken early from the table
                                            builder's block costs (the segment's size is known
                                            at its last table build, about G / W = 256 cycles
                                            before its end with the tail blocks; designed in
                                            the unit page, "Output hold", not built), releases
                                            go one at a time (a stalled release of the older
                                            job holds the younger one's back), and releases
                                            and moves do not start on the acknowledged part of
                                            a running segment (not built). Worst case,
                                            incompressible data on four lanes, the moves make
                                            a job about 1.75 times as long (computed in the
                                            unit page before the hold, not measured again).
Lane idle during its own tail               A lane takes its next segment or whole job only
                                            once its own encoder is done, so its feeder and
                                            match lane idle through the lane's last table
                                            builds and encoding: whole small jobs behind a
                                            four-lane job start 2,500 to 4,000 cycles after
                                            each lane's last source read (bound from the
                                            specification's schedule 800,
                                            ``test_top_seg4_table_small_behind``, an expected
                                            failure), and the small-job aggregate stays at the
                                            figure of the Targets table (design aim 28
                                            B/cycle). Two segments a lane (the feeder's status
                                            kept for the trailer while the next job starts)
                                            are not built.
Second job on staggered lanes               A job waiting for lanes keeps its split's segment
                                            order, so when the first job's lanes free one by
                                            one the second job's longest segment starts last:
                                            two 256 KiB four-lane jobs back to back run at
                                            15.24 B/cycle (``make test``,
                                            ``test_top_seg4_back_to_back``).
Segment scheduler size                      With the two-entry job table the split and the
                                            checksum combine are one a job entry: the server
                                            scheduler is 63,554 cells, 8,369 flops, +283.1 ps
                                            (``make synth SYNTH_TOP=amp_seg_sched_flat
                                            CONFIG=0``, before the entry's split into three
                                            modules), the bring-up one 47,204 cells, 6,212
                                            flops, +368.5 ps (``CONFIG=1``, after it), past
                                            the 40,000 cells a unit laid out alone should
                                            have.
Stored blocks from the lane's history       Not built: a stored block under huff = auto
                                            re-reads its source through the read port, on
                                            random data on four lanes a second pass of the
                                            whole input (10.99 B/cycle for 512 KiB of random
                                            bytes, measured before the output hold, ``make
                                            test-long``, ``test_top_seg4_random[512k]``; the
                                            256 KiB case of ``make test`` is in the README).
Inflate table fill: distance zero lengths   The litlen fill skips zero lengths; the distance
                                            fill still takes every one of its at most 30
                                            symbols a cycle (it runs beside the longer litlen
                                            fill, so the block start rarely waits for it).
Inflate: literal pairs                      Only a first literal code of at most 9 bits (a
                                            root entry) and a second of at most 8 bits are
                                            paired, never at input end: in a fixed block a
                                            literal 144 to 255 (9 bits) is never the second.
Inflate read cap, bring-up stored blocks    The bring-up cap stays 2 chunks of 512 bytes (1
                                            KiB, ``doc/units/inflate_lane.rst``, "Source reads
                                            and their cap"): by the page's rule ``(C - 1) *
                                            K`` = 512 bytes ahead at 200-cycle reads, about
                                            2.6 bytes a cycle of source, below the copy
                                            engine's 16, so a bring-up stored block or context
                                            record passes at that rate (computed, not
                                            measured). A source at an unaligned address costs
                                            one more burst a chunk in both configurations.
Inflate read cap, bring-up literal rate     Bring-up inflate of literal-heavy level-6 streams
                                            fell from 1.106 to 1.046 bytes a cycle with the
                                            cap in the release before this one, and is 1.117
                                            in this tree
                                            (``test_top_inflate_perf[cfg1-literal]``), since a
                                            bring-up requester alone may hold 4 of the 8 IDs
                                            (the read DMA's reserve rule). An unaligned chunk
                                            still takes one more burst, and so one more of a
                                            requester's IDs; chunk ends on the source's 8-beat
                                            blocks (with a bit buffer that takes a partial
                                            beat inside the stream) are not built.
Source gather: list start                   Built (``doc/units/gather.rst``). A translator
                                            reads the list only from the job's first source
                                            range on, so every gather job, and every segment
                                            of a multi-segment one, waits one read latency for
                                            its first entries; a read at job load would need a
                                            longer walk generation than one bit.
Source gather: segments walk from entry 0   Each segment of a multi-segment gather job, and
                                            each encoder re-read port, walks the list from its
                                            first entry: a later segment reads the list
                                            entries before its start and passes over them at 2
                                            cycles each (not measured).
Source gather: short elements               The walker takes about 4 cycles per element (2 per
                                            element passed over) and list reads share the
                                            response stream: elements shorter than about four
                                            data beats read below one beat a cycle (not
                                            measured).
Source gather: element end past 2**48       An element whose address plus length passes 2**48
                                            is not rejected; its reads wrap.
Source gather: inflate last error           ``INF_STATUS.LAST_ERR`` shows ``RD_SLVERR`` for a
                                            job that completes with ``GATHER_LIST``: the
                                            lane's own result, before the path replaces the
                                            code.
Source gather: flops                        About 2,400 flops a translator in the server
                                            configuration (entry buffer, re-packer hold and
                                            response register), ten translators; not
                                            synthesized.
Source gather: re-read order                A translator continues from its current element
                                            for a range that starts at or after it (the
                                            encoder's block re-reads in increasing order among
                                            them) and re-walks the list from entry 0 otherwise
                                            (one read latency more). That the encoder's
                                            re-reads come in increasing order is assumed from
                                            its page, not checked by a bound checker.
Source gather: order FIFO ready             The order FIFO's write ready is combinational from
                                            its pop in the same cycle (a path from the
                                            response side into the request side), not timed.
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
                                            header) are sequential, each waiting for its write
                                            responses; the replay and tail beats take ``D /
                                            128 + 2`` cycles each. The save figure of
                                            ``test_top_inflate_state_figure`` (8,351 cycles
                                            under the 4 KiB read cap; 7,096 without a cap, an
                                            earlier run) spans the next job's restore and
                                            closing header write too (its window ends at the
                                            stream's last record write), so the save alone is
                                            not measured; by difference it was about 3,800
                                            cycles before the cap.
Stateful jobs: restore and the read cap     The context record (34,880 bytes) is read under
                                            the lane's read cap: a full restore takes 4,172 to
                                            4,389 cycles at 200-cycle reads under the server
                                            cap of 4 KiB (``test_top_inflate_state_figure``),
                                            against 2,647 to 3,083 without a cap and 8,097 to
                                            8,319 under a 1 KiB cap (earlier runs). The 4 KiB
                                            cap was to pass the record at the copy engine's
                                            16 bytes a cycle; it does not (about 8.5 bytes a
                                            cycle), cause not analysed. The bring-up cap
                                            stays 1 KiB.
Stateful jobs: dispatch hold                A middle or last job whose record is in use by a
                                            running job holds the inflate path's job input, so
                                            a job of another queue behind it waits too.
Stateful jobs: aborted job                  An aborted stateful job writes no record: the
                                            record stays as the previous job left it (open),
                                            and software that goes on with the stream after an
                                            abort gets output without the aborted part.
Stateful jobs: bit offsets near 512 MiB     A restored job counts stream bits from the
                                            record's first byte in a 32-bit offset: a source
                                            within 34,880 bytes of the 2**29-byte limit would
                                            wrap it.
Inflate controller size                     The restore sequence is in ``amp_inf_restore``;
                                            ``amp_inf_ctrl`` has about 650 lines of logic
                                            (about 970 with ports, declarations and the
                                            Zstandard hand-over state), with the block hold:
                                            past the coding standard's 600. The save decision
                                            and the result are the next parts to move out.
                                            ``amp_dbg`` is about 675 lines, also past it (its
                                            register decode is the part to move out).
HALTED before a compress job's end          A compression lane's held is its token buffer's:
                                            after the step of a job's last block, HALTED
                                            returns once the encoder has taken the last row,
                                            while the encoder, the write DMA and the completion
                                            record still finish the job (the token buffer does
                                            not see the encoder's idle).
Window read held past the router time-out   A target that keeps ``req_ready`` low (its owner
                                            busy, e.g. after HALT_NONE while the read waits)
                                            gets the read answered SLVERR by the router after
                                            256 cycles; the debug unit stays busy, and the
                                            router answers its other registers SLVERR, until
                                            the target has answered.
Inflate block hold and the packer           While an inflate lane is held at a block boundary
                                            the copy engine's packer keeps the block's last
                                            partial beat (up to ``D/8 + 15`` bytes), because
                                            every beat but a write's last must be full; those
                                            bytes reach memory only after the hold ends.
Inflate history window: bytes never written The history RAMs are not cleared, so a
                                            debug-window read of history bytes that no job has
                                            written answers what the RAMs hold, not 0.
LZ4 blocks (format 4, decompress)           Built (``doc/units/lz4_decoder.rst``): the
                                            sequence parser on the bit buffer (literals 16
                                            bytes a cycle, length bytes up to 16 a cycle),
                                            matches up to 32 KiB back on the copy engine,
                                            matches further back read from the job's own
                                            destination, CRC-32 of the output. Limits: in a
                                            gather job a match more than 32 KiB back ends
                                            with ``LZ4_HISTORY`` (0x61, the specification's
                                            limit of this build); each far match raises far
                                            mode alone, so it pays the drain of the source
                                            chunks in flight, its read and a new source read
                                            (about 450 to 600 cycles at 200-cycle reads, a
                                            design figure, not measured); a far read's
                                            ``SLVERR`` or ``DECERR`` (reported at the
                                            match's offset field) is not tested; the lane's debug events count no
                                            LZ4 symbols and an LZ4 block does not raise
                                            ``block_end``; no test measures the decode
                                            rate (the specification sets none for LZ4).
                                            The server lane with the decoder meets 2 ns
                                            before placement by +23.5 ps; the bring-up
                                            lane fails it by 55.6 ps in the decoder's
                                            room and bytes-written update ("Timing and
                                            layout"). LZ4 compression (the next
                                            release's other direction) is not specified
                                            yet.
Zstandard frames: compressed blocks         Built (``doc/units/zstd_decoder.rst``,
                                            ``doc/units/zstd_tables.rst``): the frame walk,
                                            raw and RLE blocks, and compressed blocks: the
                                            block copied into a 128 KiB block RAM, literals
                                            raw, RLE and Huffman-coded in one or four streams
                                            decoded side by side (direct and FSE-coded
                                            weights, treeless literals), the sequences section
                                            with predefined, RLE, FSE-coded and repeat tables
                                            and three interleaved states, repeat offsets,
                                            execution on the copy engine, and history past the
                                            lane's 32 KiB read back from the job's own
                                            destination once the write responses of its bytes
                                            have returned (windows up to 8 MiB); the content
                                            size and XXH64 checksum. Limits: in a gather job a
                                            far match (offset over 32 KiB) still ends with
                                            ``ZSTD_HISTORY`` (0x52), because the gather unit
                                            translates the requester's ranges as source
                                            offsets; a far read's SLVERR or DECERR is reported
                                            at the block header's offset (no test reaches it);
                                            a block with far matches drops and re-reads up to
                                            4 KiB of source (1 KiB bring-up) after its far
                                            reads; the rate is far below its aim (Targets). An
                                            error in the FSE description of the Huffman
                                            weights is answered ``ZSTD_FSE_TABLE`` at the
                                            description's byte + 1, as the reference model
                                            answers it. The lane with the decoder has 118 /
                                            112 RAM macros (server / bring-up: 32
                                            ``fakeram7_2048x39`` for the block and literal
                                            RAMs, 16 ``fakeregfile_128x64`` for the four
                                            Huffman table copies at four entries a word, 20
                                            ``fakeram7_64x21`` for the sequence tables); its
                                            synthesis figures are in "Timing and layout".
                                            ``amp_zstd_blk_walk`` is 671 lines (565 neither
                                            blank nor comment) and ``amp_zstd_blk`` 653
                                            (connections). A new Huffman
                                            table takes 2,048 cycles (one entry a cycle); the
                                            predefined FSE tables 107, 124 and 68 cycles.
                                            Zstandard jobs raise no symbol or block debug
                                            events, and the block hold does not stop between
                                            Zstandard blocks.
Multi-segment staging bytes                 A multi-segment compress job leaves its staged
                                            segments' bytes in ``[dst + produced, dst + cap)``
                                            after the moves (``doc/descriptors.rst`` says so);
                                            software that expects the space past ``produced``
                                            untouched must not use multi-segment jobs with
                                            that buffer. The soak test excepts these jobs from
                                            its poison check past ``produced``.
Read DMA, two stalled requesters            No ID is held back for requesters with no burst
                                            waiting (``doc/units/read_dma.rst``), so two
                                            requesters that stop draining (``rsp_ready``
                                            low) may hold every ID between them (``IdCap``
                                            each, 32 + 32 of 64, 4 + 4 of 8); the others then
                                            wait until one of them drains again
                                            (``test_rdma[*-rd_test_idcap]``, expected to
                                            fail). One stalled requester holds at most
                                            ``IdCap`` and blocks no other's returns
                                            (``test_rdma[*-rd_test_idcap1]``).
Inflate read cap, unaligned server sources  The cap also counts AXI bursts (at most ``(C + 1)
                                            * K / D``: 17 server, 12 bring-up); an unaligned
                                            source costs one more burst a chunk, so only 8
                                            chunks (2 KiB) are in flight instead of 16: stored
                                            blocks from unaligned sources read more slowly
                                            (not measured; the level-6 inflate figure did not
                                            change).
Blocks by coding                            Not built: BLOCKS_STORED, _FIXED and _DYNAMIC
                                            count the table builder's answers, so blocks of
                                            segments whose coding the descriptor fixes (huff
                                            stored or fixed) are not counted.
Trace ring record opcode                    The queue manager keeps no opcode for a job ended
                                            before dispatch: its record says 0xFF, a nop's too
                                            when the descriptor checks or an abort end it.
Counter select area                         Each counter's event select is split by increment
                                            bit (bit 0 over the 128 sources, bits 1 to 3 over
                                            the 58 sources that carry them, bits 4 and 5 over
                                            the 12 byte counts) and the lanes' token and
                                            length-bin counts are popcount trees; the event
                                            bus organised per unit with a small select per
                                            counter is not built, and this select was not
                                            synthesized (an earlier variant: 104,309 cells,
                                            server; the unit stays past the 40,000 cells a
                                            unit should have for layout).
Read DMA proof time                         The read DMA's ID-rule proof (bring-up, ``make
                                            formal``) took 60 s of its 300 s time-out in this
                                            release's ``.ci/run`` (8 cores), but 240 s at a
                                            machine load of about 23 while the reorder buffer
                                            was reworked, and timed out once at that load: on
                                            a loaded 2-core machine it may time out (a
                                            failure, never a pass). The server configuration
                                            is not proven.
Read DMA margin                             Met (``make synth SYNTH_TOP=amp_rdma_flat
                                            CONFIG=0``: 112,414 cells, 15,239 flops, 16
                                            macros, +719.3 ps, total 0; bring-up 32,716 cells,
                                            +696.7 ps on the RTL before the present ID rule,
                                            ``doc/units/read_dma.rst``). A request taken in
                                            the cycle of its requester's abort is dropped with
                                            the queued ones, and a requester posts at most one
                                            range every other cycle.
=========================================== ==================================================

Tests that fail or are expected to fail
---------------------------------------

The tests below carry an expected-failure mark for this build, each strict (a pass fails the
suite) and naming the failure it expects; each job's answer (status, code, offset, consumed,
produced, bytes written, checksum) is checked against the model before the mark applies.
Marks on a ``_long`` variant follow its short case and were not run in this release.
Other marks are conditional and do not apply here: ``xfail_unbuilt`` of the compress and
multi-segment tests (taken only when the testbench's statement of the build lists the feature
as missing), the checksum-combine bench's mark (taken only without
``rtl/feed/amp_cksum_comb.sv``) and the inflate tests' mark for streams answered
``UNSUPPORTED`` (their list, ``DYNAMIC_PENDING``, is empty).

=================================================== ===========================================
Test                                                Reason
=================================================== ===========================================
``test_top_seg4_table_small_behind``                xfail: a lane takes its next job only once
                                                    its own encoder is done, so each lane's
                                                    next source read comes 2,500 to 4,000
                                                    cycles after its last (bound 800, derived
                                                    in the test from the specification's
                                                    schedule); every output equals the model's.
``test_top_compress_latency_4k_bins[dynamic]``      xfail (a missed target, the answer
                                                    checked): fourteen 4 KiB binary-record
                                                    inputs using 272 to 274 literal/length bins
                                                    and thirteen of random bytes with no match
                                                    (257 bins), each raw, zlib and gzip, lanes
                                                    1, dynamic, 100-cycle memory: worst 2,956
                                                    cycles to the completion record's last data
                                                    beat (the record's write response one write
                                                    latency later; ``literals:4096:10``, raw),
                                                    over the 2,400 target (Targets).
``test_top_inflate_perf_mix[sampled]``              xfail (a missed target, the answers
                                                    checked): zlib level-6 streams of a 16 KiB
                                                    piece from each 64 KiB of the mix, both
                                                    lanes busy, 200-cycle reads, 2.83 output
                                                    bytes a cycle per lane, under 3 (Targets).
``test_rdma[*-rd_test_idcap]``                      xfail: with two read requesters held from
                                                    the start (``rsp_ready`` low) the others
                                                    get no ID and end none of their ranges
                                                    while the two are held: the ID rule that
                                                    lets any two busy requesters reach the
                                                    port's 64 (8) reads in flight lets two
                                                    stalled ones hold every ID (``IdCap``
                                                    each); the cap, the two's IDs and every
                                                    requester's data are checked.
``test_top_inflate_bytes_long[cfg0-*]``             xfail (a premise of the test, not a wrong
                                                    answer): the two copies of a stream were to
                                                    alternate between the two inflate lanes,
                                                    but copy 0's first two jobs both ran on
                                                    lane 0; every record, output and context
                                                    record matched the model; cause not
                                                    analysed.
=================================================== ===========================================

Targets
-------

=========================================== ==================================================
Target (server configuration)               State
=========================================== ==================================================
512 KiB compress, lanes 4, >= 27 B/cycle    Missed after two attempts at the placement scheme:
                                            19.67 B/cycle in the target's set-up (lanes = 4,
                                            dynamic, fast, prime 8 KiB, gzip, 200-cycle reads
                                            out of order across IDs; 26,650 cycles from
                                            doorbell to record, ``make test``,
                                            ``test_top_segments_rate_512k``, this release's
                                            ``.ci/run``) with the output hold, the weighted
                                            split and the tail blocks. Figures of the
                                            attempts: 17.17 B/cycle on the scheme they started
                                            from (staging and moves across the read port, 81%
                                            of the output moved; bound 21.3 B/cycle), 18.88
                                            after the first (the output hold and the weighted
                                            split). The bound of this scheme, worked out on
                                            the model with this job's segment ratios (0.40 to
                                            0.75) and no start, tail or latency cost
                                            (``doc/units/segment_scheduler.rst``): 24.2
                                            B/cycle with the weighted split, 24.4 with the
                                            best split on a 4 KiB grid, 21.1 with the equal
                                            split; a segment's bytes can reach their final
                                            address only once the sizes before it are known,
                                            and what is still unplaced then crosses the 32
                                            B/cycle write channel. What remains of the gap
                                            (``doc/units/segment_scheduler.rst``, "Cycle
                                            budget of the four-lane job"): the start, each
                                            lane's last blocks after its search (the tail
                                            blocks' short blocks meet in the shared table
                                            builder), the release chain, and sizes not taken
                                            early from the builder's block costs. 27 is not
                                            reachable with this scheme on four 8 B/cycle
                                            lanes. Lanes = 1, fixed, prime 0: 7.71 B/cycle
                                            (``test_top_compress_rate_mix512k``).
Inflate level 6, 2 lanes, >= 3 B/cycle each Met on the whole mix, missed on the sampled
                                            set (server, 4 KiB read cap, 200-cycle reads,
                                            both lanes busy, two queues, every output equal
                                            to Python's zlib; pytest runs of the tests, not
                                            a ``.ci/run``): the whole 512 KiB mix as eight
                                            64 KiB level-6 zlib streams (3.58 bytes a
                                            symbol) 3.874 B/cycle per lane, 67,673 cycles
                                            from the first doorbell to the last record
                                            (``make test-long``,
                                            ``test_top_inflate_perf_mix[whole]``; 2.969 and
                                            88,305 cycles before the 8-bit literal pairs); a
                                            16 KiB piece from each 64 KiB of it (2.97 bytes
                                            a symbol) 2.83 B/cycle per lane, 23,158 cycles
                                            (``make test``,
                                            ``test_top_inflate_perf_mix[sampled]``, an
                                            expected failure; 2.239 before). Where the
                                            sampled set's cycles go, job by job, and its
                                            bound: ``doc/units/inflate_lane.rst``, "Cycles
                                            of the mix's sampled set". What keeps it under
                                            3: each job's start-up (about 440 to 770 cycles:
                                            200 of read latency, the zlib and dynamic
                                            headers, the table fill one symbol a cycle) on
                                            four jobs a lane, the record and run pieces (1.1
                                            and 1.4 bytes a symbol, 1.88 and 2.14 B/cycle
                                            with the pairs), which the dispatch order puts
                                            on one lane, and the stored piece at about 8
                                            B/cycle. On two text-rich 16 KiB slices of the
                                            mix (``make test``,
                                            ``test_top_inflate_perf[cfg0-l6]``, offsets
                                            40,000 and 117,777): both lanes busy 3.568
                                            B/cycle per lane (3.14 before), the same two
                                            streams on one lane alone 4.108 (3.75).
                                            Bring-up's one lane (8 KiB streams, its cap of 1
                                            KiB): 3.10 B/cycle (2.92); the specification's
                                            target is for the server configuration.
Inflate of literal-heavy streams            Measured, no target of its own: zlib level 6 on
                                            data of 1.28 bytes a symbol, 1.396 B/cycle on one
                                            lane (1.18 before the 8-bit pairs), 1.092
                                            literal/length symbols a cycle from doorbell to
                                            record (``make test``,
                                            ``test_top_inflate_perf[cfg0-literal]``, a pytest
                                            run); both lanes busy 1.377 per lane, bring-up
                                            1.297. Its literals' codes are mostly 8 bits or
                                            longer, and a 9-bit second literal is not paired.
4 KiB compress, lanes 1, 100-cycle memory   Missed with huff = dynamic on data that uses most
                                            bins: 4 KiB inputs of
                                            ``dv/tests/cases/cmp_inputs.py``, each raw, zlib
                                            and gzip, one job at a time on an idle block:
                                            thirteen of random bytes with no three-byte string
                                            repeated (``literals`` of thirteen seeds: no
                                            match, so 4,096 literal tokens, every literal
                                            value and the end-of-block code, 257 of the 286
                                            literal/length bins) and fourteen of binary
                                            records, 272 to 274 bins (``field_records`` of
                                            thirteen seeds: a 4-byte counter with a flag byte,
                                            random 8-byte groups, runs of 1 to 40 bytes,
                                            rising 16-bit values; and ``bin_records``:
                                            counters, random bytes and runs). Worst: 2,956
                                            cycles from the doorbell write to the completion
                                            record's last data beat, on ``literals:4096:10``
                                            raw (record stamps end minus start 2,934; the
                                            record's write response comes one write latency,
                                            100 cycles, later), target 2,400 (``make test``,
                                            ``test_top_compress_latency_4k_bins[dynamic]``, an
                                            expected failure); the random bytes 2,939 to
                                            2,956, the binary records 2,726 to 2,916. Fixed on
                                            the same jobs, worst 939 cycles
                                            (``literals:4096:2``, zlib; target 1,200, met,
                                            ``test_top_compress_latency_4k_bins[fixed]``);
                                            both from a pytest run of the two tests on this
                                            tree, not a ``.ci/run``. The dynamic job waits for
                                            its block's table, and the builder's latency grows
                                            with the bins used (969 cycles for 128 bins, 1,654
                                            worst, ``test_huff``); the block's tokens then
                                            take up to 512 cycles to encode at 8 a cycle
                                            (4,096 literals on random bytes, about 2,600
                                            tokens on the field records): the architecture's
                                            budget with the builder's worst case comes to
                                            about 3,100 cycles. On text (40 bins) both are met
                                            in this release's ``.ci/run``: fixed 937 cycles
                                            (``test_top_compress_latency_4k``), dynamic 1,675
                                            (``test_top_compress_latency_4k_dynamic``).
Zstandard decompress, design aim 4 B/cycle  Missed: 0.973 output bytes a cycle per lane with
                                            both lanes busy (zstd level 3 of the 512 KiB mix
                                            from the zstandard package, 200-cycle reads;
                                            1,048,576 bytes in 538,783 cycles; ``make
                                            test-long``, ``test_top_zstd_rate``, measured
                                            before the executor was split into two modules).
                                            Each job has 13,160 matches more than 32 KiB back,
                                            each read back from the destination: at 200 cycles
                                            a read and 8 far reads in flight (server) they
                                            alone take about 13,160 x 200 / 8 = 329,000 cycles
                                            a job, a bound of about 1.6 B/cycle for this
                                            scheme (worked out from the design's figures, not
                                            on the model); the aim needs far reads that do not
                                            hold the lane's input (source re-read after each
                                            far block), more reads in flight, or a larger
                                            on-chip window.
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
                                            0.2%; ``make ratio CORPUS=<folder> SEGMENTS=1``;
                                            100.0% with the weighted split). At the top level,
                                            on the same data in one run: 100.18% for 256 KiB
                                            of the mix (``make test``,
                                            ``test_top_seg4_bench[256k]``), 99.89% for the 512
                                            KiB benchmark before the weighted split (``make
                                            test-long``).
Counters and trace under 1% loss            Met on the specification's benchmarks, with every
                                            counter selected and enabled, the on-chip trace
                                            recording and the trace ring written, against both
                                            off in the same run: +0.145% cycles for the 512
                                            KiB compress benchmark (lanes 4, fast, dynamic,
                                            prime 8K, gzip, 200-cycle reads out of order;
                                            30,634 cycles on, 30,610 and 30,569 off; ``make
                                            test-long``, ``test_top_dbg_cost_bench_compress``)
                                            and +0.115% for the inflate benchmark (zlib
                                            level-6 streams of the mix, both lanes busy;
                                            ``make test``,
                                            ``test_top_dbg_cost_bench_inflate``). The smaller
                                            jobs of ``test_top_dbg_cost`` give +0.016% and
                                            +0.071%.
Lane and token buffer RAM macros (aim 100)  Design aim of about 100 macros for a server match
                                            lane with its token buffer, missed after two
                                            attempts: 160 (128 for the lane: 96
                                            ``fakeregfile_128x64`` for the hash table, 32 for
                                            the history; 32 for the token buffer: 16
                                            ``fakeram7_256x256`` and 16
                                            ``fakeregfile_128x64``), counted on the elaborated
                                            units (Yosys ``read_slang`` with
                                            ``AMP_ASAP7_MACROS``, ``hierarchy`` and ``stat``),
                                            not from a synthesis report. The first attempt
                                            took the lane from 224 to 128, the second the
                                            token buffer from 144 to 32 (bring-up buffer 40 to
                                            12). The lane's hash table (96) and history (32)
                                            now set the count.
Core clock 500 MHz (2 ns), slow corner,     Missed: the bring-up top, synthesized
before placement                            hierarchically (``make synth``, ``CONFIG=1``,
                                            ``SYNTH_HIERARCHICAL=1``, RTL before the 8-bit
                                            literal pairs), -236.8 ps, total -34,295.5 ps
                                            (the bit buffer's window through the dynamic
                                            header's decoder and the lane's advance select);
                                            the bring-up inflate lane on this release's RTL,
                                            -55.6 ps (the LZ4 decoder's room and
                                            bytes-written update); the server top not
                                            synthesized on this release's RTL; every server
                                            unit synthesized alone meets it ("Timing and
                                            layout").
=========================================== ==================================================

Timing and layout
-----------------

* The checksum snapshots at write-burst boundaries (``amp_copy_cksum``) and the Zstandard
  checksum's entries per write burst (``amp_zstd_wr_ck``) are synthesized within the inflate
  lane (below); the copy engine with its snapshots alone in bring-up only (``make synth
  SYNTH_TOP=amp_copy_engine_flat CONFIG=1``, +207.3 ps, ``doc/units/copy_engine.rst``). The
  write DMA's count of the bytes before a failed burst (a 32-bit subtract before its done
  FIFO) is not synthesized on this RTL; the write DMA's figures (its unit page, and the whole
  bring-up synthesis below) are of earlier RTL without it.
* Slack figures are before placement (``make synth``) unless named: no wire delay and ideal
  clocks. ``make pnr`` lays the bring-up units out one by one from one ``config.mk`` and
  ``unit.sdc`` and checks router DRC and setup and hold slack from the flow's metrics
  (``syn/pnr_check.py``, a line a unit); it has not been run to its end over every unit.
  Each unit's run starts from scratch (its earlier logs, reports and results removed) and the
  check reads only the metric files written since that run's start, a missing metric failing
  the unit; every unit is tried and the target fails if the flow failed on any of them or
  the check fails. That check was changed after the layouts below (then every metric file of
  the unit's folder was merged, whatever run wrote it); they have not been run again since.
  In this release it ran in the background (2 threads) on a copy of the tree at the start of
  the release's work, on a machine shared with other builds (load 15 to 27 on 8 cores): the
  register block (``amp_regs_flat``) routed with no DRC violation, 3,544 cells, 524 um2, 44.5%
  utilisation, setup +1,177.7 ps at the slow corner and hold +41.9 ps at the fast corner, in
  39 minutes; the gather job table (``amp_gather_jobs_flat``: 11,954 cells, 39.3%, +346.3 ps,
  hold +59.1 ps, 90 minutes) and the gather translator (``amp_gather_flat``: 13,112 cells,
  41.6%, +509.3 ps, hold +50.1 ps, 62 minutes) routed with no DRC violation as well; the
  debug unit's run was stopped in placement so that the feeder could run instead, on the
  release tree (``amp_feeder_flat``: 7,428 cells, 995 um2, 41.9%, no DRC violation, +517.5
  ps, hold +44.9 ps, 29 minutes), and the segment scheduler (48,495 cells in bring-up with
  its two job entries) was not started. Not laid out in this release: the debug unit, the
  segment scheduler and every unit over 40,000 cells. From earlier releases: the
  segment scheduler before the output hold (23,057 cells, +112.1 ps, +40.8 ps hold, no DRC
  violation) and the feeder (+414.9 ps, +46.4 ps hold) routed; an earlier copy engine reached
  global routing (+66.7 ps) and its detailed routing was stopped at 10% after 40 minutes with
  12.5 GB. Units over 40,000 cells (bring-up, from the whole bring-up synthesis below: the
  inflate lane with its copy engine and Zstandard decoder, the Huffman table builder, the
  queue manager, the match lane, the encoder, the DMAs, the segment scheduler with its two job
  entries, the token buffer) are not expected to route on this machine as they are (about
  30,000 cells route in an hour here and 60,000 take 18 GB); they are listed, not laid out.
* The bring-up top as a whole (``make synth SYNTH_TOP=amp_cde_top CONFIG=1`` with
  ``SYNTH_HIERARCHICAL=1`` in the environment, before placement, about 2 hours on the shared
  machine), on this release's RTL before the LZ4 decoder, the block decoder's registered
  forward-window requests and the later changes: 1,202,143 cells, 143,688 flops, 265 RAM
  macros (129 ``fakeregfile_128x64``, 40 ``fakeram7_256x32``, 32 ``fakeregfile_32x46``, 32
  ``fakeram7_2048x39``, 20 ``fakeram7_64x21``, 8 ``fakeram7_256x256``, 4
  ``fakeregfile_64x64``), 339,421 um2. Worst setup slack -447.7 ps, total -87,255 ps: the
  Zstandard forward window's position (``u_fwd.pos_o``) through the block walk, the sequences
  walk and the FSE table unit's normalised-count reader (``u_ncount``) back into the forward
  window's word register (``u_fwd.w0_q``), one cycle across four modules that hierarchical
  synthesis keeps apart (the lane synthesized flat passes on the same position, below); the
  five worst paths are all on it. That cycle is now cut by registers (the forward
  window's advance and seek at its ports, and the other registers listed in
  ``doc/units/zstd_decoder.rst``, "Hierarchical synthesis of the block decoder"); the block
  decoder, the smallest wrapper holding the four modules, synthesized with them kept apart
  (``SYNTH_HIERARCHICAL=1 make synth SYNTH_TOP=amp_zstd_blk_flat CONFIG=1``, and
  ``CONFIG=0``) went from -626.9 ps (total -114,310.6 ps; 100,693 cells, 11,013 flops, 68
  macros) to +130.7 ps, total 0 (100,895 cells, 11,101 flops, 68 macros), and gives +134.8
  ps, total 0 in the server configuration (101,572 cells, 11,230 flops, 68 macros); the FSE
  table unit's advance into the forward window's advance register is at +350.9 ps in both.
  The bring-up top synthesized again on the RTL with the cut and the LZ4 decoder (before the
  8-bit literal pairs; same command, about 80 minutes beside CI): 1,209,173 cells, 144,303
  flops, 265 RAM macros, 340,254 um2; that cycle is no longer among the worst, but the top
  still fails 2 ns: worst setup slack -236.8 ps, total -34,295.5 ps, the five worst paths
  from the bit buffer's window (``u_bitbuf.win_q``) through the dynamic header's code-length
  decoder (``u_dyn_hdr.gen_dec[0].u_dec``) and the lane's one-hot select of the advance (the
  AND-OR of the advance owners, the dynamic header's and the controller's inputs, read in the
  netlist; not the Zstandard/LZ4 choice, which feeds another input) into the bit buffer's
  window and valid count. Whether this path was there before the cut is not known: the earlier
  run reports its five worst paths only, all on the Zstandard cycle. With the modules kept
  apart the dynamic header's advance is to be registered (not done); the flat bring-up lane
  fails elsewhere (below). Per unit (bring-up, cells a unit instance, an earlier run of the
  whole top): encoder 65,319, inflate
  lane with copy engine and Zstandard decoder 446,448, Huffman table builder 91,573, write DMA
  70,219, queue manager about 58,900, segment scheduler 48,495, match lane 43,619, debug unit
  36,672, token buffer 35,631, read DMA 31,993, gather translator 11,434 (four for
  compression) and 11,266 (inflate), gather job tables 12,490 and 7,610, feeder 7,335, output
  hold 3,869, register block 2,983 (``doc/integration.rst``).
* ``make netlist``'s checks on the earlier netlist of 1,186,217 cells, run by hand as the target runs them (the target
  itself was not run as one command): the X-start check in Icarus
  (``dv/netlist/amp_xstart_tb.sv`` with the platform's RVT cell views and the project's macro
  models, ``-gno-specify``) passes: every one of the 12 control outputs known from the first
  core cycle after the reset and on each of 256 cycles checked (compile and run about 8
  minutes). The Verilator top-level test on the netlist (``dv/netlist/test_netlist_top.py``)
  has not run: on an earlier netlist it was stopped after 31 minutes still in Verilator's
  elaboration at 11.5 GB, to leave the memory to CI. A unit's netlist instead of the whole, as
  the sign-off allows, was not tried.
* The inflate lane with the Zstandard decoder met 2 ns before placement in both
  configurations on the RTL before the 8-bit literal pairs (``make synth
  SYNTH_TOP=amp_inf_lane_flat CONFIG=0`` / ``CONFIG=1``): 412,787 / 384,654 cells, 35,140 /
  31,247 flops, 118 / 112 macros, +94.9 / +83.5 ps, total 0 (``doc/units/zstd_decoder.rst``).
  On this release's RTL (the pairs, the LZ4 decoder and the block decoder's registered
  requests) the server lane meets it by +23.5 ps, total 0 (432,594 cells, 38,144 flops, 118
  macros, ``CONFIG=0``; +27.4 ps and 428,944 cells with the pairs alone), from the bit
  buffer's window into the litlen table macros' address (the decode loop's prefetch, which
  now passes the 256:1 short-literal read); the bring-up lane was not synthesized with them
  (its worst path before, +83.5 ps, ran from the same window into the decode loop). Before the
  pairs the server lane's worst path, from the forward window's position (``u_fwd.pos_o``)
  into the sequences walk's position, was not registered; it is since (the sequences walk's
  start and position, ``doc/units/zstd_decoder.rst``, "Hierarchical synthesis of the block
  decoder"). The bring-up lane with the three changes (``make synth
  SYNTH_TOP=amp_inf_lane_flat CONFIG=1``, this release's RTL: 408,917 cells, 34,123 flops,
  112 macros) fails 2 ns: worst setup slack -55.6 ps, total -97.0 ps, four paths, all from the
  bit buffer's position (``u_bitbuf.pos_q``) through the view and the LZ4 decoder's token
  check into its bytes-written and room registers (``u_lz4.pos_q``, ``u_lz4.room_q``): the
  run's length is chosen from the view and added to both in the same cycle. Registering the
  length and applying it a cycle later (every state that reads the two is at least a cycle
  after the one that sets them) is the mend; not done in this release. At about 430,000
  cells (server; 385,000 bring-up), most of them around the 128 KiB block RAM and 128 KiB
  literal RAM, the lane is far too large to lay out here.
* The read DMA meets 2 ns (``make synth SYNTH_TOP=amp_rdma_flat CONFIG=0``: 112,414 cells,
  15,239 flops, 16 macros, +719.3 ps; bring-up, on the RTL before the present ID rule, 32,716
  cells, +696.7 ps); the token buffer with its tail-block stage +386.1 ps
  (``amp_tok_buf_flat``, server: 60,386 cells, 9,044 flops, 16 ``fakeram7_256x256`` and 16
  ``fakeregfile_128x64``); the segment scheduler with the two-entry job table +283.1 ps
  (``amp_seg_sched_flat``, server: 63,554 cells, 8,369 flops, before the entry's split into
  three modules) and +368.5 ps in bring-up (``CONFIG=1``: 47,204 cells, 6,212 flops, after
  it), the worst path in both from an entry's final index through the dispatch-order check
  to ``job_req_ready_o``; the debug unit +868.1 ps server / +935.9 ps bring-up (``make synth
  SYNTH_TOP=amp_dbg_flat CONFIG=0`` / ``CONFIG=1``, this release's RTL: 104,354 / 33,883
  cells, 12,659 / 5,698 flops, 4 / 2 ``fakeregfile_128x64``).
* Units synthesized alone on earlier RTL of this tree (``make synth SYNTH_TOP=<wrapper>
  CONFIG=<0|1>``, server / bring-up): gather translator (``amp_gather_flat``) 20,073 cells,
  +873.9 ps / 12,571 cells, +844.8 ps; gather job table (``amp_gather_jobs_flat``) 19,692
  cells, +877.5 ps / 12,468 cells, +906.6 ps; register block (``amp_regs_flat``) 2,734
  cells, +1,273.0 ps / 2,765 cells, +1,310.2 ps; Huffman table builder 95,360 cells,
  +336.5 ps / 89,243 cells, +322.6 ps;
  bring-up match lane 41,085 cells, +632.2 ps; bring-up queue manager 56,694 cells, +270.1 ps
  (before the fault check at its dispatch pick, not synthesized since). The server match lane
  (its S3 loop: ``doc/units/match_selector.rst``, "Why the read data are not registered
  before the loop"), the encoder, the write DMA, the feeder and the copy engine were not
  synthesized alone on this release's RTL; the server queue manager neither.
* The server top was last synthesized as a whole on the RTL of an earlier release (``make
  synth SYNTH_TOP=amp_cde_top CONFIG=0`` with ``SYNTH_HIERARCHICAL=1``, about 2 hours 20
  minutes on 8 cores): 2,706,842 cells, 733,205 um2, 861 RAM macros, over the design aims of
  1,200,000 cells and 800 macros; -1,911.1 ps on the core reset synchronizer's unbuffered
  fanout into the register crossing's synchronizer (the reset now reaches every unit through
  its own ``amp_rst_pipe`` stage) and -772.3 ps on the inflate lane's bit-buffer pointer
  (that path now passes in the lane's own synthesis). It was not synthesized on this
  release's RTL: two runs of the same command, each on the tree at the start of a release's
  work, were still in ABC's per-module mapping when they were stopped, after 3 hours 20
  minutes (the machine shared with CI) and after 2 hours 15 minutes (its 119th module; stopped
  to leave the memory to CI, at 7.4 GB), so the server top's timing before placement is not
  known, and the aims are not shown met.
* The X-start check of ``make netlist`` on the bring-up netlist of this release (1,202,143
  cells, above) did not finish: Icarus was killed by the machine's out-of-memory killer at
  12 GB beside CI and two syntheses; the figure of the README is of the earlier netlist.
* The clock-gate wrapper maps to the ASAP7 ICG cell, which the platform marks don't-use for
  synthesis; no clock gate is instanced yet.
* The paths between the two clocks are bounded to one core period by ``set_max_delay
  -ignore_clock_latency`` in ``syn/constraint.sdc``, and the stages of each synchronizer to
  20% of it. The register block's layout above is the first ``make pnr`` run with both clocks.

Verification and build
----------------------

* Error answers fixed in this release with the error matrix's cases (written before the fixes,
  apart from the RTL): an MSI write error no longer faults its queue (the record is in memory;
  the lost interrupt is reported as ``IRQ_STATUS.JOB_ERR`` with its queue in
  ``IRQ_ERR_QUEUE``, which it shares with error records: there is no field of its own); a
  context save whose history, replay or tail write fails closes the record, so the next job of
  the stream is answered ``CTX_INVALID`` (when the header write itself fails, the header in
  memory stays as it was: a stale open header of an earlier stream at the same address would
  be taken by the next middle job); an encoder re-read error ends the job with consumed 0.
* Tests of this release not yet run: the ``make test-long`` sets added in it (the soak's
  four seeds of 2,000 jobs, the error and abort matrices' other cases, the every-byte stateful
  runs of the fixed and dynamic streams, the 512 KiB four-lane benchmark, random-data and
  overflow runs and the long small-jobs run, on the tree with the output hold). The
  outstanding-limit counter (``dv/tb/amp_axi_limits.py``) runs in the soak and the limit
  tests only.
* After a segment move's write error the mover still reads the rest of the failed move's
  staged bytes, and writes none of them, before it starts the next move in its queue
  (``test_top_seg_table_move_err[*-first]``): the other job-table entry's move waits 4,800
  cycles behind it in the server configuration (a 172,032-byte move failed about 10 KiB in)
  and 10,200 cycles in bring-up (a 262,144-byte move failed about 110 KiB in), and the failing
  job's record comes only after those reads. Both records are right (the failing job's per
  "First error", the other job's the model's); the specification does not say whether a failed
  move's reads are cancelled.
  Within one four-lane job (``test_top_seg_move_err4``, server, 20-cycle memory) the same
  holds for the job's own next move: after move 2's write error the mover reads the rest of
  move 2's staged bytes (about 6,400 cycles), then runs move 3, which segment 3's end had put
  in the mover before move 2's result, in full (900 to 946 bursts, 230 to 242 KB written past
  ``produced``); the record comes 13,700 to 14,500 cycles after the failed burst, and 7,100 to
  7,600 cycles after a failed move 3. The records are right; the specification allows bursts
  issued after the failed one to be written past ``produced``.
* Which job of a context record made a given record write is not decided by the host-memory
  guard (the stateful tests check the record's contents).
* The error and abort tests still compare a failed or aborted compress job's checksum, which
  the completion record leaves unspecified (``doc/descriptors.rst``), where the design gives
  one of the source that the job read (``dv/tb/amp_partial.py``): the source's after a write
  error (also in the four cases of ``test_top_seg_wr_err`` whose later segments had read all
  their source, and in the move-error tests), some prefix's after a read error or an abort of
  a one-segment job. A design that gave another value there would fail them.
* Found by the four-lane stop tests on the tree before the output hold and not checked again
  after it: a stopped multi-segment job (abort, read error) reported ``produced`` 0 although
  segment 0 had written a valid partial stream in place (the scheduler page's result rule
  counts the final segments' bytes; the test accepts both); lane 3's reads lagged the others'
  (33 KB of its 57 KB when the other three had requested all of theirs).
* The many-small-jobs aggregate (64 KiB and 4 KiB jobs over 16 queues, lanes = 1, all four
  lanes busy) misses its design aim of 28 B/cycle: 16.86 B/cycle on 96 jobs (``make
  test-long``, ``test_top_seg4_small_jobs[long]``) and 14.19 on 40 (``make test``), measured
  before the output hold; four jobs ran at once for 29% of the cycles.
* The debug unit's tests (``test_top_dbg.py``): a counter wrap is reached only through the
  preload (a PERF_CNT write), not by counting; the job trace ring is not tested with a full
  record FIFO (DROPS), with a write error on the ring, or with two jobs completing in one
  cycle; the on-chip trace is not tested with halt and step entries or with
  TRACE_STATUS.DROPS above 0, and a matching event lost to a full holding register (which
  still fires the trigger, ``doc/units/debug_perf.rst``) is not tested: no stimulus was found
  that fills a holding register on demand (an inflate job whose every source beat answered
  SLVERR, with doorbells at twelve offsets around its first error beat, gave 16 to 24 entries
  and no drop in bring-up). WIN_HASH is checked at a job boundary only
  (``test_top_dbg_win_hash``): at a block boundary the point where the search stops depends
  on timing. STALL counts are
  checked only against CYCLES of the same run, DESC_CACHE_FULL likewise. The model
  (``ampmodel.perf``) counts BLOCKS_STORED, FIXED and DYNAMIC as the blocks a lane emits (the
  register map's words), the unit as the table builder's answers (above, "Blocks by coding"):
  they also differ for stored blocks split at 65,535 bytes and for the empty stored block that
  closes a segment. The counter tests use one dynamic segment, where both agree, so the
  difference is not tested.
* CI time (CI aims at 30 minutes on 8 cores and must finish well inside 120 minutes on 2:
  the 8-core aim is missed, and the 2-core run is not shown to fit; best figures here). This
  release's ``.ci/run`` on a fresh clone with an empty HOME, on the 8-core machine beside two
  syntheses (the bring-up top and the server inflate lane), passed in 47 minutes 33 seconds,
  243 CPU minutes in all (231 user, 12 system): lint, elab and formal passed; ``make test``
  took 28 minutes 13 seconds (1,390 tests: 1,385 passed, 5 expected failures) and 157 CPU
  minutes by the tests' own sums (9,405 CPU seconds); ``make coverage`` passed; ``make
  mutants`` took 686 s (27 killed, 1 equivalent, 2 waived). The release before took 78
  minutes 42 seconds and 259 CPU minutes of ``make test`` for 1,221 tests, on a machine more
  loaded; this release's cut changes no test, input, check or expected result: the
  simulations' Python bytecode is kept under the build folder (``PYCACHE`` in
  ``dv/tests/top/amp_sim.py``, about 1 CPU second a simulation where
  ``PYTHONDONTWRITEBYTECODE`` is set) and Verilator's runtime library is compiled at -O3
  instead of -Os (``MAKE_ARGS``: the model's call into its assertion control, once per
  assertion evaluated, took about 6% of a server simulation's CPU at -Os); on the same 28
  top-level tests, one pytest run each with ``-n 3`` beside other work, 991 CPU seconds
  before and 782 after, every cycle figure the same. On 2 cores the 243 CPU minutes of the
  whole run come to at least 122 minutes of wall time, at the limit and not well inside it;
  no 2-core run was made. A profile of a server four-lane test puts 75% of a simulation's CPU
  in the Verilator model and its runtime and 20% in Python (cocotb's scheduler and
  cocotbext-axi's channel coroutines); still to cut: the Python channel models of host memory,
  the fixed cost of each simulation (about 2.5 to 4.5 CPU seconds for a nop test), the
  behind-delays and staging-overflow cases, the four-lane tests and the error matrix.
* The token buffer's histograms have no unit test of their own: a wrong count changes the
  dynamic codes, which the top-level dynamic and auto tests compare byte for byte with the
  reference model, so they are covered there, not in isolation.
* The token buffer's block hold and histogram window (``doc/units/token_buffer.rst``) are
  exercised only through the debug unit at the top level (``test_top_dbg_halt_block[compress]``
  and ``test_top_dbg_halt_block_window``); there is no unit test of them. Their bound checks
  (``amp_tok_buf_chk``: held only while hold, a block starts from a held stop only after a
  step, one window read outstanding, each answered once) run in every top-level test.
* The top-level Verilator build exhausts memory in the bring-up configuration when every
  variable of ``amp_cde_top`` is public to VPI; the build exposes only the top ports
  (``dv/tests/top/amp_top_public.vlt``).
* The compression path's segment command, token, block and row handshakes carry no bound
  checkers yet; the AXI4, AXI4-Lite, common-cell, token-buffer read-out, table-builder and
  encoder (code-table results, table sets, re-read, write data) checkers are bound.
* The segment scheduler's job layer (``amp_seg_job`` with ``amp_seg_job_prep`` and
  ``amp_seg_job_place``, ``amp_seg_split``, ``amp_seg_mover``, ``amp_cksum_comb``) is
  synthesized inside ``amp_seg_sched_flat`` (above: +283.1 ps server before the entry's
  split, +368.5 ps bring-up after it); no path of it fails, the CRC-32 combine step (a
  32:1 choice of a constant, a carry-less 32x32 product and its reduction in one cycle) and the
  mover's command adds included; the worst path in both is an entry's ``fin_idx`` to
  ``job_req_ready_o``.
* The job layer's checkers (destination bounds of every segment and move, a move's kept
  bytes against its length, index order, result and combine handshakes) do not check that a
  move's write starts only after the read data of the moves before it returned (the overlap
  rule of several moves in flight); that rule rests on the read DMA's in-order return per
  requester, and ``test_top_segments`` checks its outcome byte for byte.
* ``make coverage`` (in ``.ci/run``, ``doc/coverage.rst``) counts Verilator's line and branch
  points of ``rtl/`` over every run of ``make test`` (its builds carry coverage), the checkers'
  cover properties and the match lane's cover points. Verilator 5.052 does not count an ``if``
  arm or ``case`` item of a function that ends in ``return`` (seen on a small example: points of
  ``amp_tok_hist``'s ``litlen_sym`` and ``dist_sym`` and ``amp_inf_restore``'s ``resume_next``
  stay unhit although the code runs; they are not excluded), and its line coverage skips
  ``assign`` statements, so structural files (``amp_encoder``, ``amp_regs``) have no points and
  their assign logic is not measured. The flat wrappers made for unit synthesis are built by no
  test and not counted. Cover points are a union over the configurations (``WrLimit_C``, 32
  writes outstanding, is reached in bring-up only). Points left unhit
  (``build/coverage/unhit.txt``) include 13 ``default`` arms, the encoder's re-read SLVERR and
  DECERR, the feeder's DECERR, the register router's time-out, a queue abort during a cache
  allocation and the trace ring's drop-counter saturation; no directed test was written for
  them. Coverage builds cost about 21% (server) and 34% (bring-up) more build time and 15% to
  50% more simulation time. The lanes = 4, prime 32 KiB output-size target is measured by
  ``make ratio`` only, so ``make test`` does not catch its regression.
* Block halt of a compression lane (``doc/units/debug_perf.rst``): the lane reads held once its
  token buffer stands at the boundary and its encoder stands between blocks, so the encoder has
  issued every group of the block before; those last groups can still be in its code and packing
  pipeline (8 + log2(W) cycles while the write port takes beats), and the packer keeps the bits
  short of a whole beat until the next block's bits arrive, so the last bytes of the block may
  reach memory after HALTED reads 1 or after the next step. After a job's last block HALTED
  returns once the encoder is idle; the completion record, written by the queue manager after
  that, can land a few cycles after HALTED reads 1. No block-halt test runs a stored segment
  (whose first-row wait the rule covers).
* ``make formal`` (in ``.ci/run``) proves the round-robin arbiter (64, 5, 4 and 1 inputs),
  the credit counter at every instanced size, the flop FIFO (depths 1, 3, 4) and the read
  DMA's ID rule, each with a cover task and a time-out that fails. The ID rule is proved in
  the bring-up configuration only: in the server configuration (12 requesters, 64 IDs) the
  induction step was not decided in 4 to 10 minutes with bitwuzla, yices, boolector or ``abc
  pdr``, nor in 900 seconds by bitwuzla with the present rule (no IDs held back, short
  requesters first), so there it is checked in simulation by ``amp_rdma_id_chk`` in every
  test. The ID guarantee is bounded in grants, not cycles: a requester short of its minimum
  that finds every ID held waits for releases (``MinNoFree_C`` reaches it), and none comes
  while two stalled requesters hold every ID; the bound in cycles is argued on the unit page,
  not proved. The proof's lemmas name internals of ``amp_rdma_rob``.
* Mutants (``make mutants``, ``doc/mutants.rst``, ``dv/mutants/mutants.tsv``): M08's drawn line,
  the segment scheduler's readiness for a compress-path job whose opcode is not compress, went
  with that unreachable path (only compress jobs reach the compression path; its checker
  asserts it); the row follows it into the intake's readiness for a multi-segment job. Of the
  30 deliberate one-line faults, 27 are killed, one (M29) is proved equivalent by eqy and two
  are waived: M15 (``amp_gather_walk``, ``list_used_q`` stuck at 1: the extra generation change
  at a load drops nothing, because a job that issued no list read has none in flight; no port
  shows the difference and eqy cannot assume the read DMA's ordering that makes it so) and M28
  (``amp_enc_rrd``, the address of the next stored piece: used only for a block stored under
  auto with more than 65,535 bytes, which no configuration reaches, since such a block has at
  most 16,384 tokens whose fixed coding costs at most 507,914 bits, under the stored coding's
  524,288). A drawn line that later edits moved is found by its exact old text. The base
  copy's builds fill a compiler cache (ccache) that the mutants' copies share: the run took
  327 seconds with four at a time in the ``.ci/run`` of this release (447 beside other
  builds; 31 minutes without the cache, an earlier run); on 2 cores it runs one at a time,
  estimated, not measured, at 15 to 30 minutes.
* The top-level soak (``test_top_soak``, three seeds in ``make test``, three longer under
  ``make test-long``) mixes compress of every coding, level, lane count, prime and format,
  zlib-stream inflate of every level and strategy in three framings, and nops, over every
  queue with random classes and weights, random latency, out-of-order reads and back-pressure,
  with every destination poisoned; it has no stateful chains, gather jobs or aborts, and
  ``test_top_soak_long`` was run for one seed (s511) of its three.
* The multi-segment hang that review found (a lane's command taken from the pending job's
  descriptor) was not reproduced by the 22 jobs-behind cases or the multi-segment soak jobs
  on the tree before its fix; the fix is asserted by ``amp_seg_sched_chk``, and those cases
  pass, but they are no proof that the hang was ever reached.
* ``test_top_jobpath_aw_hold_full`` arranges the writes outstanding at their limit under a
  memory that holds AWREADY until WVALID, but does not observe the limit directly.
* The read DMA's rate against the host memory (200-cycle reads, out of order across IDs) is
  measured by ``test_rdma_rate`` with the DMA's unit harness, not at the top level. In the
  bring-up configuration one requester alone reads at 2.38 B/cycle (64 KiB, ``make test``,
  ``test_rdma_rate[1]``): its cap of 4 of the eight IDs, four bursts of 128 bytes per round
  trip of about 210 cycles. The server figure is 31.26 B/cycle of 32.
* The host memory's out-of-order return happens only while more read bursts are due than the
  R channel sends; with few bursts in flight (bring-up, one requester) they return in order.
* The multi-segment tests (``test_top_segments*``) are not trimmed; with the top-level builds
  made in the background and work stealing they no longer pile up on one worker, and the 1 MiB
  one-lane job takes about a minute.
* Staging slots (``dv/model/ampmodel/segment.py``): slot ``i`` starts at
  ``dst + floor(cap * start_i / N)`` with the offset rounded down to 32 bytes. Whether the
  rounding is of the offset or of the address is not yet written in the segment scheduler's
  page; the overflow tests use 32-byte aligned buffers, where both readings agree. After a
  staging overflow only the status and error code are specified; the model cuts its output
  at the capacity as for one segment, and the tests check the status only.
* The abort and read-error tests of multi-segment jobs show that the other lanes stop by the
  share of the source the job read (under 60%, bring-up 80%), not by a cycle bound. The bounds
  are the tests' own: the segment scheduler's page gives none (a read error stops the job's
  other lanes in the cycle after the failing feeder's error; an abort, as the queue manager
  passes it on).
* The checksum-combine unit bench runs one configuration (the unit has no parameter) and
  checks the unit page's fixed cycle counts (33-cycle latency, 34-cycle issue) rather than
  measuring them as a figure.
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
* Before the inflate read cap, saving a context with 32 KiB of history took 6,419 cycles with
  200-cycle memory (``test_top_inflate_state_figure[fixed]``), about twice the design bound of
  the inflate-lane page (about 2,200 cycles plus four write latencies); restoring it took 2,646
  cycles (bound about 2,400 plus the decode of the job's source). Not analysed.
* The save and restore figures are measured from the host side: restore from the middle job's
  first read of its record to its first write of the record (this includes decoding the job's
  4 source bytes and its destination write), save from that write to the last record write's
  response.

Structure found in review
-------------------------

* The queue manager, the DMAs, the feeder, the match lane, the token buffer, the inflate lane
  and the copy engine take interface ports and have flat-port wrappers (``*_flat.sv``) for
  unit synthesis; the wrappers of the feeder, inflate lane and copy engine are new and have
  not been synthesized (their pages' synthesis figures are of the former flat-port units).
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
* The write-requester and job-interface checkers (``amp_wr_if_chk``, ``amp_job_if_chk``) check
  safety rules only: neither asserts that every write command or dispatched job is reported in
  the end (a missing report shows as a later report that does not match its command, or as a
  test that stalls); two write done reports of equal bytes are not told apart, so their order
  rests on the tests' record and memory checks; and no bound checker asserts that the write DMA
  sets no strobe at or past a command's capacity.
* The encoder's source re-read of a block stored under ``huff = auto`` is not cancelled by a
  job abort: it runs to its end (the segment still ends at the token buffer's last row).
* The encoder uses only the choice of each builder result, not its cost: no check compares the
  bits written for a block with the builder's cost.
* A server match lane has 128 ``fakeregfile_128x64`` macros (96 for the hash table: 16 rows of
  256 x 192 bits; 32 for the history), bring-up 16 (8 and 8), counted on the elaborated lane
  (Yosys ``read_slang`` with ``AMP_ASAP7_MACROS`` and the macros as black boxes, then
  ``hierarchy`` and ``stat`` on ``amp_match_lane_flat``), not from a synthesis report; with its
  token buffer (32 macros) a server lane has 160, over the aim of about 100 ("Targets").
  Register bits counted the same way (after ``proc``, ``stat -width``): 13,080 a server lane,
  31,173 before. The bring-up lane was synthesized on this release's RTL ("Timing and layout");
  the server lane was not, and the server figures of its unit pages are older. Its output FIFO
  (17 beats of 225 bits, 3,825 bits) is below the macro threshold and maps to flops in each of
  the four server lanes.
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
* The hash table sweeps itself (writes every row empty) for 256 cycles (128 in bring-up) after
  reset and after every 127 segments, with ``seg.ready`` low.
* At level default (four-byte hash) no position gets a match of length 3
  (``doc/compressed_output.rst``, "Hash table"): a three-byte repeat is coded as literals, and in
  the bring-up configuration (``W = 4``) every match at level default is a full-window match, so
  the lazy step is never taken there. Lengths 3 are found at level fast only.
* The level-fast figures of the rules test's three-byte repeats are loose: about half of the
  planted repeats are found (the others are dropped by bank conflicts), and the test asks for a
  quarter.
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
* The selector's S3 loop (above, "Timing and layout") could be shortened by a distance
  decode registered one-hot; not built.
* Huffman table builder (``doc/units/huffman_builder.rst``):

  * Its issue interval misses the design aim of a table every 250 cycles for a full block
    with all lanes back to back, after two attempts: 345.6 cycles (server) and 346.1
    (bring-up) for four full token blocks a lane that use all 316 bins, 222.8 for 128-bin
    blocks (``make test``, ``hb_test_latency``; 484.1 and 481.4 after the first attempt).
    The second attempt put the merged leaves two to a word into a RAM FIFO and fed the tree
    one or two leaves a transfer; the read-out, the merge, the tree (314 nodes a request), the
    lengths walk and the code scan still take one symbol or node a cycle each, and the merge
    and the tree now set the interval together (about 344 cycles each, read with a probe that
    is not in the repository). 250 needs two symbols a cycle, or two copies taking turns, in
    all five stages; not built. The full-block extension of ``hb_test_latency`` was written
    together with the first attempt's RTL, not apart from it.
  * Its area misses the design aim of 60,000 cells, after two attempts: 95,360 cells, 13,911
    flops, 31 ``fakeregfile_128x64`` macros in the server configuration, +336.5 ps before
    placement (``make synth SYNTH_TOP=amp_huff_builder_flat CONFIG=0``; bring-up 89,243
    cells, 13,003 flops, 38 macros, +322.6 ps), from 194,928 cells before the first attempt
    and 101,239 after it. It is still past the 40,000 cells beyond which a unit is laid out
    alone. What remains is flop arrays each under the 4,096-bit macro threshold: the length
    buffer (2,560 flops), the request records between S1 and S3 (1,356), the lanes' beat
    FIFOs (1,240), the first codes (870), the code-length code builder (1,871).
  * Its latency rose with the merge and the shared header packer ahead of the lanes' beats:
    969 cycles for a 128-bin block (847 before the first attempt), 1,654 worst (1,553). The
    worst case does not fit the 4 KiB dynamic compress budget: the target is missed on data
    that uses most bins (``test_top_compress_latency_4k_bins``, Targets).
  * The tree's window of queue-B weights and the run merger are new and tested through the
    builder bench and the top-level dynamic tests only; a bug of that kind was caught only by
    ``hb_test_hold``. With seed 202 instead of its fixed seed, ``hb_test_hold`` fails on this
    and on the earlier builder alike (lane 1 gets no result during lane 0's hold: the in-order
    stages queue lane 1's requests behind lane 0's third); the fixed seed passes.
  * Results of one lane pass another lane's held result port only while each lane has at most
    two results in the builder (its two result slots); a lane's token buffer, with two halves,
    cannot close a third block before its encoder takes the first, so the limit is not
    reached at the top. In the unit test, which sends a lane's requests without that limit,
    the other lanes get two results each during a long hold of lane 0 (``hb_test_hold``).
* Paths from a valid or payload into a ready, read in a review of the write DMA, queue
  manager, read DMA, encoder and common cells and not synthesized on this RTL (so whether they
  fail 2 ns at the top is not known): the encoder's ``row_ready_o`` and ``blk_ready_o`` /
  ``info_ready_o`` are formed from the token buffer's row valid and count and from the block
  and info valids (``amp_enc_seq``), so the info FIFO's write ready and the table builder's
  ``htab.ready`` follow the encoder's block valid (a register slice on the row channel, one
  cycle, is the smallest change); the write DMA's AW grant waits on the W engine's ready,
  which comes from the staging read start (``amp_wdma``; a registered level instead costs a
  bubble when AW runs two bursts ahead); the write DMA packer's input ready includes the
  response side's done, through a 28-bit compare (``amp_wdma_pack``; the result FIFO cannot
  fill under the four-command cap); the queue manager's dispatch pick (fault mux, the 16 x 16
  age matrix, one-hot to index, then the descriptor RAM's address) is one cycle
  (``amp_qm_cache``, ``amp_qm_dispatch``).
* Coding-standard points of that review, not mended: widths written as numbers where named
  widths exist (the queue manager's fetch, ring, registers, completion and MSI ports,
  ``amp_qm_cache``'s ``InfoW``, the descriptor check's ``opcode > 8'd2``-style limits,
  ``amp_wdma_resp``'s ``DoneW``, the encoder's sequencer and table unit); no parameter checks
  in ``amp_qm_sched``, ``amp_qm_dispatch``, ``amp_qm_cache``, ``amp_qm_msi``, ``amp_qm_cmpl``
  and ``amp_enc_code``; packed records built and sliced by hand rather than as typedef
  structs (``amp_wdma_pack``, ``amp_wdma``, ``amp_rdma``, ``amp_enc_tab``); names left from
  an earlier structure in ``amp_rdma_order`` (``bf_*``) and a count named ``ready_q`` in
  ``amp_wdma_stage``; ``amp_enc_seq`` (637 lines) and ``amp_qm_fetch`` (632) at the size at
  which a module is split.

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
  only: the bring-up cap (2 chunks of 512 bytes, 8 bursts) equals that configuration's 8 reads
  outstanding on the whole port, so the bus cannot show a lane passing it (a first run on the
  uncapped lane passed there, which is why it was taken out).
* The fill-bound test computes the page's per-header bound in the test (``inf_fill_bound``)
  from the header's fields, so the bound and the lane share the page as their only source; on
  the lane without the zero-length skip the bound without the skip was exact on some headers
  and never below the measurement (0 to 53 cycles above).
* The window tests pick the lane that ran a one-lane job by its contents (which lane takes a
  job is not specified); WIN_HIST is checked only at block boundaries reached under
  HALT_BLOCK, where the token buffer's page says its counts are exact. WIN_HASH is not tested.
* ``test_top_dbg_halt_block``: after the step of the job's last block the lanes go idle and
  read held, so HALTED returns once the record is written (``doc/units/debug_perf.rst``); the
  test ends its step loop there and fails only for a record written before that step. It
  cannot tell a record written while the last block was still held from one written after
  it ran (it polls every 50 cycles).
* Gather: a decompress whose list is shorter than ``src_len`` but whose stream ends before the
  missing bytes is not tested (whether the lane reads the missing part is timing-dependent),
  nor DECERR on a list, an abort during a gather job, or the rate with short elements.

* Trace ring in bring-up: the write DMA holds 4 bursts awaiting B over all its requesters, so
  when ring writes answer slowly (3,000 cycles) the ring's 4 writes in flight hold the
  completion records back as well (their end stamps about 3,000 cycles after the ring
  records'), against "completions never wait for the ring" (``doc/units/debug_perf.rst``);
  the record FIFO then never fills there, and ``test_top_dbg_ring_drops`` runs in the server
  configuration only.
* Inflate job end, read drain (found by reading the RTL, not seen in a run): the lane
  controller's drain state ends on the source's end and the read DMA's idle flag, which is
  registered, without checking for a read request still pending to the DMA, so a far read the
  DMA takes in that cycle could outlive its job. ``test_top_inf_far_drain[*]`` aims at it
  (``doc/testplan.rst``) and does not see it: in its six cases and in twelve longer runs of
  its simulation (20 rounds, two seeds, each profile and configuration, not a make target;
  1,794 jobs, 254 of them far-match jobs ended with far reads in flight, up to 14) every
  output, record and offset is right, and every read of a job's buffers ends (RLAST) at least
  20 cycles before the queue manager takes its completion and, in bring-up, at least 22 cycles
  before the next job's dispatch (a stamp taken as the latest cycle it can name). The test
  cannot aim at the one cycle from the port. By the RTL, a far read is raised to the DMA only
  while the job runs; one raised and not taken means the DMA's one-entry request FIFO is full
  (its ready comes from that FIFO being empty; the cancel waits for a pending request), so its
  idle flag is low; and the controller passes at least two states after the job's end before
  the drain. If that holds, the window does not open; it is not proved.
* Write checksums after a destination write error: the Zstandard unit's burst entries
  (``amp_zstd_wr_ck``, ``MaxWrOut + 8`` in its FIFO) and the copy engine's snapshots
  (``amp_copy_cksum``) are dropped only at a full FIFO, which the units' headers argue can
  happen only once write responses have stopped; the bound is counted by hand from the write
  DMA's and copy engine's registers, not proved, and no top-level test fills either FIFO, so
  the checkers' premise (``amp_zstd_wr_ck_chk``, ``amp_copy_snap_chk``: nothing leaves after a
  drop) is not exercised at the top level. The ``late`` and ``last`` cases of
  ``test_top_zstd_frames_wr_stress`` (frames of 1 to 40 bytes with the configuration's limit
  of writes awaiting B) hold ``amp_zstd_wr_ck``'s FIFO at ``MaxWrOut`` entries or more (cover
  ``FifoAtMaxWrOut_C``: 4,110 and 6,675 cycles in the server configuration, about 53,600 and
  56,100 in bring-up); how much deeper it went is not measured. The Zstandard unit's drop is
  reached only in its unit harness (``test_unit_zstd_wr_ck``: drops after the responses stop,
  and a planted fault that fires ``AckedStableAfterDrop_A``); the copy engine's is not reached
  by any test. The Zstandard unit's FIFO is flops (2,560 a server lane) for a path taken only
  after a write error; a RAM FIFO behind its head register would hold it in far fewer cells
  (not built).
* ``MoveBytesFail_A`` (``amp_seg_job_chk``) checks only that a failed move's kept bytes are
  fewer than its length, not that they end on a write burst's block boundary (or are 0): a
  fault that left the destination's offset out of the write DMA's count of the bytes before a
  failed burst fired no assertion, and only the move tests' ``produced`` check caught it.
