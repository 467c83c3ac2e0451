Amphora-CDE architecture
========================

Amphora-CDE is a Deflate compression and decompression offload engine. Software posts 64-byte
descriptors into ring queues in host memory and rings a doorbell register; the block reads the
descriptor and the source through its AXI4 manager port, compresses or inflates, writes the
result and a completion record to host memory, and signals completion with a message-signaled
write. Raw Deflate, zlib and gzip framing are handled in both directions, as the DEFLATE
Compressed Data Format Specification, the ZLIB Compressed Data Format Specification and the
GZIP File Format Specification define them (cited below as the Deflate, zlib and gzip
specifications).

Block diagram
-------------

.. code-block:: text

                 AXI4-Lite (200 MHz)                                      irq_o
                        |                                                   ^
              +---------v----------+  amp_csr_if (core domain)              |
              | register block     |-----------------+----------------+-----+
              | AXI4-Lite sub, CDC |                 |                |
              +--------------------+                 |                |
                                                     v                v
   doorbells  +-------------------------------------------+   +---------------+
  ----------->| queue manager: 64 rings, 2 classes x WRR, |   | debug / perf  |
              | 16-entry descriptor cache, in-order       |   | counters,     |
              | completion per queue, records, MSI        |   | trace, halt   |
              +----+--------------------------+-----------+   +---------------+
         amp_job_if|                          |amp_job_if
                   v                          v
   +-------------------------------+   +--------------------------------+
   | compression path              |   | inflate path                   |
   | segment scheduler + feeders   |   | dispatcher                     |
   | CRC-32 / Adler-32 (32 B/cy)   |   | 2 x inflate lane (1 sym/cy)    |
   | 4 x match-search lane (8 B)   |   |     two-level decode tables    |
   | 4 x match selector            |   | 2 x copy engine (16 B/cy,      |
   | 4 x token buffer + histogram  |   |     32 KiB history)            |
   | Huffman table builder (shared)|   |                                |
   | 4 x encoder and bit packer    |   |                                |
   +------+----------------+-------+   +-------+------------------+-----+
          | amp_rd_if      | amp_wr_if         | amp_rd_if        | amp_wr_if
          v                v                   v                  v
   +-------------------------------+   +--------------------------------+
   | read DMA: bursts, 4 KiB split,|   | write DMA: packing, WSTRB,     |
   | ID reorder buffer, credits    |   | capacity, B tracking           |
   +---------------+---------------+   +---------------+----------------+
                   |  AR / R                           |  AW / W / B
                   +----------------+------------------+
                                    v
                     AXI4 manager, 256-bit, 48-bit address, 6-bit IDs

Units
-----

=========================== ====================================================================
Unit                        Function (page in ``doc/units/``)
=========================== ====================================================================
Register block              AXI4-Lite subordinate in the 200 MHz domain, request/acknowledge
                            crossing to the core domain, address routing to the units, global
                            registers, cycle counter, wired interrupt (``registers.rst``)
Queue manager               64 rings, doorbells, descriptor fetch and cache, validation,
                            two-class weighted round-robin scheduling, dispatch, nop fences,
                            per-queue completion order, completion records and MSI
                            (``queue_manager.rst``)
Read DMA                    byte ranges to INCR bursts, 4 KiB splits, up to 64 bursts in
                            flight, ID-keyed reorder buffer, per-requester credits, realignment
                            (``read_dma.rst``)
Source gather               one translator per source requester: gather-list reads, element
                            walk, re-packing to the beats of a contiguous source (``gather.rst``)
Write DMA                   byte streams to unaligned destinations with WSTRB, capacity
                            enforcement, up to 32 bursts awaiting responses (``write_dma.rst``)
Segment scheduler, feeder   segment split and priming, source reads, width conversion to the
                            lanes, CRC-32 and Adler-32 at 32 B a cycle (``segment_scheduler.rst``,
                            ``checksum.rst``)
Match-search lane (x4)      8 B a cycle: eight hashes, 16-bank hash table with a two-deep chain,
                            candidate compare, bank-conflict drops (``match_search_lane.rst``)
Match selector (x4)         overlap resolution, lazy evaluation, match extension to 258 bytes
                            (``match_selector.rst``)
Token buffer (x4)           ping-pong 16K-token buffers, histograms at 8 tokens a cycle
                            (``token_buffer.rst``)
Huffman table builder       sort, length-limited canonical codes, code-length RLE, exact block
                            cost and block-type choice; shared by the lanes through an arbiter
Encoder, bit packer (x4)    code look-up and packing of 8 tokens a cycle, block headers, zlib
                            and gzip headers and trailers (``encoder.rst``)
Inflate lane (x2)           headers, two-level decode tables, one symbol a cycle, stored blocks,
                            error detection with bit offsets (``inflate_lane.rst``)
Zstandard decoder (x2)      in each inflate lane: frame walk, skippable frames, raw and RLE
                            blocks, content size, XXH64 content checksum at 16 B a cycle;
                            compressed blocks not built yet (``zstd_decoder.rst``)
LZ4 block decoder (x2)      in each inflate lane: one LZ4 block a job, sequences from the bit
                            buffer, literals at 16 B a cycle, length bytes up to 16 a cycle,
                            matches on the copy engine, matches past 32 KiB read back from the
                            destination (``lz4_decoder.rst``)
Copy engine (x2)            32 KiB history, 16 B a cycle copies with replication and bypass,
                            context save and restore (``copy_engine.rst``)
Debug and performance       48 counters over events of every unit, job trace ring, 4 KiB event
                            trace with triggers, halt and step at job boundaries; the debug
                            window's read ports are not built (``debug_perf.rst``)
Common cells                FIFOs, slices, arbiters, credits, synchronizers, RAM and clock-gate
                            wrappers (``common_cells.rst``)
=========================== ====================================================================

The interfaces between units are SystemVerilog interfaces with modports in ``rtl/if/``:
``amp_rd_if`` (read-DMA requester), ``amp_wr_if`` (write-DMA requester), ``amp_strm_if`` (byte
stream), ``amp_tok_if`` (token stream), ``amp_tok_row_if`` (token rows and block records,
token buffer to encoder), ``amp_seg_if`` (segment command), ``amp_job_if`` (job
dispatch with a readiness per job class, completion and abort), ``amp_csr_if`` (register
bus), ``amp_axi_rd_if`` and ``amp_axi_wr_if`` (AXI4 channels). The top level,
``amp_cde_top``, has flat ports named after the AMBA specifications (``m_axi_*``,
``s_axil_*``).

Data flow of a compress job
---------------------------

1. Software writes the descriptor into the ring and the new tail into ``QTAIL[q]``. The
   register block carries the write into the core domain; the queue manager stamps the cycle.
2. The scheduler picks the queue (priority class first, weighted round robin inside the class);
   the queue manager fetches the descriptor through read-DMA requester 0 into the descriptor
   cache, checks it and hands it to the compression path.
3. The segment scheduler cuts the job into segments (``compressed_output.rst``) and gives each
   to a lane; a job that fits one segment goes whole to a free lane, so small jobs of several
   queues run in parallel.
4. Each lane's feeder reads its priming bytes and its segment through its read-DMA requester
   and feeds the match-search lane 8 bytes a cycle; the checksum unit sees the segment bytes.
5. The match-search lane hashes, looks up and inserts eight positions a cycle; the selector
   turns the candidates into tokens; the token buffer collects a block and its histograms.
6. For dynamic coding the table builder makes the block's codes and its exact cost and picks
   the cheapest coding under ``huff = auto``; the encoder writes the block, the segment's
   closing empty stored block and, for the first and last segments, the header and trailer.
7. The write DMA writes the bytes; after the last write response the queue manager writes the
   completion record (in per-queue order) and then the MSI.

Segments of a multi-lane job must land contiguously, in segment order, and a segment's size is
known only when it ends. Segment 0 writes at ``dst_addr``. A later segment that starts while
its predecessors run writes into a staging slot inside the destination buffer itself (its
share of ``dst_cap``, proportional to its source bytes); once it and every segment before it
have ended, the scheduler's mover copies it down behind its predecessor with its own read and
write requesters, several moves in flight. A segment whose predecessors are final when it starts writes in place. Nothing is
written outside ``[dst_addr, dst_addr + dst_cap)`` and no on-chip staging RAM is needed; the
cost is the moves' bandwidth at the end of the job (``doc/units/segment_scheduler.rst``,
"Output placement").

Data flow of a decompress job
-----------------------------

1. As above up to dispatch; the inflate path gives the job to a free inflate lane.
2. The lane reads the source through its read-DMA requester, parses the zlib or gzip header,
   then each block header; stored blocks pass through, Huffman blocks are decoded one
   literal/length symbol (with its distance) a cycle through the two-level tables.
3. The copy engine turns literals and (length, distance) pairs into bytes, up to 16 a cycle,
   from its 32 KiB history, and streams them to the write DMA; the output checksum is computed
   on the way.
4. At the end the trailer is checked; the result (counts, checksum, error code and bit offset)
   goes back to the queue manager, which writes the completion after the last write response.

Clocks and resets
-----------------

=============== ========= ==================================================================
Clock           Frequency Domain
=============== ========= ==================================================================
``clk_i``       500 MHz   everything but the AXI4-Lite subordinate; the AXI4 manager port
``reg_clk_i``   200 MHz   AXI4-Lite subordinate; asynchronous to ``clk_i``
=============== ========= ==================================================================

Each domain has its own active-low reset input, synchronized by ``amp_rst_sync`` (asynchronous
assertion, synchronous release); all logic then resets synchronously. The only crossing is the
register access: the AXI4-Lite subordinate holds the request (write, address, data, strobes)
stable in a source register while a four-phase request/acknowledge handshake
(``amp_sync_handshake``) carries it to the core domain and the response back. The wired
interrupt is generated in the core domain.

Configurations
--------------

============================== ================ ================
Parameter                      server           bring-up
============================== ================ ================
Match-search lanes x bytes     4 x 8            2 x 4
Inflate lanes                  2                1
Queues                         64               4
AXI data width                 256              128
Hash table per lane            4096 entries,    512 entries,
                               16 banks         4 banks
Compression window             32 KiB           4 KiB
Inflate history per lane       32 KiB           32 KiB
Token buffer half              16K tokens       4K tokens
Reads / writes outstanding     64 / 32          8 / 4
Counters                       48               8
On-chip trace                  4 KiB (512 x 64) 256 entries
============================== ================ ================

``amp_cde_top`` takes one integer parameter, ``Config`` (0 server, 1 bring-up); every size
above is a function of it in ``rtl/pkg/amp_cfg_pkg.sv``.

Cycle budgets
-------------

These are the design's estimates, stage by stage, of how each of the specification's targets
is met. They are not measurements; measured figures are in the README with the make target
that measured them.

**Compression, 512 KiB mix, four lanes, level fast, dynamic, prime 8 KiB, 200-cycle reads:
target at least 27 bytes a cycle, i.e. at most 19,418 cycles from doorbell to completion.**

============================================== ======== =====================================
Stage                                          Cycles   Basis
============================================== ======== =====================================
Doorbell to descriptor in the cache            ~220     one 64-byte read, 200-cycle latency
Dispatch, segment split, first source data     ~215     200-cycle latency, bursts pipelined
Search: (512 KiB + 3 x 8 KiB) / 32 B a cycle   16,768   balanced segments: every lane does
                                                        16,768 cycles of 8-byte windows; the
                                                        read channel carries 32 B a cycle
Last blocks: 4 table builds                    ~1,640   builder latency 967, then a new table
                                                        every 223 (128-bin blocks, measured
                                                        by the builder's unit test); blocks
                                                        with every bin used: latency 1,632,
                                                        a table every ~484 (~3,080)
Last block encode (8 tokens a cycle)           ~600     about 4K tokens in a last block
Moves of segments 1 to 3, back to back         ~7,500   about 3/4 of the output (239,362 B
                                                        at level fast, dynamic) read and
                                                        written again at 32 B a cycle once
                                                        segments 0 and 1 have ended
Completion record and MSI                      ~30      one write each, responses
Total                                          ~27,000  over 19,418: the moves and the last
                                                        blocks do not fit; measured 30,439
                                                        (17.22 B/cycle), see known issues
============================================== ======== =====================================

The budget rests on three choices: segments balanced so that the primed lanes get fewer bytes
(all lanes finish together), a table builder pipelined so that four last-block builds overlap,
and output placement that lets no segment wait for its predecessor to write. The third is
built with moves in memory, which the budget cannot carry: the source, the priming and the
moved bytes all cross the 32 B a cycle read port, a bound of 24,633 cycles (21.3 B/cycle) for
this job, and the moves can start only once segments 0 and 1 have ended
(``doc/units/segment_scheduler.rst``, "Cycle budget of the four-lane job").
The read channel must stay near 32 bytes a cycle: at 200 cycles of latency that is 200 beats,
25 bursts of 8, in flight, within the 64 outstanding reads.

**Inflate of zlib level-6 streams, both lanes busy: at least 3 output bytes a cycle per lane.**
A lane decodes one literal/length symbol and its distance a cycle; level-6 streams carry about
4 to 5 output bytes a symbol on text and 2 on binary, so the copy engine (16 bytes a cycle) is
not the limit and the decode loop must sustain close to one symbol a cycle. Header and table
builds (a dynamic table of up to 316 code lengths, one length a cycle, then a table fill) cost
about 600 cycles per block of typically 16K to 64K symbols, under 5%. Two lanes read at most
2 x (3/ratio) bytes a cycle, far below the read channel.

**4 KiB compress, lanes = 1, 100-cycle memory: within 1,200 cycles with huff = fixed and 2,400
with huff = dynamic.**

Figures are core cycles from the doorbell write to the completion record's last data beat; the
record's write response comes one write latency (100 cycles) later.

============================================== ======== =========== ==========================
Stage                                          fixed    dynamic     Basis
============================================== ======== =========== ==========================
Doorbell to descriptor in the cache            ~125     ~125        one read, 100 cycles
Dispatch and first source data                 ~120     ~120        100-cycle latency
Search, 4096 bytes at 8 a cycle                512      512         one lane
Token buffer                                   streamed buffered    fixed codes need no
                                                                    table; dynamic waits for
                                                                    the block
Table build                                    0        ~1,654      builder latency, worst
                                                                    case (a code-length code
                                                                    past 7 bits), measured by
                                                                    its unit test; 969 for a
                                                                    128-bin block
Encode                                         overlap  ~512        8 tokens a cycle; 4,096
                                                                    tokens (literals) on
                                                                    random bytes with no
                                                                    match, about 2,600 on
                                                                    field records, 1,500 on
                                                                    text
Selector, encoder and write DMA stages         ~60      ~60         end of search or encode
                                                                    to the last data write,
                                                                    read from the measured
                                                                    jobs' AXI4 events (no
                                                                    make target)
Last write responses                           ~100     ~100        100-cycle write response
Completion record to its last data beat        ~20      ~20         issued after the last B
Total                                          ~940     ~3,100      over 2,400: a block whose
                                                                    table build takes the
                                                                    worst case misses the
                                                                    dynamic target (measured
                                                                    worst 2,956 on random
                                                                    bytes with no match,
                                                                    4,096 literals using 257
                                                                    bins, raw, ``make test``;
                                                                    see known issues)
============================================== ======== =========== ==========================

**Output size, lanes = 4 with prime 32 KiB, within 3% of lanes = 1.** Each later segment
starts with the 32 KiB that precede it in its window, so the first matches of a segment find
the same history that a single lane would have; the loss is the segment's closing empty stored
block (5 bytes), the restart of the dynamic tables at segment ends, and the hash table starting
with only the primed positions.

**Counters and trace enabled: under 1% throughput loss.** Counters sit beside the datapath and
take events without back-pressure; trace records go to the write DMA through the queue
manager's requester at one 32-byte record per job.

Limits
------

The specification's limits: sources below 2**29 bytes (compress and decompress; bit offsets are
32 bits), destination capacity below 2**32 bytes, priming up to 32 KiB (up to the 4 KiB window
in bring-up). Preset dictionaries (zlib FDICT) are not supported: such a stream
completes with HDR_DICT.
