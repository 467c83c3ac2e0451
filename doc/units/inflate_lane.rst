Inflate lane
============

``rtl/inflate/`` holds the decompression path: ``amp_inf_path`` (job dispatch to the lanes) and,
per lane, ``amp_inf_lane`` with its input bit buffer, wrapper parser, dynamic block header
parser, table fills and decode loop. Each lane owns one copy engine (``doc/units/copy_engine.rst``), one read-DMA
requester and one write-DMA requester. The server configuration has two lanes, bring-up one.

Function
--------

A lane takes one decompress job at a time: it reads ``src_len`` source bytes as one read-DMA
range, parses the zlib wrapper (ZLIB Compressed Data Format Specification), the gzip wrapper
(GZIP File Format Specification) or none (raw Deflate), decodes Deflate blocks into literals
and copies, hands them in order to the copy engine, checks the trailer against the checksum of
the output and reports the result. The first error ends the job (the queue continues with its
next job).

Block types:

* stored (``BTYPE = 00``): passed through at the copy engine's width of 16 bytes a cycle after
  the ``LEN``/``NLEN`` check;
* fixed Huffman (``BTYPE = 01``): decoded through the two-level lookup tables, filled with the
  fixed code (DEFLATE Compressed Data Format Specification, section 3.2.6) unless they still
  hold it from an earlier block or job;
* dynamic Huffman (``BTYPE = 10``): the header (section 3.2.7) is parsed by
  ``amp_inf_dyn_hdr`` and the same tables are filled from its code lengths by two
  ``amp_inf_fill`` units (literal/length and distance, in parallel); then the block is decoded
  as a fixed one.

Zstandard frames (``format = 3``): after the source range request the controller hands the bit
buffer and the command path to the frame walk ``amp_zstd_frame`` (state ``StZstd``) instead of
the header parser and the block layer, and ends the job as for Deflate when the walk ends
(``doc/units/zstd_decoder.rst``).

LZ4 blocks (``format = 4``): the same walk state hands the bit buffer and the command path to
the LZ4 block decoder ``amp_lz4_dec`` instead (the lane selects the unit by the job's format),
and the job ends as a Zstandard job does; the record's checksum is the CRC-32 of the output
(``doc/units/lz4_decoder.rst``).

A job with ``flags.gather`` set reads its source through the lane's gather translator
(``doc/units/gather.rst``) and runs as with a contiguous source, except that a Zstandard match
more than 32 KiB back ends it with ``ZSTD_HISTORY`` (far reads off, section "Far reads" below).
Stateful jobs (first,
middle and last jobs of one stream, ``doc/descriptors.rst``) save and restore the stream's state
through the context record (section "Stateful jobs" below).

Interfaces
----------

``amp_inf_path #(Config)``:

==================== =========================== ==================================================
Port                 Type                        Use
==================== =========================== ==================================================
``clk_i``            in                          core clock, 500 MHz
``rst_ni``           in                          synchronous active-low reset
``job``              ``amp_job_if.engine``       decompress jobs, results, queue abort
``rd[N]``            ``amp_rd_if.requester``     source reads, one per lane (``DataW = D``)
``wr[N]``            ``amp_wr_if.requester``     destination writes, one per lane
``win_hist[N]``      ``amp_dbg_win_if.tgt``      debug-window reads of each lane's history
``blk[N]``           ``amp_dbg_blk_if.lane``     block-boundary hold and step of each lane
``lane_busy_o``      out ``[N-1:0]``             a lane holds a job (status, counters)
``lane_last_err_o``  out ``[N-1:0][7:0]``        error code of the lane's last job that ended
                                                 in error (``INF_STATUS.LAST_ERR``), 0 after reset
==================== =========================== ==================================================

``N = num_inf_lanes(Config)``; ``D = axi_data_w(Config)``.

``amp_inf_lane #(DataW, RdChunks, RdChunkBeats)`` (one lane with its copy engine):

======================== =========================== ==============================================
Port                     Type                        Use
======================== =========================== ==============================================
``clk_i``, ``rst_ni``    in                          core clock, synchronous active-low reset
``job_*``, ``abort_i``   valid/ready, in             the job from the dispatcher (descriptor, tag),
                                                     abort of the lane's job (one cycle)
``done_*``               valid/ready                 result: tag and result fields
``busy_o``               out                         the lane holds a job
``ctx_*``                out                         a stateful job runs on the lane, and its
                                                     context record's address
``rd``                   ``amp_rd_if.requester``     source and context-record reads
``wr``                   ``amp_wr_if.requester``     destination and context-record writes
``blk``                  ``amp_dbg_blk_if.lane``     block-boundary hold and step
``win_hist``             ``amp_dbg_win_if.tgt``      debug-window reads of the history
``evt_*``                out                         debug events: symbols, block end, decode stall
======================== =========================== ==============================================

The interfaces' ``DataW`` must equal the lane's (checked at elaboration). ``amp_copy_engine``
takes ``wr`` and its window ``win`` the same way (``doc/units/copy_engine.rst``).
``amp_inf_lane_flat #(Config)`` gives the lane flat ports for unit synthesis (``make synth
SYNTH_TOP=amp_inf_lane_flat``, one of the units of ``make pnr``): ``rd_req_*``, ``rd_rsp_*``,
``rd_abort_o``, ``rd_idle_i``; ``wr_cmd_*``, ``wr_dat_*``, ``wr_done_*``; ``blk_*``; ``win_*``;
its bus width and read cap are the configuration's (the read cap can be overridden: the unit
bench runs 4 chunks of 8 beats). It adds no logic.

Dispatch: ``job.req_ready`` is high while a job is presented and some lane is idle (and the
job is not a middle or last job whose context record a lane's running job uses:
``ctx_busy_o``, ``ctx_addr_o`` of each lane); the job goes to the lowest-numbered idle lane.
``job.req_class_ready`` (both classes) is high while some lane is idle, whatever is
presented: the queue manager picks its next job on it. Lanes report done out of order through a round-robin arbiter (``amp_arb_rr``); the
queue manager restores per-queue order. ``job.abort_valid`` is given to every lane; a lane whose
job belongs to ``abort_queue`` ends it with ``ABORTED``.

Result fields:

* ``consumed``: on success, the bytes of the stream up to its end, the trailer included (raw:
  up to the byte that holds the last bit of the final block). Bytes after the end are not
  counted. On an error: ``err_bit_offset / 8`` rounded down (0 for the codes with offset 0).
* ``produced``: destination bytes written (the write DMA's count). On ``OUT_OVERFLOW`` the
  bytes up to the capacity are written, as zlib writes them before it reports the error: a
  stored block's bytes up to the capacity, and the part of a copy that still fits. After a
  destination write error: the bytes before the first failed burst (the write DMA's count).
* ``checksum``: Adler-32 (zlib) or CRC-32 (raw, gzip) of the bytes produced; after a
  destination write error that of the bytes before the first failed burst, from the copy
  engine's snapshot (``doc/units/copy_engine.rst``, "Checksum after a write error"). A
  Zstandard job's is that of the last frame whose content was complete; after a write error,
  of the last frame that ends within the bytes before the failed burst, ``0x51D8E999`` when
  none does (below, "Zstandard checksum after a write error").
* ``err_code``, ``err_bit_offset``: the first error and its offset as listed in
  ``doc/descriptors.rst``.

Destination write errors. The write DMA raises ``amp_wr_if.ack_err`` two cycles after the first
SLVERR or DECERR response to a burst of the job's write; from the cycle the controller sees it
(through the copy engine, ``wr_err_o``, once the write's command was accepted) the job ends
as a read error does: nothing more is decoded or started, the end marker follows the commands
already queued, and the write DMA drops the rest of the stream. The record carries
``WR_SLVERR`` or ``WR_DECERR`` (the code of the write done), offset 0, consumed 0, whatever
the controller found in the stream before or after the report (a stream error found before
the report lies after bytes that the failed burst holds, so the write error is first in
stream order); Zstandard jobs likewise. A stateful job's record is closed as after any error.

Zstandard checksum after a write error (``amp_zstd_wr_ck``)
------------------------------------------------------------

The record's checksum after a write error is that of the last frame whose content is complete
within the ``X`` bytes before the first failed burst. ``X`` is 0 (the first burst failed) or a
burst boundary: the write DMA cuts the write into bursts of one 8-beat aligned block at most,
so burst ``k >= 1`` ends at
output offset ``b_k = k * B - (dst_addr mod B)``, ``B = 8 * D/8`` bytes (256 server, 128
bring-up), as for the copy engine's snapshots (``doc/units/copy_engine.rst``, "Checksum after
a write error"). A frame that ends at ``e`` is complete within ``X`` exactly when the burst
that holds its last byte, key ``ceil((e + dst_addr mod B) / B)``, is answered OKAY; of the
frames that end in one burst only the last can be the record's. ``amp_zstd_wr_ck`` keeps one
entry, end and checksum, per burst that holds a frame end and is not yet answered:

* Place: the frame walk's ``ck_upd_o`` marks each finished frame (its checksum from
  ``amp_zstd_xxh64``); its end is the lane's pushed count (``produced``). The frame is
  registered, its key is computed from registers in the next cycle (a 33-bit add) and
  compared with the newest entry's in the third: a frame in the same burst replaces the
  newest entry, a frame in a later burst becomes the newest and the previous newest enters a
  FIFO of ``MW + 8`` entries of 64 bits (flops: 2,560 bits server, 768 bring-up, per lane),
  in frame order.
* Answer: ``acked`` (below, the bytes answered OKAY, which stop at the first error response)
  is compared with the end of the oldest entry, moved from the FIFO into a head register, and
  with the newest entry's: an entry whose end ``acked`` reaches becomes the record's value
  (one a cycle); when the newest does, the older ones, which end at or before it, leave with
  it. No entry leaves before ``acked`` reaches its end. Before the first frame ends, and when
  no frame ends within ``X``, the value is ``0x51D8E999`` (XXH64 of no bytes; a frame with no
  content has the same checksum, so a frame that ends at offset 0 needs no entry of its own).
* Bound: an entry stands for a burst not yet taken that holds a frame end, whose bytes have
  passed the copy engine's checksum feed: at most the ``MW`` bursts awaiting B, 5 before their
  grant (3 in the write DMA's 16-beat staging region and 2 in the bytes ahead of it: the
  write DMA's packer, the copy engine's packer, the two packers' input slices, the copy
  engine's cut slice and chunk FIFO, at most two blocks of bytes in both configurations), and
  3 answered and not yet taken (2 cycles from the write DMA's registered B, which frees the
  write credit, to ``acked``; one take a cycle): ``MW + 8``, below the ``MW + 10`` held (FIFO, head,
  newest). The FIFO is thus found full only once responses have stopped, after an error
  response; the newest entry is then dropped. That is harmless: it ends past ``acked``, which
  no longer grows in the job. Holding the frame walk for room instead could hold the bytes
  that complete the bursts whose responses would free it.
* ``busy`` (the lane's checksum wait before the result) is high while a frame is being
  placed, an entry is due or the head is refilled.

``amp_zstd_wr_ck_chk`` keeps every frame of the job, without a bound, and asserts that
``checksum`` changes only to the checksum of a frame whose end ``acked`` has reached, in frame
order; that while ``busy`` is low it is the checksum of the last such frame; and that after a
dropped entry it no longer changes until the job's end. Its cover ``FifoAtMaxWrOut_C`` is the
FIFO holding ``MW`` entries or more.

Lane structure
--------------

::

   rd ──> amp_inf_bitbuf ──window──> amp_inf_hdr (zlib/gzip header, byte-serial)
        (ring of 2 beats,      └──> amp_inf_ctrl (block headers, stored, trailer, job FSM,
         window register)                         owner of the bit-buffer advance)
                                          +-- amp_inf_restore (record header, history, skips)
                                          +-- amp_inf_job_result (first error, result)
                                          +-- amp_inf_save_point (resume point, save fields)
                                          +-- amp_inf_block_hold (block-boundary hold, step)
                                └──> amp_inf_dyn_hdr (dynamic header, code lengths, checks)
                                          │ lengths, first codes
                                          v
                                     amp_inf_fill x2 (litlen, distance) ──table writes──┐
                                └──> amp_inf_decode (lookup RAMs, decode loop, token stages)
                                          │ commands (FIFO, 8 entries)
                                          v
                                     amp_copy_engine ──> wr (destination, context record)
                                          └──> amp_copy_cksum (output checksum, snapshots),
                                               amp_zstd_xxh64
                                └──> amp_zstd_frame (Zstandard frames, raw and RLE blocks)
                                          │ LIT commands into the same FIFO
                                     amp_zstd_wr_ck (frame checksums per write burst)
                                └──> amp_lz4_dec (LZ4 blocks; amp_lz4_len, amp_lz4_far)
                                          │ LIT and COPY commands into the same FIFO
   rd beats ──> amp_inf_ctx (capture and replay buffers, record header, save writes)
   amp_inf_rdreq: the source and record reads in chunks under the read cap

Input bit buffer (``amp_inf_bitbuf``)
-------------------------------------

A ring of two beat slots (``2 * D`` bits: 512 in the server configuration) and a look-ahead
window register. A beat is written into the free slot as a whole. The window register holds up
to 256 source bits from the bit pointer ``p``, and the 7 bits before ``p`` for the byte view;
``avail`` is the number of valid bits in it, a register, and the bits at and above that level
are zero. Each cycle the window takes from the ring as many bits as it has room for, at most
128: they come from the ring's read position (a register; 9 multiplexer levels of rotation
from it), are masked to the bits taken and are ORed in at the window's registered level. The
result is then shifted once by the cycle's advance (at most 128 bits), and the level becomes
``avail + taken - advance``. Every step before the shift is made from registers, so the
advance passes one 263-bit shifter (8 levels) and the level's subtractor, and the window
``win`` (64 bits from ``p``) is the register's output: the decode loop, the header parsers and
the controller see it with no logic before them. A 16-byte view from the byte that holds ``p``
(an 8:1 select by ``p mod 8`` from the register) serves stored blocks, the record's history
and the Zstandard walk, which read it at byte-aligned positions.

A slot becomes free when the window has taken its last bit; ``rsp_ready`` is high while a slot
is free, a registered condition. With 128 ring bits a cycle into a window of 256, the window
holds at least 128 bits whenever the ring has them, so stored data (16 bytes a cycle) keep
their rate; a beat reaches the window two cycles after its handshake (one more than the ring
alone took). The absolute bit offset of ``p`` is ``{wraps, low}``: the 8 low bits take the
advance, their carry is registered and added into ``wraps`` in the next cycle, and a copy of
``wraps + 1`` is kept in a register, so the offset's upper bits are one 2:1 select from
registers and the advance meets no wide adder. ``in_end`` is set once the range's last beat is
in and every ring bit is in the window: from then on ``avail`` is the exact number of source
bits left. ``src_end`` (the range's last beat, or an error beat, has been taken) tells the
controller's read drain that no chunk is outstanding, whatever the window still holds.

The advance comes from one unit a cycle: the controller keeps a registered one-hot owner
(``AdvBy*`` in ``amp_inf_pkg``), set from its next state, and the lane selects that unit's
advance: the decode loop in the decode state, the dynamic header parser in its state, the
zlib/gzip header parser in the header state, the Zstandard walk in its state, and otherwise
the controller itself (block headers, stored data, trailer, the restore's header words,
history and skips). ``amp_inf_adv_chk`` asserts that the owner is one-hot and that the
advance taken is at most 128 and, before input end, at most ``avail`` (at input end a token
that does not fit still advances, and the job ends with ``INPUT_END``). A unit that still
advances after its state has ended (the decode loop or the header parser in the cycle an
abort ends the job) is not selected; the pointer after an error is not used.

Wrapper parser (``amp_inf_hdr``) and trailer
--------------------------------------------

zlib: both header bytes from the window in one cycle. Checks in zlib's order: ``(CMF * 256 +
FLG) mod 31`` (computed by folding base-32 digits, since ``32 = 1 mod 31``) gives ``HDR_CHECK``;
``CM != 8`` ``HDR_METHOD``; ``CINFO > 7`` ``HDR_WINDOW``; ``FDICT`` ``HDR_DICT`` (offset 8).

gzip: one header byte a cycle, with a byte-serial CRC-32 over the header bytes. ``ID1``/``ID2``
(``HDR_CHECK``, offset 0), ``CM`` (``HDR_METHOD``, 16), ``FLG`` bits 5 to 7 (``HDR_FLAGS``, 24),
``MTIME``, ``XFL``, ``OS``; then ``FEXTRA`` (``XLEN`` and ``XLEN`` bytes), ``FNAME`` and
``FCOMMENT`` (zero-terminated), ``FHCRC`` (the low 16 bits of the CRC-32 of all earlier header
bytes; ``HDR_CRC`` at the offset of the CRC16 field). Header parsing runs at one byte a cycle,
which matters only for long optional fields.

Trailer: after the final block the lane waits until the copy engine has taken every command and
the checksum unit is idle, skips to the byte boundary and compares the Adler-32 (zlib,
big-endian) or the CRC-32 and then ``ISIZE`` (gzip, little-endian, ``produced mod 2**32``) with
the window. A mismatch gives ``DATA_CHECK`` or ``LENGTH_CHECK`` at the field's offset. A source
that ends before the trailer or before the final block gives ``INPUT_END`` (offset
``8 * src_len``).

Empty source: a job with ``src_len = 0`` reaches the lane only when the queue manager's
``BAD_LENGTH`` check is bypassed (the lane's own bench, or a future path that skips the
check). The lane reads nothing, so no beat could end its input: it ends the job at its
intake (the check stage after it takes the job) with ``INPUT_END`` at bit offset 0,
consumed 0 and produced 0, and it neither reads nor saves a context record whatever the job's
stream flags. Observable: the lane's result for such a job is ``INPUT_END`` with
``err_bit_offset = 0`` and no read request on its port; the next job runs normally.

Two-level lookup tables
-----------------------

An entry (32 bits) is ``{kind[2:0], code_len[3:0], extra[3:0], total[4:0], value[15:0]}``:

========= ==================================================================================
kind      meaning of value
========= ==================================================================================
LIT       the literal byte
LEN       length base (3 to 258); ``extra`` length extra bits
DIST      distance base (1 to 24577); ``extra`` distance extra bits
EOB       end of block
SUB       offset of a second-level table (aligned to its size); ``extra`` its index width
BAD       a code that is not valid (286, 287, distances 30, 31, or absent from an incomplete
          code: length 1, as zlib takes one bit for it)
========= ==================================================================================

``total = code_len + extra`` is stored so that the decode loop never adds them; ``code_len`` of
a second-level entry is the whole code length.

* Literal/length table: root of 9 bits (512 entries) and second-level tables, 1024 words of 32
  bits in four banks of 256 words (``amp_ram_1p`` each; with ``AMP_ASAP7_MACROS`` one
  ``fakeram7_256x32`` a bank). Table address ``a`` (10 bits) is word ``{a[9], a[6:0]}`` of bank
  ``a[8:7]``: bit-selects, no adder. A read reads every bank at the same word and the bank
  of the read is selected after the RAM by a registered select (the place of the macro row
  multiplexer of a single RAM). zlib's bound for a 9-bit root is 852 entries, so the 512
  words of the second-level region (``a >= 512``) hold every valid code.
* Distance table: root of 6 bits (64 entries) in a register array with combinational read,
  because the loop looks up the distance code in the same cycle as the literal/length entry
  arrives (see below); second-level tables in an ``amp_ram_1p`` of 1024 x 32 bits (one
  ``fakeram7_256x32`` row per 256 words): zlib's bound for a 6-bit root is 592 entries, 528
  of them second level.

Second-level tables are aligned to their size, so that a second-level address is the table's
offset ORed with the index bits. Placement (both tables): the second-level table of root prefix
``P`` (the first root-width code bits, read as a number) has width ``w(P)`` = the longest code
under ``P`` minus the root width; in a canonical code longer codes have larger code values, so
``w`` does not decrease with ``P``. The tables are placed downwards from the top of the region
(1024) in decreasing ``P``: each lies below tables at least as wide, so every offset is a
multiple of its size. With ``F(L)`` = the first prefix that holds a code of ``L`` bits or more
(the first code of length ``L``, shifted right by ``L`` - root; the region's end when there is
none), the prefixes of width ``w`` are ``F(root + w)`` to ``F(root + w + 1) - 1``, and

``offset(P) = base[w] + P * 2**w``,  ``base[w] = 1024 - C[w] - F(root + w + 1) * 2**w``,

where ``C[w]`` is the size of the wider tables. This is the width zlib gives such a table (the
smallest width that the codes from the table's first code fill), so the sizes, and zlib's
bounds, are the same; only the order differs. The fill computes ``base[w]`` once per table, one
width a cycle from the widest (6 cycles litlen, 9 distance).

Dynamic block header (``amp_inf_dyn_hdr``)
------------------------------------------

In the order the header is read (DEFLATE Compressed Data Format Specification, section 3.2.7):

1. ``HLIT``, ``HDIST``, ``HCLEN`` (14 bits) from the window in one cycle. ``HLIT > 29`` or
   ``HDIST > 29`` gives ``TOO_MANY_SYMS`` at the block header.
2. The ``HCLEN + 4`` code-length code lengths (at most 57 bits) in one cycle, into the 19
   symbols in the header's order.
3. Two cycles: the counts per length; then the completeness check (``CL_SET`` when the code is
   over-subscribed or incomplete; an all-zero code decodes length 0 from one bit, as zlib's
   table does) and each symbol's canonical code, registered in stream order (first code bit in
   bit 0) with a mask of its length and its bit count with the repeat's extra bits (2, 3, 7).
4. The literal/length and distance lengths, two symbols a cycle. A code-length symbol is found
   by 19 parallel compares of 7 window bits with each symbol's code (``amp_inf_cl_dec``, no
   table); the decoder is instantiated at offset 0 and at every offset 1 to 14 where the second
   symbol of the cycle can start, and the first symbol's bit count selects the second's
   decoder. The second symbol is taken when the first raises no error and does not end the
   lengths, and (at input end) both fit in the bits left. One write stage writes each symbol's
   run (1 length, or a repeat of 3 to 138) into the 316-entry length array in one cycle (every
   entry compares its position with the run's start and end), across the border from the
   literal/length into the distance lengths too, and adds the run's part on each side of the
   border to the counts per length of the two codes. ``BL_REPEAT`` at the repeat symbol: 16
   with no previous length, or a run past ``HLIT + HDIST + 258``. A 16 that follows a repeat
   of zeros repeats 0. Timing of this loop: the bit-buffer advance is the first symbol's bit
   count, or the second's end (its offset plus its bit count, added at every offset in
   parallel with the decode), chosen by whether the first symbol ends the lengths (a compare
   of its count with the lengths left); it does not wait for the repeat checks, since a
   repeat error ends the job and the pointer after it is not used. The position of each run
   is kept in the write stage.
5. A walk over the lengths 1 to 15, one a cycle for both codes: the code space left (negative:
   over-subscribed) and the first code of each length (section 3.2.2, step 2).
6. Checks, in zlib's order, at the block header: ``MISSING_EOB`` (length of symbol 256 is 0),
   ``LITLEN_SET``, ``DIST_SET``. An incomplete code is accepted only as one code of length 1;
   an all-zero distance code is accepted (every distance it decodes is ``DIST_CODE``).

A field that passes the source's end gives ``INPUT_END`` before its value is judged, as in
zlib: the 14 header bits, the code-length code lengths, a length symbol or its extra bits (a
symbol that does not fit is decoded again the next cycle as the first of its cycle, where its
bit count is compared with the bits left; a symbol decoded from bits beyond the end is longer
than the bits left, because the code is prefix-free).

Cycles from the controller's block-header cycle (the one that reads ``BFINAL`` and ``BTYPE``
and starts the parser) to the fill start: ``22 + ceil(S / 2)`` with ``S`` the number of
code-length symbols (at most 316), while the bit buffer holds 28 bits or the input has ended.

Hand-over to the block header: the bit position reaches a block's first bit before the
controller reaches its block-header cycle. After a Huffman block, the end-of-block code is
consumed, the token stages T1 and T2 drain (the end-of-block stop waits for them, section
"Decode loop at 2 ns") and the controller leaves the decode state: 3 cycles. After the zlib or
gzip header the controller changes state one cycle after the position: 1 cycle. At a raw
stream's start the position is at the header from the job's start and the lane waits for the
first source beat, which is not counted here. A block-boundary hold adds its held cycles. The
bound per block header below counts the worst of these, 3 cycles, from the header's first
bit (from the cycle after the first source beat at a raw stream's start).

Table fill (``amp_inf_fill``)
-----------------------------

One unit per table (litlen: root 9 bits, banked; distance: root 6 bits, flop root), both
started together, for the fixed code (its lengths and first codes are constants) and for a
dynamic block (lengths and first codes from the header parser). Pipeline:

===== =====================================================================================
Stage Work
===== =====================================================================================
S0    one symbol a cycle in index order; its length from the length array (a symbol of
      length 0 writes nothing)
S1    code = next code of its length (incremented), bit-reversed into stream order
S2    a long code: the width of its prefix's table (compares of the prefix with ``F``) and
      its offset (one add); the write count
W     the code's writes, one a cycle
===== =====================================================================================

Writes of one code:

* a code of ``len`` <= root bits: the replicas at ``code | j << len``. Litlen: for ``len`` <=
  7 the replicas 128 apart are the same word of the four banks, so a write sets four (one
  cycle for 7 bits, ``2**(7 - len)`` cycles for shorter codes); 8 bits: two banks; 9 bits:
  one. Distance: every replica in one cycle (each root register compares its index with the
  code's low ``len`` bits);
* a longer code: ``2**(w - (len - root))`` second-level replicas, one a cycle, and before them,
  for the first code of a prefix (its bits after the prefix are zero: in a complete code the
  codes under a prefix start at its boundary), the prefix's ``SUB`` root entry;
* a single code of length 1 (litlen; only EOB can be such a code): the absent code 1 as
  ``BAD`` entries of length 1 (64 cycles). The distance root is set to ``BAD`` of length 1 at
  the fill start, which covers an absent distance code and an all-zero distance code.

Zero lengths are skipped (litlen table). S0 takes the symbols in groups of 16 (symbol
``16 g`` to ``16 g + 15``): the header parser gives a mask of the group's non-zero lengths
(``amp_inf_dyn_hdr``, one OR of the four length bits per entry, 16 of them selected by the
group index from a register), S0 keeps the bits of the current group not yet taken in a
register and takes the lowest of them each cycle (a 16-bit find-first-set, four levels); the
symbol index is ``{g, first set bit}`` and its length is read as before. When the last set
bit of a group is taken, the next group's mask is loaded in the same cycle; a group with no
non-zero length left costs one cycle. Symbols at or past ``N`` are masked off. The fixed
code has no zero length, and the distance table takes every symbol (its mask is all ones
below ``N``), so both run one symbol a cycle as before.

Cycles of a fill: 6 (litlen) or 9 (distance) of set-up, then the symbol cycles, plus, per code,
its write cycles beyond the first, plus 4 for the pipeline. Symbol cycles: litlen ``Z + E``,
with ``Z`` the number of non-zero lengths among the ``N = HLIT + 257`` symbols and ``E`` the
number of groups of 16 that hold none (at most ``ceil(N / 16) = 18``; a group with a non-zero
length costs no cycle of its own), never more than ``N``; distance ``N`` (``HDIST + 1``); the
fixed code 288 and 32. Litlen bound: ``6 + 286 + 64 + 340 + 4 = 700`` (all lengths non-zero;
at most 64 extra root cycles, since the root has 128 words per bank; at most 340
second-level entries and one ``SUB`` entry per second-level table); distance: ``9 + 30 + 528
+ 4``, in parallel. The fixed code takes 298 cycles (every code 7 to 9 bits: one cycle each),
once: the tables keep it across blocks and jobs until a dynamic block's fill starts.

Per block header, from the header's first bit (the hand-over, the header parse, then both
fills in parallel; the block's decode starts one cycle after the longer fill ends): ``3 + 22 +
ceil(S / 2) + max(litlen fill, distance fill) + 1``, worst ``3 + 22 + ceil(316 / 2) + 700 + 1
= 884`` cycles (316 code-length symbols, every litlen length non-zero, the longest
second-level tables); a typical
block saves the zero lengths' cycles: for the 19 dynamic blocks of the Calgary corpus files
book1, geo, obj2 and paper1 compressed by zlib at level 6, the litlen symbol cycles ``Z + E``
are 97 to 284 (mean 166) against ``N`` = 270 to 286 (mean 276) without the skip, a saving of
2 to 178 cycles (mean 111) of the 380 to 402 litlen fill cycles computed below (computed from
the blocks' code lengths with these formulas, not measured; ``E`` counted over all groups,
an upper bound). Measured from the header's first bit to the decode start over the 63 dynamic
blocks of the lane's unit test (zlib levels 6 and 9; ``make test``, ``test_inflate_lane``,
``inf_test_tables``, both configurations): worst 298 cycles, mean 243.1 (462 and 423 without
the skip).

Computed with these formulas (not measured; the lane's unit test measures them) for the 19
blocks of the Calgary corpus files book1, geo, obj2 and paper1 compressed by zlib at level 6:
header 85 to 176 cycles (116 to 309 code-length symbols), litlen fill 380 to 402, distance
fill 49 to 163 (in parallel); together 3.0% to 4.3% of the block's decode at one symbol a
cycle. The next
block's header can only be parsed after the current block's end-of-block code, so a second
table set would not hide the fill.

Decode loop at 2 ns (``amp_inf_decode``)
----------------------------------------

The loop decodes per cycle one literal/length symbol and, when it is a length, its distance
symbol, or when it is a literal from the root (a code of at most 9 bits) and the next code is
a literal of at most 8 bits, that second literal too. The work per cycle, from the registers
at its start:

1. The litlen entry ``E`` for position ``p`` is on the RAM output (``clk-to-q`` 218 ps for
   ``fakeram7_256x32``, then the 4:1 bank multiplexer). It was read in the previous cycle: the
   table is read one symbol ahead (prefetch).
2. In parallel, the window ``win = bits[p .. p+63]`` is the bit buffer's window register
   (no logic after the flops, no dependency on the RAM).
3. Also in parallel with the RAM access, for every bit count ``t`` that a literal or length
   entry can have (0 to 20: a 15-bit code and 5 extra bits), from the window alone: the
   distance root (``D.kind``, ``D.total``) is read at ``win[t +: 6]`` (64:1, 6 levels), and
   for ``t`` = 1 to 9 (the bit counts of a literal from the root) the short-literal table
   ``S`` (the litlen codes of at most 8 bits: for a literal its code length, else 0) at
   ``win[t +: 8]`` (256:1, 8 levels); from them the token's bits ``t + D.total`` (a length)
   and ``t + S.len`` (a literal; ``S.len`` taken as 0 at input end, where a pair's bits
   would need a check against the bits left), and the next root index after each
   (``win[t + ... +: 9]``). 21 copies of the distance look-up and 9 of the short-literal one,
   with their small adds, about 10 bits each.
4. After the RAM, ``T1 = E.total`` (a field, no add) selects one of the 21 results (21:1, 5
   levels) and ``E.kind`` the length's or the literal's: the advance ``T`` and the RAM address
   for the next symbol. A length whose distance code comes from the second level (the cycle
   after its read) takes ``T1 + D.total`` and ``win[T +: 9]`` from the held entries instead.
   A SUB entry instead gives the second-level address (below), a mask and an OR of the
   entry's fields with the window.
5. The advance goes to the bit buffer: one shift of the refilled window and the level's
   subtract, and ``low + T`` of the position (8 bits, the carry registered).

The distance entry at ``win[T1 +: 6]`` and the short-literal entry at ``win[T1 +: 8]`` are
also read the direct way (the window shifted by ``T1``, then the 64:1 and 256:1 reads) for the
token stages, the distance second-level read and the input-end checks, whose results go into
registers and the distance RAM's address, not into the advance. The pair's second literal
goes only into T1: the input-end check (``tok_bits``) is that of a length and its distance.

What keeps it within 2 ns: the code length and the extra-bit count are pre-added in the entry
(``total``); the window is a register, and everything that depends on the window alone (the
distance and short-literal look-ups, the token's bits, the next index) is computed for every
possible ``T1`` beside the RAM read, so the RAM output passes only a 21:1 select and the kind
select before the RAM address and the advance; the distance root is in flops, so only one RAM
read sits in the loop; the RAM address is taken from the window without an add (roots at offset
0); the wide adds (32-bit absolute bit offset, extra-bit values, length and distance values)
and every check of the output count are in the token stages after the loop. T1's data
registers load every cycle (only T1's valid bit takes the loop's emit decision, which comes
late). The short-literal read (256:1) and its shift of the next index are on the data side of
the 21:1 select, from the window register, beside the RAM's clock-to-output and bank select.
The second-level reads start from the RAM output: the litlen one through a mask and an OR
into the litlen RAM's address, the distance one through the window shift by ``T1``, the 64:1
root read, a mask and an OR into the distance RAM's address (no add in either).

The loop advances only when all of these hold; otherwise the RAM is not read and its output
keeps the entry (the wrappers hold ``rdata`` while not reading):

* the entry is valid (read with enough valid bits);
* ``avail >= 57`` (a symbol and its distance take at most 15 + 5 + 15 + 13 = 48 bits, and the
  prefetched index 9 more), or the input has ended;
* the command FIFO level (a register) leaves room for the tokens in flight;
* the entry kind is LIT, or LEN with a DIST distance entry.

Other kinds stop the loop: EOB (consumes its code and ends the block), SUB (a second-level
lookup: the address ``offset | win[9 +: width]`` is formed in the same cycle from the entry on
the RAM output, a mask by its width and an OR, shorter than the 21:1 select of the prefetch
address; the pointer does not move, and the entry read is processed in the next cycle as a
root entry: one extra cycle for a long code), BAD, and at input end a symbol longer than the
bits left (``INPUT_END``). A LEN whose distance root entry is SUB (a distance code of 7 to 15
bits) holds the loop for one cycle: in that cycle the distance RAM is read at ``offset |
win[T1 + 6 +: width]`` (from the directly read root entry: the window shift by ``T1``, the
64:1 read, a mask and an OR), and in the next the RAM's entry takes the root entry's place in
steps 3 to 5 (the RAM holds it until the loop takes it).

The short-literal table is written with the litlen root: every root write of a code of at most
8 bits also sets its replicas in ``S`` (256 entries of a 4-bit length and the literal, 3,072
flops; every entry compares its index with the code's low bits, so all replicas in one
cycle; a code of at most 7 bits, which the root writes once per bank word, sets the same
replicas each time), and a fill start clears it. This pairs two literals without a second pass
over the root table (a root entry holding two literals would need each root entry and the
entry its bits lead to, two reads a root word). Literal runs decode at up to two bytes a
cycle: in text the most frequent literals have codes of 5 to 8 bits, and in data of nearly
uniform bytes (the mix's records and runs) most literal codes have 8 bits; a fixed block
pairs its literals 0 to 143 (8-bit codes), a literal 144 to 255 (9 bits) only as the first of
a pair.

Token stages (after the loop):

===== =====================================================================================
Stage Work
===== =====================================================================================
T1    extra-bit values from the saved window; length = base + extra, distance = base + extra
      (16-bit adds); absolute offset of the symbol ``{wraps, p}`` and of the distance symbol
      (32-bit add)
T2    checks against registers: ``distance > min(produced, 32768)`` gives ``DIST_TOO_FAR``
      (first), ``len > room`` (``room = dst_cap - produced``) gives ``OUT_OVERFLOW``; push of
      the command (a copy that passes the capacity is cut to ``room`` bytes, none when
      ``room`` is 0; a literal pair with room for one writes the first, and the overflow is at
      the second's offset); ``room`` and ``produced`` update. Both are kept as 10 low bits,
      which take the push (at most 258 bytes), and 22 high bits, which take the low part's
      registered borrow or carry in the next cycle (a decremented or incremented copy kept in
      a register): the room compare is the high part's zero test and a 10-bit compare, and
      no 32-bit add follows the compare in one cycle
===== =====================================================================================

Errors found in the loop (``LITLEN_CODE`` at the symbol, ``DIST_CODE`` at the distance symbol,
``INPUT_END``) travel through T1 and T2 as a token, so the first error in stream order is the
one reported. After an error nothing more is pushed.

Command push contracts. The command output has one slot a cycle, taken by a T2 token first,
then a stored or context chunk, then the end marker; the lower ones are not held. The
controller offers chunks and the end marker only while the loop and T1 and T2 are idle (a
stored block starts after the block header, the end marker after the trailer), so none of
them meets another: asserted by ``amp_inf_decode_chk`` (at most one of T2 push, chunk, end
marker in a cycle). The command FIFO (8 entries) and the copy engine's chunk FIFO are written
without looking at their write ready: the decode loop advances only while the registered room
compare leaves room for the tokens still in T1 and T2, and the copy engine's C0 takes a command
only while its chunk FIFO holds 2 entries or fewer. Asserted by ``amp_inf_push_chk`` on both:
no push while the FIFO is full, so no command or chunk is lost.

Timing
------

Pre-placement timing of the lane (with its copy engine and the Zstandard frame layer) at the
slow corner and 500 MHz, 20% of the period of delay on every port, by ``make synth
SYNTH_TOP=amp_inf_lane_flat CONFIG=<0|1>``.

Before the changes below (the RTL of the release before this page's last change): the
bring-up lane missed by -223.4 ps, total -12,663.2 ps (249,596 cells, 17,930 flops, 44
macros), from the bit buffer's pointer to the literal/length table RAMs; in the server top's
hierarchical synthesis the worst data path was -772.3 ps, from the bit buffer's pointer
through the decode loop into the wrap count. The paths ran from the ring pointer through the
512-bit rotation (9 levels), the entry's shift, the 64:1 reads of the distance root and the
short literals, the OR of the four units' advances and the pointer add into the wrap count:
about 40 levels in one cycle.

What was changed for them:

* bit buffer: the window is a register, refilled from registers before one shift by the
  advance (section "Input bit buffer"); the carry into the wrap count is registered;
* decode loop: the distance-root and short-literal reads, the token's bits and the next
  root index are computed for every possible ``T1`` from the window register beside the
  table read, and selected by ``T1`` after it (section "Decode loop at 2 ns"); T1's data
  registers load every cycle, only its valid bit is enabled;
* the advance: a registered one-hot owner selects one unit's advance (asserted by
  ``amp_inf_adv_chk``) instead of an OR of all of them;
* T2: the room and produced counters take a push in 10 low bits and the borrow or carry in
  the high bits a cycle later;
* restore: the record skip is a down-counter (section "Stateful jobs");
* stored blocks: each limit of the chunk size is reduced to 16 by a test of its high bits
  before the minimum;
* read requests: whole chunks and the partial last chunk in registers, with their burst
  counts (section "Source reads and their cap").

The dynamic header's two-symbol advance is unchanged: it now starts at the window register
(no rotation before its decoders), which was the long part of its path.

Measured on the RTL of these changes, with the Zstandard compressed-block decoder in the lane
before its own timing changes (``make synth SYNTH_TOP=amp_inf_lane_flat CONFIG=0`` and
``CONFIG=1``): the server lane 367,646 cells, 28,009 flops, 230 macros (32 ``fakeram7_2048x39``,
148 ``fakeram7_64x21``, 32 ``fakeregfile_128x64``, 8 ``fakeram7_256x32``, 6
``fakeregfile_32x46``, 4 ``fakeregfile_64x64``), worst setup slack -484.9 ps, total -518,619.5
ps; the bring-up lane 360,111 cells, 26,946 flops, worst -741.4 ps, total -504,409.9 ps. Every
one of those worst paths is in the Zstandard block decoder (``doc/units/zstd_decoder.rst``): its
forward window's position into the address pins of the 32 block-RAM macros (server) and the
Huffman table unit's write into the macros of a stream's table copy (bring-up), the macros'
unbuffered fan-out before placement. The Deflate paths that these changes were for meet 2 ns,
from an extra OpenSTA run on the same netlists (``report_checks -from`` each unit's registers;
not a make target), worst slack from each unit's registers, server / bring-up:

=================================== ============== ==============
From                                Server         Bring-up
=================================== ============== ==============
bit buffer (``u_bitbuf``)           +47.8 ps       -99.5 ps
decode loop (``u_decode``)          +102.8 ps      +31.7 ps
controller (``u_ctrl``)             +60.1 ps       +116.6 ps
header parser (``u_hdr``)           +1,015.9 ps    +1,142.9 ps
dynamic header (``u_dyn_hdr``)      +184.9 ps      +132.4 ps
=================================== ============== ==============

The bit buffer's worst paths end in the Zstandard frame layer's content count
(``u_zstd.content_q``), in bring-up at -99.5 ps; the run reported only the worst path from each
unit, so the bit buffer's worst path into the Deflate decoder is not known apart from it. Also
run on that RTL: the lane's unit tests (``test_inflate_lane``, ``test_inflate_fill``, both
configurations), make lint and make elab, and the whole make test.

On the RTL before the present literal pairs and second-level reads, ``make synth
SYNTH_TOP=amp_inf_lane_flat CONFIG=0`` gave the server lane 412,787 cells, 35,140 flops, 118
macros, worst setup slack +94.9 ps, total 0 (in the Zstandard decoder), and ``CONFIG=1`` the
bring-up lane 384,654 cells, 31,247 flops, 112 macros, worst setup slack +83.5 ps, total 0,
from the bit buffer's window register (``u_bitbuf.win_q``) into the decode loop's entry valid
(``u_decode.ent_vld_q``). Paths and macros: ``doc/units/zstd_decoder.rst``, "Synthesis of the
lane with the compressed-block decoder". On this release's RTL (``make synth
SYNTH_TOP=amp_inf_lane_flat CONFIG=0``, with the 8-bit literal pairs, the LZ4 decoder and the
block decoder's registered requests) the server lane has 432,594 cells, 38,144 flops and the
same 118 macros, worst setup slack +23.5 ps, total 0, from the bit buffer's window register
(``u_bitbuf.win_q``) into the address of the litlen table macros (the loop's prefetch; with
the pairs alone +27.4 ps, 428,944 cells); the bring-up lane has not been synthesized on it.

Cycle cost: none in the decode loop (one literal/length symbol, with its distance or a paired
literal, a cycle); a beat reaches the window one cycle later than it reached the
ring's window before, once per beat and overlapped with the decoding of earlier bits. The
decode rate, measured by ``test_top_inflate_perf`` (``make test``; 200-cycle reads, server
16 KiB and bring-up 8 KiB streams of the mix), before and after these changes, in output
bytes a cycle:

=================================== ============== ==============
Streams, configuration, lanes busy  Before         After
=================================== ============== ==============
level 6, server, both lanes         3.142 per lane 3.142 per lane
level 6, server, one lane           3.76           3.759
level 6 fixed, server, both lanes   4.05 per lane  4.049 per lane
level 6 fixed, server, one lane     4.469          4.468
literal-heavy, server, both lanes   1.155 per lane 1.155 per lane
literal-heavy, server, one lane     1.176          1.177
level 6, bring-up, one lane         2.92           2.919
level 6 fixed, bring-up             3.382          3.389
literal-heavy, bring-up             1.117          1.117
=================================== ============== ==============

The target is 3 bytes a cycle per lane with both lanes busy (level 6, server). The "before"
figures were measured on this page's RTL before the changes (``test_top_inflate_perf``, all
six cases); the "after" column is from the release's ``make test`` on that RTL: the rates
are unchanged to within a few cycles a job. Both columns are before the present literal pairs
and second-level reads; the present figures are in the project's README.

Latency and throughput
----------------------

* Loop: one literal, two literals (the first of at most 9 bits, the second of at most 8), or
  one length-distance pair, per cycle; one more cycle for a litlen code longer than 9 bits,
  one more for a distance code longer than 6 bits (dynamic codes only).
* Block start: 3 cycles for the block header; a fixed block: 298 cycles of table fill unless
  the tables hold the fixed code (from an earlier block or job); a dynamic block: header and
  fill as in the sections above; about 4 cycles from the loop start to the first command.
* Stored data: 16 bytes a cycle (the chunk is the least of 16, the block's bytes left, the
  bytes in the window and the room, each first limited to 16 by a test of its high bits, so
  the stored advance has no wide compare). A stored block stops with ``OUT_OVERFLOW`` (at the offset of
  the first byte that does not fit) only when the room is 0 and a byte of the block is held;
  a source that ends there gives ``INPUT_END``, as in zlib.
* Command FIFO to the copy engine: 8 entries; the loop stops at 4 (the level is registered and
  two tokens can be in T1 and T2).

Cycles of the mix's sampled set
-------------------------------

Where a lane's cycles go on the specification's inflate case as ``make test`` runs it
(``test_top_inflate_perf_mix[sampled]``: a 16 KiB piece from each 64 KiB of the 512 KiB mix,
zlib level 6, one dynamic block a piece but the stored one, eight jobs on two queues, both
lanes, 200-cycle reads, 4 KiB read cap). Measured by a probe bound to each lane in that test's
simulation (same seed) that counts the controller's states and the decode loop's cycles per
job; the probe is not part of the repository. Columns: the piece's offset in the mix and its
bytes a literal/length symbol; the job's cycles from its check to its report; the cycles to
its first command and, of them, the read latency with the zlib header, the dynamic header and
the table fill; the decode loop's cycles that consumed a symbol (and of them those with a
literal pair), its litlen and distance second-level cycles and its other held cycles (FIFO
room, loop start and end of block); the job's end (trailer, copy engine drain, write done, read
drain, report). The stored piece's copy cycles are in brackets.

On the RTL before the present loop (a second literal of at most 6 bits, two extra cycles per
long litlen or distance code):

====== ====== ==== ====== ===== ==== ==== ==== ======= ===== ==== ==== ===== ====
Piece  B a    Lane Job    First Read Dyn. Fill Symbol  Pairs Lit. Dist Stall End
(KiB)  sym.               out   hdr  hdr       cycles        2nd  2nd
====== ====== ==== ====== ===== ==== ==== ==== ======= ===== ==== ==== ===== ====
0      5.27   0    3,632  443   215  60   161  2,939   167   38   154  11    51
240    4.92   0    3,845  438   215  58   158  3,135   196   24   202  8     42
416    4.74   0    4,095  515   215  89   204  3,230   224   154  146  11    43
336    4.71   0    4,763  722   215  159  341  3,377   99    452  158  9     49
496    1.38   0    12,689 619   215  114  283  11,892  0     52   64   23    43
160    stored 1    2,078  236   231            (1,799)                       44
80     4.67   1    5,007  773   218  161  387  3,354   155   740  96   5     43
256    1.07   1    16,064 586   215  77   287  15,333  0     68   28   5     48
====== ====== ==== ====== ===== ==== ==== ==== ======= ===== ==== ==== ===== ====

Over the eight jobs 52,173 cycles: the decode loop 45,708 (symbol cycles 43,260, litlen second
level 1,528, distance second level 848, other 72), start-up 4,278 (read latency and zlib header
1,739, dynamic headers 718, table fills 1,821), the stored copy 1,799, job ends 363, and 3 to 4
cycles a job of check, range request and block header; 5 cycles from a report to the lane's
next job. Lane 0 ran five jobs, from cycle 896 to 29,940; lane 1 three, to 24,059, and was then
idle: the test's 29,273 cycles from the first doorbell to the last record (2.239 B/cycle per
lane) are lane 0's.

Bound: 3 bytes a cycle per lane on 131,072 bytes is 21,845 cycles. With the two lanes exactly
balanced and no start-up at all, the decode loop alone took 22,854 cycles a lane: the target
needed more bytes per decode cycle before any overlap. The record and run pieces (1.07 and
1.38 bytes a symbol) held 27,225 of the 43,260 symbol cycles, with literal codes of 7 to 9
bits (14,286 and 9,050 of them 8 bits) that a second literal of 6 bits never paired, and the
second levels cost 2,376 cycles more. A second table set would hide nothing here: every
Huffman piece is one block, and the next block's header can only be parsed after the current
block's end-of-block code. Start-up is 440 to 770 cycles a dynamic job: 215 of read latency and
zlib header, then the header parse and the fill, one symbol a cycle.

With the present loop (a second literal of up to 8 bits after a root literal, one extra cycle
per second-level code), the same probe on the same test:

====== ====== ==== ====== ===== ==== ==== ==== ======= ===== ==== ==== ===== ====
Piece  B a    Lane Job    First Read Dyn. Fill Symbol  Pairs Lit. Dist Stall End
(KiB)  sym.               out   hdr  hdr       cycles        2nd  2nd
====== ====== ==== ====== ===== ==== ==== ==== ======= ===== ==== ==== ===== ====
0      5.27   0    3,473  443   215  60   161  2,868   238   19   77   19    51
240    4.92   0    3,670  438   215  58   158  3,066   265   12   101  14    43
416    4.74   0    3,877  515   215  89   204  3,158   296   77   73   14    44
336    4.71   0    4,301  722   215  159  341  3,214   262   226  79   14    50
160    stored 1    2,081  236   231            (1,802)                       44
80     4.67   1    4,447  770   215  161  387  3,212   297   370  48   7     44
256    1.07   1    8,724  586   215  77   287  8,011   7322  34   14   30    53
496    1.38   1    7,658  619   215  114  283  6,900   4992  26   32   41    44
====== ====== ==== ====== ===== ==== ==== ==== ======= ===== ==== ==== ===== ====

Over the eight jobs 38,231 cycles: the decode loop 31,756 (symbol cycles 30,429, second levels
764 and 424, other 139), start-up 4,275 and job ends 373 as before. The figure is 2.83 B/cycle
per lane (23,158 cycles; ``make test``, ``test_top_inflate_perf_mix[sampled]``, a pytest run):
the dispatch (each job to an idle lane, in the queue manager's order) puts the stored, record
and run pieces on lane 1, which ends at cycle 23,825 after 22,910 cycles of jobs, while lane 0
ends at 16,232 after 15,321. The jobs' 38,231 cycles balanced would be 19,116 a lane, under the
21,845 of the target; on lane 1 as dispatched the target needs about 1,300 fewer cycles: its
four start-ups take 2,211 cycles (876 of them read latency and header), the stored piece passes
at 9.1 bytes a cycle (its limit not analysed), and the record and run pieces keep 378 and 1,005
cycles of single literals (9-bit second codes, and the literals before a match). Not built: a
faster fill (two symbols a cycle), the next job's first read during the current job (the lane
takes a job only when idle), a 9-bit second literal (a 512-entry table read at nine bit counts).

Handshakes and hazards
----------------------

* Read DMA: the lane's ranges (the source, and the context record in front of it for a
  middle or last job) are requested in chunks (``amp_inf_rdreq``), ``rsp_ready`` from the bit
  buffer's registered free-slot count. Bytes after the stream's end are not needed: when the
  job ends before the last chunk's last beat arrived, the lane stops requesting, pulses
  ``abort`` and waits for ``idle`` before it reports.
* An ``rsp_err`` beat ends the job with ``RD_SLVERR``/``RD_DECERR`` (offset 0). It ends only
  its own chunk: later chunks still requested or in flight are cancelled with ``abort`` in
  the read drain, as for a job that ends early (section "Source reads and their cap").
* The loop's prefetched read is correct because the loop only advances when at least 9 valid
  bits stay beyond the symbol; at input end the bits beyond are not valid, and a symbol is only
  accepted when its ``total`` fits in ``avail``.
* The EOB stop waits for T1 and T2 to drain, so an error of an earlier symbol wins.
* Abort: the lane stops the loop, flushes the token stages, ends the write stream, aborts the
  read range, waits for ``idle`` and the write DMA's done, then reports ``ABORTED``.

Source reads and their cap (``amp_inf_rdreq``)
----------------------------------------------

A lane keeps only the reads it needs in flight, so that a lane that stalls (an output
back-pressured by the write DMA, a long table fill) holds few of the read DMA's IDs and
little of its reorder buffer. Each range the controller asks for is cut into chunks of ``K``
bytes (whole 8-beat bursts: ``amp_cfg_pkg::inf_rd_chunk_beats(Config)`` beats of ``D / 8``
bytes), counted from the range's start, so every chunk but the range's last is a whole number
of beats and the bit buffer sees the same beat stream as from one range. A chunk is requested
(``req_valid``) only while the lane's credit count is below the cap ``C =
amp_cfg_pkg::inf_rd_chunks(Config)``; a credit is taken at the request handshake and returned
when the lane takes the chunk's last beat (``rsp_last``, an error beat included). The bytes
requested and not yet taken by the lane are therefore at most ``C * K``. The range being requested
is held as the number of whole chunks left and the bytes of its partial last chunk (0 when it
has none), and the burst counts of both chunk kinds are registered when the range becomes
current (every chunk of a range has the range's offset in the 8-beat blocks, since ``K`` is a
whole number of blocks): a request's length and bursts are selects of registers and a request
only decrements the chunk count, with no 32-bit compare or subtract before the request.

The read DMA cuts each chunk at 8-beat aligned blocks (``D`` bytes: 256 server, 128 bring-up),
so a chunk at an unaligned address costs one AXI burst, and one ID, more than an aligned one.
The lane therefore also counts bursts: a chunk at address ``a`` of ``n`` bytes costs
``b = 1 + floor(((a mod D) + n - 1) / D)`` bursts (1 or 2 server, 4 or 5 bring-up for a whole
chunk), and it is requested only while the bursts of the chunks outstanding plus ``b`` stay
within the burst cap ``B = (C + 1) * K / D`` (the bursts of ``C`` aligned chunks plus one
chunk's worth: 17 server, 12 bring-up). The bursts are taken with the chunk's credit and
returned with it (at its last beat; a FIFO keeps each outstanding chunk's ``b``). So a lane
never has more than ``B`` of the read DMA's IDs in use for its chunks: two server lanes at most
34 of the 64 IDs whatever the source's alignment (before, unaligned chunks of two lanes could
take all 64). With an unaligned source a server lane keeps 8 chunks (2,048 bytes) in flight
instead of 16; a bring-up lane still keeps its 2. Asserted by ``amp_inf_rdreq_chk`` (the
outstanding bursts never exceed ``B``).

========== ========= ======= ================ ==============================================
Config     ``K``     ``C``   ``C * K`` bytes  Reason
========== ========= ======= ================ ==============================================
server     256       16      4,096            ``(C - 1) * K = 3,840`` bytes are always ahead
           (8 x 32)                           of the chunk being consumed: at 200-cycle reads
                                              19.2 bytes a cycle of source, above the copy
                                              engine's 16 bytes a cycle, so stored blocks and
                                              the context record pass at the output rate; 16
                                              of the read DMA's 64 IDs per lane
bring-up   512       2       1,024            the same bytes in flight; longer chunks because
           (32 x 16)                          the read DMA splits a range at 8-beat aligned
                                              blocks: a chunk at an unaligned source address
                                              costs one burst (one of the 4 IDs a bring-up
                                              requester may hold) more than its whole
                                              blocks, and with 8-beat chunks that halved the
                                              bytes per ID (literal-heavy inflate fell from
                                              1.106 to 0.878 bytes a cycle; with 32-beat
                                              chunks 1.046, a loss still listed in the
                                              known issues)
========== ========= ======= ================ ==============================================

While the job's reads drain (the job has ended before its source's last chunk), the lane takes
and drops the beats that still arrive: a chunk request that is still waiting for the read DMA
is then taken (the DMA frees an ID only when its beats leave), and the cancel (``abort``)
follows it. The cancel is left out only when the source's last beat itself was taken (no
chunk is then outstanding); an error beat, which also ends the bit buffer's input, does not
count as that end.

Rules (for a top-level test that counts each lane's outstanding reads; no such test yet):

* at no time does a lane have more than ``C`` chunk requests accepted whose last beat it has
  not taken, nor more than ``B`` AXI bursts (``arid`` values) for them in flight;
* chunk ``j`` of a range starts at byte ``j * K`` of the range and is ``K`` bytes long, the
  last one the rest;
* the controller's ranges pass through a one-entry queue: the source's range is accepted
  while the record's is still being requested (the record is consumed meanwhile), and becomes
  current when the record's last chunk is issued, so the record's chunks precede the source's;
* only the source's last chunk ends the input (``in_end``); the lane stops requesting when the
  job ends, fails or is aborted, and cancels what is in flight with ``abort``;
* no chunk is requested in the cycle that starts a job (the unit's clear): the range and
  credits then still hold the ended job's state, which a job that ended early leaves with
  bytes unrequested.

The inflate rate with the cap, against the uncapped lane (``make test``,
``test_top_inflate_perf``, both configurations) is in the project's README.

Far reads (Zstandard history past 32 KiB)
-----------------------------------------

The Zstandard executor reads history past the copy engine's 32 KiB back from the job's
destination through the same requester (``doc/units/zstd_decoder.rst``, "History past 32
KiB"). The read DMA returns a requester's ranges in request order, so a far read's beats come
after every source chunk requested before it; while the sequences wait on the far read the
bit buffer takes nothing, so those chunks could never be taken and the far read would never
return. ``amp_inf_rdreq`` therefore works in a far mode (``far_mode_i``, a level from the
executor, from a block's first far piece to the block's end):

* no new source chunk is requested (a request already raised is held until taken);
* every source beat that arrives is dropped (``rsp_drop_o``: the lane takes it with
  ``rsp_ready`` and gives it neither to the bit buffer nor to the capture buffer), so the
  outstanding chunks drain at a beat a cycle and return their credits;
* a far request (``far_valid_i``/``far_ready_o``: offset and length from the executor, the
  address ``dst + offset`` formed in a one-entry request register when it is taken) is
  issued once no source chunk is outstanding, with at most ``FarMax = B / (256 / D + 1)``
  far reads in flight (8 server, 4 bring-up), counted until their last beats are taken; a
  far read is at most 256 bytes, so at most ``256 / D + 1`` bursts (2 server, 3 bring-up),
  and the far reads in flight stay within the burst cap ``B``. With no source chunk
  outstanding their beats (``rsp_far_o``) are the next ones, in request order; they go to
  the executor, whose ready is the lane's ``rsp_ready`` for them. They take no chunk
  credit;
* when far mode ends with beats dropped, the source is requested again (the rewind) as a
  new range from the first byte the bit buffer did not take (kept as an address, advanced by
  a beat's bytes at each beat the bit buffer takes; every beat but the source's last is
  whole) to the source's end (kept when the range became current), once nothing is
  outstanding. Its chunks are cut from that address, so the bit buffer sees the same byte
  stream as without the far reads, and only its last beat ends the input. A dropped last
  beat does not end the input.

Far reads happen only in Zstandard and LZ4 jobs without ``flags.gather``, which have one
range (no context record), so the rewind never meets a queued range. An LZ4 job raises far
mode for each far match alone and lowers it after the match's last byte, so each far match
ends with a rewind (``doc/units/lz4_decoder.rst``); the requester's rules are the same. The lane drives the executor's
``far_ok_i`` from the descriptor's gather flag, which the path's gather table passes on: a far
read of a gather job would pass the lane's gather translator, which would translate the
destination range as a source range, so in a gather job a match past 32 KiB ends the job with
``ZSTD_HISTORY`` instead. The read drain at a job's end is unchanged (a far read
still in flight is cancelled by ``abort`` with the rest). ``amp_inf_far_chk`` asserts the
order rules (a far read issued only with no chunk outstanding, at most ``FarMax``, no source
request in far mode, the rewind only with nothing outstanding); ``amp_zstd_far_chk`` that a
far request reads only acknowledged bytes that the job has pushed, and is held until taken.

The acknowledged bytes come from the write DMA: ``amp_wr_if.ack_beats``, the beats of the
open command's bursts answered OKAY up to its first error response (``amp_wdma_resp``: a FIFO
of each burst's beat count, popped with its B, as the requester's B return in issue order). The lane registers
``acked = ack_beats * D / 8 - (dst_addr mod D / 8)`` (0 before the first B). The count starts
at the command's acceptance; the lane opens a job's write command only after the previous
job's done report, so it counts that job's bursts only. The copy engine opens the command
with the job's first output, and until then ``ack_beats`` still holds the previous job's
count, while the resolve stage may already take a far match of the job's first block (its
literals not yet pushed): so ``acked`` is 0 from the job's start until the lane has seen its
own command accepted (``wr_cmd_open_q``), and a far read never takes the previous job's
acknowledged bytes for its own.

Debug events
------------

``amp_inf_path`` registers per lane, each cycle, the fields of ``amp_pkg::amp_inf_lane_evt_t``
(``doc/units/debug_perf.rst`` counts them; ``doc/registers_map.rst``, PERF_SEL):

================ ==========================================================================
Field            Counts, per cycle
================ ==========================================================================
``bytes_in``     bytes on the read-requester data handshake (INF_BYTES_IN)
``bytes_out``    bytes on the write-requester data handshake (INF_BYTES_OUT)
``symbols``      literal/length symbols the decode loop consumed in the cycle: 1 for a
                 literal, 2 for a literal pair, 1 for a length (its distance symbol is not
                 counted), 1 for an end-of-block code (INF_SYMBOLS); 0 to 2. A symbol that
                 ends the job with an error is not counted
``block_end``    1 in one cycle per Deflate block that ends: the end-of-block code passes
                 T2, or the controller finds a stored block's bytes all passed (the cycle
                 after its last chunk, or after ``LEN``/``NLEN`` for an empty block)
                 (INF_BLOCKS); a block that ends in an error is not counted
``stall_decode`` 1 while the decode loop holds a valid entry that it would consume but the
                 command FIFO to the copy engine has no room (STALL SUB 6)
``stall_copy``   1 while the copy engine's write data is valid and not ready (STALL SUB 7)
================ ==========================================================================

A restored job's history load, replayed header and skips count no symbol and no block.

Block-boundary hold (``amp_dbg_blk_if.lane``, path port ``blk[i]``)
-------------------------------------------------------------------

While ``hold`` is 1, a lane that has ended a block (end-of-block code consumed, or a stored
block's last byte passed) and is not at the final block parses no next block header: the
controller waits in its block-header state. ``held`` is 1 while the lane is idle, or stands
there with every command of the ended block through the copy engine (command FIFO empty, copy
engine and checksum idle): every byte of the block is then in the history RAMs and has been
handed to the packer. The packer keeps a partial beat (and the beat before it) until the next
block's bytes or the job's end arrive, because every beat but the last of a write must be full
(``amp_wr_if``); those bytes reach the write DMA after the hold ends. A one-cycle ``step``
while ``held`` lets the lane parse one block header and decode that block; ``held`` falls in
the next cycle and rises again at the block's end. A ``step`` while the lane is idle or not
held is ignored. Dropping ``hold`` resumes the lane at once. The first block of a job starts
without a step (the job start is not a block end), and the final block's end leads to the
trailer and the job's end (idle, held). Holding changes only when the lane works, never what
it writes: the command stream to the copy engine is the same.

Stateful jobs
-------------

The flag encoding, the context record's layout, its checks and the resume points are in
``doc/descriptors.rst`` (sections "Stateful streams" and "Context record"). ``R = 34880`` is
the record's size, ``D`` the read and write beat width in bits.

Source stream of a job. A first job reads its source as today. A middle or last job requests
two ranges at its start, the whole record (``R`` bytes, a multiple of 64, so every beat of it
is full) and then its source; both pass through the bit buffer as one bit stream, in which the
source's bit 0 is at stream bit ``8 * R``. The lane drops ``rsp_last`` of the record's range
(``in_end`` comes only from the source's last chunk) and reads the record in order
(``amp_inf_restore``, a unit of the controller that drives the bit buffer and the command
path while the controller is in its restore state):

1. Header: 8 cycles of 64 window bits into the header registers, then one cycle of checks.
   A failing check aborts both ranges and ends the job with ``CTX_INVALID``: no command
   reaches the copy engine, so no write is issued.
2. Checksum and counts: the checksum unit is loaded with ``checksum`` (Adler-32 ``{s2, s1}``,
   or the CRC-32 register ``~checksum``); the stream's output count starts at ``out_total``.
3. History: the ``32768 - hist_valid`` bytes before the valid ones are skipped, then the
   ``hist_valid`` bytes go to the copy engine as history-only literal commands (16 bytes a
   cycle, written to the history RAMs, not to the destination or the checksum); the decode
   loop's history count (the ``DIST_TOO_FAR`` bound) counts them.
4. Resume 4: a skip to stream bit ``8 * 32832 + replay_lead_bits``, the dynamic header parsed
   from there by ``amp_inf_dyn_hdr`` and the tables filled as for any dynamic block (the
   header was valid when it was first parsed; a corrupt replay gives that header's error).
   Resume 3: the tables are filled with the fixed code unless they hold it.
5. A skip to the resume point, stream bit ``8 * (R - tail_bytes) + tail_lead_bits``; then the
   lane's state from ``resume``: the header parser (0), a block header (1), stored data with
   ``stored_left`` bytes left and BFINAL (2), the decode loop with BFINAL (3, 4), the trailer
   at a byte boundary (5). Decoding continues from the tail into the job's source.

A skip advances the bit buffer by up to 128 bits a cycle. Its length is set once, where the
pointer stands still (the record check, the history's end, the tables' end), as the target's
distance from the pointer (one 32-bit subtract; a target behind the pointer fails the record
with ``CTX_INVALID``), and counted down by each cycle's advance: the advance is the least of
the count, 128 and ``avail``, with no subtract of the pointer before it.

Source capture. Every beat that the bit buffer takes is also written, at its stream beat
index, into a capture buffer of 2 KiB (``amp_ram_2p``, ``16384 / D`` words of ``D`` bits).
When a dynamic header ends (``amp_inf_dyn_hdr`` done), the beats from the one that holds the
header's first bit to the one that holds its last are copied, one a cycle, into a replay
buffer of 1 KiB (``amp_ram_2p``, ``8192 / D`` words); a header spans at most ``4 + 563 * 8 / D``
beats, and the capture buffer, which takes at most one beat a cycle, overwrites a beat only
``16384 / D`` beats later, so the copy always reads beats that are still there. The lane keeps
the stream bit offset of the last resume point (at each block header, stored byte, decoded
symbol and trailer start) and of the current dynamic header's first bit.

Save. A first or middle job whose source ends at a resume point with an incomplete unit (the
states that give ``INPUT_END`` in a stateless job) stops there, without an error:

1. The commands already given drain through the copy engine, the end marker closes the
   destination write, and its done is awaited (as at every job's end).
2. Four writes through the copy engine's write requester (``doc/units/copy_engine.rst``,
   section "Context record"), each opened with its address and size and ended with its done:
   the history (``hist_valid`` bytes read back from the history RAMs, to ``ctx_addr + 32832 -
   hist_valid``); for resume 4 the replay buffer's beats (``replay_bytes``, to ``ctx_addr +
   32832``); the capture buffer's beats from the one that holds the resume point to the
   source's last (``tail_bytes``, to ``ctx_addr + R - tail_bytes``); the header (64 bytes, to
   ``ctx_addr``), last, so the record is open only once the rest is in memory. A write
   error (SLVERR or DECERR) on the history, replay or tail write closes the record: the
   header, whose write opens only after the done of every earlier write, is then written
   with ``open = 0`` and the owner fields alone, the job completes with that write's
   ``WR_SLVERR`` or ``WR_DECERR``, and the next middle or last job of the stream gets
   ``CTX_INVALID``. An error on the header write itself leaves the header in memory as it
   was; the job still completes with ``WR_*``, which tells software that the stream is lost.
3. The read range is drained, and the result is reported with status 0,
   ``consumed = src_len`` and the bytes written to the destination.

A job that ends the stream, or fails, writes only the header with ``open = 0`` (not for
``CTX_INVALID`` or ``ABORTED``). A tail over 1024 bytes gives ``UNSUPPORTED`` (and the closed
header).

Order of the jobs of one stream. ``amp_inf_path`` holds back (``job.req_ready`` low) a middle
or last job whose ``ctx_addr`` equals that of a stateful job running on a lane, until that job
has reported; the record's writes have their write responses before the lane reports, so the
next job reads the saved record. Jobs of one stream may therefore run on either lane in turn.

Cycle costs, design bounds at one beat a cycle from the read DMA and the write DMA taking a
beat a cycle (``H = hist_valid``; the tests measure them):

* restore: ``8 + 1`` header cycles, ``2048`` cycles of history skip and load (16 bytes a
  cycle whatever ``H``), up to ``2 * 1024 / 16 = 128`` cycles of replay and tail skip, plus for
  resume 4 the dynamic header parse and table fill of ``doc/units/inflate_lane.rst`` above;
  about 2,200 cycles, plus the read latency of the record's first beat, when the record
  arrives at a beat a cycle. Under the lane's read cap (section "Source reads and their cap")
  the record arrives at about ``C * K`` bytes per read latency: at 200-cycle reads about
  ``34880 / 1024 * 200 = 6,800`` cycles, which then bounds the restore;
* save: ``ceil(H / 16)`` cycles of history read-back (at most 2048); for the replay and the
  tail ``D / 128 + 2`` cycles per beat of ``D`` bits (a buffer read, its load, one command per
  16 bytes: at most 128 cycles each, server and bring-up alike), 4 header cycles, plus four
  write-response latencies (the writes are sequential); about 2,300 cycles plus four write
  latencies.

Measured (``make test``, ``test_top_inflate_state_figure``: a middle job, 32,768 history
bytes, 200-cycle memory, server configuration), with the read cap: restore 8,097 cycles
(resume 3, fixed block) and 8,319 (resume 4, dynamic), against 2,647 and 3,083 before the
cap; the "save" figure 11,875 and 12,332 cycles (6,422 and 7,090 before). The test's save
window runs from the middle job's first record write to the last record write's response
of the whole stream, so it also holds the last job's restore and its closing header write:
the save figure rose by the same 5,450 cycles as the restore. The save alone (history,
replay, tail and header writes of the middle job) is therefore about 6,422 - 2,647 = 3,800
cycles before the cap less the last job's header write, near the bound of about 2,300
plus four write latencies; it is not measured on its own.

Verification status
-------------------

What was run on this RTL is listed in the project's known-issues list and test plan; the unit
tests are written from this page, not from the RTL.

Reset: every register that steers a sequence is reset synchronously: besides the state
machines, the restore's next step, skip kind and history count (``amp_inf_restore``), the
header parser's field counter, extra length and flags (``amp_inf_hdr``), the context unit's
copy counters, save sequencer counters and open flag (``amp_inf_ctx``) and the table fill's
width step and group walk (``amp_inf_fill``). Datapath registers (addresses, checksums, data)
load before use and are not reset. The stateful jobs' cycle costs above are
the design's bounds; the top-level stateful tests measure them (``make test``,
``test_top_inflate_state_figure``).
