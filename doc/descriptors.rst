Descriptors, rings and completion records
=========================================

All records are little-endian. ``rtl/pkg/amp_pkg.sv`` holds the same layouts as packed structs
(``amp_desc_t``, ``amp_cmpl_t``).

Rings and doorbells
-------------------

Each queue ``q`` is a ring of ``2**RING_SIZE`` descriptors of 64 bytes at ``RING_BASE``
(64-byte aligned) in host memory. Software writes descriptors at its tail index and then writes
the new tail index to ``QTAIL[q]`` (the doorbell). The queue manager fetches descriptors from its
head index up to the tail, and ``QHEAD[q]`` reads the index of the next descriptor it will
fetch. Indices count modulo the ring size; software keeps at most ``2**RING_SIZE - 1``
descriptors posted. A doorbell that moves the tail by more than that is ignored and flagged in
the queue's status.

Reuse of a ring slot. Software may write a new descriptor into a ring slot once the completion
record of the descriptor it held has been written (the record's flags byte has bit 7 set), or,
after an abort, once ``QSTATUS.ABORTED`` is set; the job's source, destination and context
buffers may be reused at the same point. ``QHEAD`` passing the slot is not enough: the head
moves when the fetch is issued, before the descriptor has been read from memory, and moves back
to the first descriptor not read after a fetch error (the descriptor is then read again once
the fault is cleared). While a queue drains or aborts, a ``QTAIL`` write that moves the tail
is dropped and sets ``QSTATUS.DB_DROP``.

Descriptor (64 bytes)
---------------------

====== ===== ============== ===========================================================
Offset Bytes Field          Meaning
====== ===== ============== ===========================================================
0      1     opcode         0 nop, 1 compress, 2 decompress
1      1     format         0 raw Deflate, 1 zlib, 2 gzip, 3 Zstandard frames (decompress
                            only, section "Zstandard frames"), 4 LZ4 block (decompress
                            only, section "LZ4 blocks")
2      1     level          compress: 0 fast (greedy), 1 default (one-position lazy)
3      1     huff           compress: 0 stored, 1 fixed, 2 dynamic, 3 auto (cheapest)
4      1     lanes          compress: match-search lanes, 1 to the configuration's count;
                            0 means all
5      1     flags          bit 0 first, bit 1 last, bit 4 middle (stateful streams, see
                            below), bit 2 gather, bit 3 irq (send the queue's MSI after
                            the completion record)
6      2     prime_len      compress: dictionary priming bytes per segment, 0 to 32768
8      8     src_addr       source buffer, or the gather list when flags.gather is set
16     4     src_len        source bytes (the sum of the gather list's lengths)
20     4     dst_cap        destination capacity in bytes
24     8     dst_addr       destination buffer
32     8     cmpl_addr      completion record address, 32-byte aligned
40     8     ctx_addr       context record of a stateful job, 64-byte aligned
48     4     job_id         software tag, returned in the completion record
52     2     gather_count   gather-list entries when flags.gather is set
54     10    reserved       must be zero
====== ===== ============== ===========================================================

A nop carries only opcode, flags, cmpl_addr and job_id. It is a fence in both directions: it
completes after every earlier job of its queue has completed, and no later job of its queue is
dispatched to an engine (and so reads its source) before the nop's completion record has been
issued. Its record's stamps measure the queue's latency from the doorbell to the completion
write.

Jobs of a queue are dispatched in order within each path (compress, inflate), except that a
compress job of one segment may start before an earlier multi-segment job of its queue that waits
for a job-table entry; a job may also start before an earlier job of its queue that waits for the
other path (records stay in order; under ``HALT_JOB`` its record waits for the earlier job's
step).

Address fields use 48 bits; bits 63..48 must be zero.

Gather list
-----------

With ``flags.gather`` set, ``src_addr`` is the address of a gather list of ``gather_count``
entries (1 to 65535) of 16 bytes each, read in order:

====== ===== ========== =============================================================
Offset Bytes Field      Meaning
====== ===== ========== =============================================================
0      8     address    first byte of the element, any alignment; bits 63..48 zero
8      4     length     bytes of the element, any value, 0 included
12     4     reserved   not read by this release; software writes zero
====== ===== ========== =============================================================

The source of the job is the elements' bytes in list order: elements of length 0 add no bytes,
and logical offset 0 is the first byte of the first element that has any. ``src_len`` is the
number of source bytes the job uses and must not exceed the sum of the lengths; entries past the
last byte used are ignored (they may be read). The list itself may have any byte alignment and
may lie anywhere the block can read; it and the elements are read while the job runs, so
software must not change them before the job's completion record. Compress and decompress,
multi-segment compress jobs and the jobs of a stateful stream (each with a list of its own part
of the stream) take gather lists; the output is byte for byte that of the same job on the same
bytes stored contiguously. How the read DMA's requesters walk the list is in
``doc/units/gather.rst``.

A gather job ends with an error:

* ``BAD_LENGTH`` (descriptor check): ``gather_count`` is 0;
* ``RD_SLVERR`` or ``RD_DECERR``: a read of the list entries that the job uses, or of an
  element's bytes, answered with that response (a read error on entries past the last byte
  used is ignored with them);
* ``GATHER_LIST``: the job reads past the end of the list's elements (the lengths sum to less
  than the bytes read), or an entry that the job reaches has address bits 63..48 set.

Stateful streams
----------------

A decompress stream may be split into jobs, each with a part of the source, that share one
context record at ``ctx_addr`` (section "Context record" below). The flags mark the job:

=========================== ========================================================
flags bits 4, 1, 0          job
(middle, last, first)
=========================== ========================================================
0, 0, 0 or 0, 1, 1          stateless: the whole stream in one job, no context record
                            (as in every earlier release)
0, 0, 1                     first job of a stream: writes the record, reads none
1, 0, 0                     middle job: reads the record, writes it
0, 1, 0                     last job: reads the record, checks the trailer, closes the
                            record
1, x, 1 or 1, 1, x          ``BAD_FLAGS``
=========================== ========================================================

The jobs of one stream are posted in order on one queue; the engine runs them in that order,
on either inflate lane: a middle or last job whose ``ctx_addr`` is the record of a job still
running waits for that job's end before it starts. Compress has no stateful mode: a compress
job with exactly one of first and last completes with ``UNSUPPORTED``; the middle bit on a
compress job or a nop is ``BAD_FLAGS``.

A first or middle job whose source ends inside the stream (before the end of the final block,
or inside the zlib or gzip trailer) is not an error: it writes all the output it could decode,
saves the stream's state in the record and completes with status 0, ``consumed = src_len``.
A job of any kind that reaches the end of the stream (the trailer checked) completes as a
stateless job does and closes the record. The last job checks the trailer: Adler-32 (zlib),
CRC-32 and ``ISIZE`` (gzip) over the output of the whole stream; its source ending inside the
stream gives ``INPUT_END``.

Completion record of a stateful job: ``consumed``, ``produced`` and the bit offsets count this
job's source and destination only (an error in source bits that an earlier job passed on
through the record reports offset 0); ``checksum`` is the running checksum of the whole
stream's output so far.

Zstandard frames
----------------

A decompress job with ``format = 3`` takes a source of one or more Zstandard frames and
skippable frames, back to back, as "Zstandard Compression Format" (version 0.4.3, sections
"Zstandard frames" and "Skippable frames") defines them, and writes the content of every
Zstandard frame, in order, to the destination. Skippable frames (magic ``0x184D2A50`` to
``0x184D2A5F``) are passed over. The job ends at the end of the source: ``consumed`` is
``src_len`` when every frame is complete. It runs on either inflate lane, statelessly only. The
limits of this block:

* window: a frame whose window size (``Window_Descriptor``, or the frame content size of a
  single-segment frame) is over 8 MiB ends the job with ``ZSTD_WINDOW``; history beyond the
  lane's 32 KiB is read back from the job's own destination;
* dictionaries: a ``Dictionary_ID`` other than 0 ends the job with ``ZSTD_DICT``;
* block maximum: a block whose ``Block_Size`` (or, for an RLE block, regenerated size) is over
  ``min(Window_Size, 131072)`` is ``ZSTD_BLOCK_SIZE``;
* compressed blocks: decoded whole (literals section, sequences section, sequence execution,
  ``doc/units/zstd_decoder.rst``, section "Compressed blocks"); a match whose offset reaches
  back more than 32 KiB (the lane's on-chip history) reads its bytes back from the
  destination, except in a gather job, where it ends the job with ``ZSTD_HISTORY``
  (``0x52``) before any byte of that sequence is written;
* content checksum: when the frame header's ``Content_Checksum_flag`` is set, the 4-byte
  checksum after the last block is checked against the low 32 bits of XXH64 (seed 0) of the
  frame's content; the record's ``checksum`` holds that value of the last frame whether or not
  the frame carries one.

Rules of the frame walk that the tables below rely on:

* Fields are judged in stream order, each when all its bytes are in the source: a field that
  passes the source's end gives ``INPUT_END`` before its value is judged (an error of an earlier
  field still wins). The source ending exactly at a frame's end (after its last block, or its
  checksum field when it has one) or at a skippable frame's end is the job's end; 1 to 3 bytes
  left where a magic number would start give ``INPUT_END``.
* Frame header, in stream order: the reserved bit (``ZSTD_RESERVED``), the
  ``Window_Descriptor`` (``ZSTD_WINDOW``), the ``Dictionary_ID`` (``ZSTD_DICT``), and in a
  single-segment frame the ``Frame_Content_Size`` as the window (``ZSTD_WINDOW`` at that
  field). ``Unused_bit`` is not interpreted.
* Block header, in this order, all at the block header: ``Block_Type`` 3
  (``ZSTD_BLOCK_TYPE``); ``Block_Size`` over the block maximum (``ZSTD_BLOCK_SIZE``); then, for
  raw and RLE blocks, ``Block_Size`` over the destination's room left (``OUT_OVERFLOW``):
  nothing of that block is written. A raw block cut by the source's end writes its bytes that
  are in the source, then ``INPUT_END``.
* A compressed block is decoded only when all its ``Block_Size`` bytes are in the source
  (else ``INPUT_END``, nothing of the block written). Its literals are decoded whole before
  any sequence runs; each sequence is checked (literals past the section, its offset, the
  block maximum, the history limit of this build, the room) and executed before the next, so
  a sequence with a bad field writes nothing and those before it stay written; the room
  (``OUT_OVERFLOW`` at the block header) is judged per sequence and for the block's last
  literals; the sequence bitstream's end is checked after the last sequence, before the
  block's last literals. A sequence whose fields, or the state update that gives its states,
  pass the bitstream's start is not executed: ``ZSTD_SEQ_STREAM`` there. Bytes after a
  sequences section of 0 sequences are passed over.
* The content size (``ZSTD_CONTENT_SIZE``) is judged after the frame's last block has been
  regenerated, before its checksum field; errors inside the last block come first.
* ``consumed`` of a failed job is ``err_bit_offset / 8``, as for Deflate. The record's
  ``checksum`` is that of the last Zstandard frame whose content was complete (all its blocks
  regenerated), also when a later frame fails; ``0x51D8E999`` (the low 32 bits of XXH64 of no
  bytes) when no frame's content was complete (a job of skippable frames only, or an error in
  the first frame).

Errors of Zstandard jobs. The offset field counts bits from bit 0 of the first source byte as
for Deflate; here it is always eight times the byte offset of the first byte of the field
named (for a bitstream, of its first byte in memory). The first error in stream order is
reported; the output written before it stays written (``produced`` counts it).

====== =================== =============================================== ===================
Code   Name                Condition                                        Offset: first byte
                                                                            of
====== =================== =============================================== ===================
0x40   ZSTD_MAGIC          a frame does not start with ``0xFD2FB528`` or a  the magic number
                           skippable magic
0x41   ZSTD_RESERVED       frame header descriptor bit 3 set                the descriptor byte
0x42   ZSTD_WINDOW         window size over 8 MiB                           the window
                                                                            descriptor, or the
                                                                            content size field
0x43   ZSTD_DICT           ``Dictionary_ID`` other than 0                   the dictionary id
0x44   ZSTD_BLOCK_TYPE     ``Block_Type`` 3 (reserved)                      the block header
0x45   ZSTD_BLOCK_SIZE     block over the block maximum, or a compressed    the block header
                           block's sections larger than its ``Block_Size``
0x46   ZSTD_LITERALS       literals section header: sizes over the block    the literals
                           maximum or past the block, a four-stream jump    section header
                           table past the section
0x47   ZSTD_HUF_TREE       Huffman tree description: weights that do not   the tree
                           form a complete code, a maximum code length      description
                           over 11, an FSE-coded weight stream that does
                           not end exactly, an FSE-coded weight stream
                           too short for its two initial states
0x48   ZSTD_HUF_STREAM     a Huffman literal stream that does not end on    the stream
                           its padding with its regenerated count
0x49   ZSTD_TREELESS       treeless literals (type 3) with no earlier       the literals
                           Huffman table in the frame                       section header
0x4A   ZSTD_FSE_TABLE      an FSE table description: accuracy log over the  the table
                           format's maximum, counts past the table,         description
                           a description past the block, an RLE symbol
                           above its code's largest
0x4B   ZSTD_SEQ_HEADER     sequences section header: reserved bits set, a   the sequences
                           repeat mode with no earlier table                section header
0x4C   ZSTD_SEQ_STREAM     the sequence bitstream: no padding bit in its    the bitstream
                           last byte, or bits left or missing after the
                           last sequence
0x4D   ZSTD_LIT_OVERRUN    sequences' literal lengths past the literals    the bitstream
0x4E   ZSTD_OFFSET         a match offset before the frame's first byte or  the bitstream
                           past the window
0x4F   ZSTD_BLOCK_OUTPUT   a block that regenerates more than the block     the block header
                           maximum
0x50   ZSTD_CHECKSUM       content checksum mismatch                        the checksum field
0x51   ZSTD_CONTENT_SIZE   the frame's content differs from its            the frame's last
                           ``Frame_Content_Size``                           block header
0x52   ZSTD_HISTORY        a match offset past the lane's 32 KiB history   the bitstream
                           in a gather job (valid in the format; a limit
                           of this build)
0x33   INPUT_END           the source ends inside a frame                   ``src_len``
0x19   OUT_OVERFLOW        output would pass ``dst_cap``                    the block header
====== =================== =============================================== ===================

LZ4 blocks
----------

A decompress job with ``format = 4`` takes a source of one LZ4 block, as "LZ4 Block Format
Description" (section "Compressed block format") defines it: ``src_len`` is the block's
compressed size and ``dst_cap`` a bound of its decompressed size. The job writes the block's
decompressed bytes to the destination. It runs on either inflate lane, statelessly only; there
is no dictionary, so a match copies only bytes that the job itself has written.

* Sequences are decoded in order: the token, the literal length's extra bytes (while they are
  255), the literals, the 2-byte little-endian offset, the match length's extra bytes. The
  block's last sequence holds literals only: a source that ends right after a sequence's
  literals ends the job with status 0 and ``consumed = src_len``. A source of the single byte
  0 is an empty block (``produced`` 0).
* A source that ends inside a sequence (inside its length bytes, its literals or its offset
  field), or right after a match (a block must end with literals), ends the job with
  ``INPUT_END`` at ``8 * src_len``; the literals of a run that the source cuts are written as
  far as the source holds them.
* An offset of 0, or one larger than the bytes that the job has written before the match, ends
  the job with ``LZ4_OFFSET`` (``0x60``) at the offset field; nothing of that match is written.
* Room: a literal run longer than the destination's room left ends the job with
  ``OUT_OVERFLOW`` at the sequence's token, and a match longer than the room left with
  ``OUT_OVERFLOW`` at its offset field; nothing of that run or match is written. Lengths are
  counted to ``2**32 - 1`` and held there, so a length past it is also ``OUT_OVERFLOW``.
* A match whose offset reaches back more than 32 KiB (the lane's on-chip history) reads its
  bytes back from the destination, as a Zstandard far match does, except in a gather job,
  where it ends the job with ``LZ4_HISTORY`` (``0x61``) at the offset field before any byte of
  the match is written.
* Fields are judged in stream order, each once all its bytes are in the source: a literal run
  longer than the room gives ``OUT_OVERFLOW`` at its token also when the source cuts it; the
  offset (``LZ4_OFFSET``, then ``LZ4_HISTORY``; in a gather job an offset past the bytes
  written is ``LZ4_OFFSET``) is judged before the match length's extra bytes are read, and
  the match's room once its length is complete (a source that ends inside those bytes gives
  ``INPUT_END``).
* A ``SLVERR`` or ``DECERR`` on a far read-back ends the job with ``RD_SLVERR`` or
  ``RD_DECERR`` at the match's offset field (a source read error is at offset 0).
* The format's end-of-block conditions 2 and 3 (the last 5 bytes are literals; the last match
  starts at least 12 bytes before the block's end) are not checked: a block that breaks them
  decodes as its sequences say.
* ``consumed`` of a failed job is ``err_bit_offset / 8``; the output written before the first
  error stays written (``produced`` counts it), and a destination write error follows "First
  error" below. The record's ``checksum`` is the CRC-32 of the output, as for raw Deflate.

Errors of LZ4 jobs (offsets count bits from bit 0 of the first source byte; here always eight
times the byte offset of the field named):

====== =================== =============================================== ===================
Code   Name                Condition                                        Offset: first byte
                                                                            of
====== =================== =============================================== ===================
0x60   LZ4_OFFSET          a match offset of 0, or past the bytes the job  the offset field
                           has written
0x61   LZ4_HISTORY         a match offset past the lane's 32 KiB history   the offset field
                           in a gather job (valid in the format; a limit
                           of this build)
0x33   INPUT_END           the source ends inside a sequence or right       ``src_len``
                           after a match
0x19   OUT_OVERFLOW        a literal run or a match longer than the         the token (a run),
                           destination's room left                          the offset field
                                                                            (a match)
====== =================== =============================================== ===================

Descriptor checks
-----------------

The queue manager checks each descriptor before dispatch. A failing descriptor completes at
once with the first matching code below and the queue goes on with the next descriptor.

=========================== ================================================================
Code                        Condition
=========================== ================================================================
``0x01 BAD_OPCODE``         opcode above 2
``0x02 BAD_FORMAT``         format above 4
``0x03 BAD_LEVEL``          compress: level above 1
``0x04 BAD_HUFF``           compress: huff above 3
``0x05 BAD_LANES``          compress: lanes above the configuration's lane count
``0x06 BAD_PRIME``          compress: prime_len above 32768, or above the window (bring-up)
``0x07 BAD_LENGTH``         decompress with src_len 0; src_len of 2**29 or more (compress
                            and decompress); a job with flags.gather and gather_count 0
``0x08 BAD_ADDR``           address bits 63..48 set; cmpl_addr not 32-byte aligned; ctx_addr
                            not 64-byte aligned, or its bits 63..48 set, for a job with
                            exactly one of first, last and middle
``0x09 BAD_FLAGS``          undefined flag bits (bits 7..5), the middle bit with first or
                            last, the middle bit on a compress job or a nop, or reserved
                            bytes not zero
``0x0A UNSUPPORTED``        a defined feature that this build does not implement yet: first
                            or last alone on a compress job; format 3 or 4 on a compress job;
                            format 3 or 4 with exactly one of first, last and middle
                            (stateful Zstandard or LZ4)
=========================== ================================================================

A descriptor whose cmpl_addr itself is unusable cannot report: the queue stops, its status shows
the fault, and the error interrupt is raised.

Completion record (32 bytes)
----------------------------

====== ===== ================ =========================================================
Offset Bytes Field            Meaning
====== ===== ================ =========================================================
0      1     status           0 success, 1 error
1      1     err_code         error code (table below), 0 on success
2      1     queue            queue index
3      1     flags            bit 7 set in every record the block writes
4      4     job_id           from the descriptor
8      4     consumed         source bytes consumed
12     4     produced         destination bytes written (after a write error, those before
                              the first failed burst)
16     4     checksum         compress: Adler-32 (zlib) or CRC-32 (raw, gzip) of the source
                              (not specified after an error or an abort); decompress: the
                              same of the output; Zstandard: the low 32 bits of XXH64 (seed
                              0) of the content of the job's last frame; LZ4 block: CRC-32 of
                              the output
20     4     err_bit_offset   decompress errors: bit offset in the source (table below)
24     4     start_stamp      core cycle counter when the doorbell that posted it was
                              seen; while 4 doorbells of the queue wait for their
                              descriptors' fetch, a later doorbell takes the newest one's
                              stamp (the latency reads longer)
28     4     end_stamp        core cycle counter when the record write was issued
====== ===== ================ =========================================================

The record is written only after the write responses of all of the job's data writes have
returned; the queue's MSI (when enabled and requested) is written after the record's response.
Records of one queue are written in descriptor order.

The block writes only inside ``[dst_addr, dst_addr + dst_cap)``. The output is the first
``produced`` bytes; past them the buffer holds what the job left there: nothing for a
one-segment job, and for a compress job split into segments on several lanes the staged copies
of its later segments (staged in the destination and moved into place,
``doc/units/segment_scheduler.rst``), so software must not expect the space past ``produced``
untouched after such a job. After a destination write error, bursts issued after the failed
one may have been written past ``produced``. After an error or an abort, what a compress job
leaves in ``[dst_addr, dst_addr + dst_cap)`` is not specified.

Error codes
-----------

Bit offsets count from bit 0 of the first source byte, bits numbered least significant first
within a byte (the Deflate bit order). Where the table says "the symbol", the offset is that of
the symbol's first bit.

====== =================== ======================================= ==========================
Code   Name                Condition (zlib's message, where one)    Bit offset reported
====== =================== ======================================= ==========================
0x10   RD_SLVERR           RRESP SLVERR on a source read (or a      0; for a Zstandard far
                           read of the gather list)                 read-back, the block
                                                                    header
0x11   RD_DECERR           RRESP DECERR on a source read (or a      0; for a Zstandard far
                           read of the gather list)                 read-back, the block
                                                                    header
0x12   WR_SLVERR           BRESP SLVERR on a destination write      0
                           (first error: below)
0x13   WR_DECERR           BRESP DECERR on a destination write      0
                           (first error: below)
0x14   GATHER_LIST         gather job: a read past the end of the   0
                           list's elements, or an entry address
                           with bits 63..48 set (section "Gather
                           list")
0x18   ABORTED             queue abort while the job ran            0
0x19   OUT_OVERFLOW        output would pass dst_cap (Deflate       decompress: the symbol
                           decompress: the bytes of the symbol
                           that fit are written, produced =
                           dst_cap; compress: a destination
                           write error of the same segment comes
                           first, and of a job of several
                           segments the lowest segment's error
                           is reported)
0x20   HDR_CHECK           "incorrect header check": zlib FCHECK,   0
                           or gzip magic bytes wrong
0x21   HDR_METHOD          "unknown compression method": CM != 8    0 (zlib), 16 (gzip)
0x22   HDR_WINDOW          "invalid window size": CINFO > 7         0
0x23   HDR_FLAGS           "unknown header flags set": gzip FLG     24
                           bits 5..7
0x24   HDR_CRC             "header crc mismatch": gzip FHCRC        the CRC16 field
0x25   HDR_DICT            zlib FDICT set (preset dictionary,       8
                           not supported)
0x26   BLOCK_TYPE          "invalid block type": BTYPE = 3          the block header
0x27   STORED_LEN          "invalid stored block lengths"           the LEN field
0x28   TOO_MANY_SYMS       "too many length or distance symbols":   the block header
                           HLIT > 29 or HDIST > 29
0x29   CL_SET              "invalid code lengths set"               the block header
0x2A   BL_REPEAT           "invalid bit length repeat"              the repeat symbol
0x2B   MISSING_EOB         "invalid code -- missing end-of-block"   the block header
0x2C   LITLEN_SET          "invalid literal/lengths set"            the block header
0x2D   DIST_SET            "invalid distances set"                  the block header
0x2E   LITLEN_CODE         "invalid literal/length code": 286,     the symbol
                           287, or a code absent from an
                           incomplete code
0x2F   DIST_CODE           "invalid distance code": 30, 31, or      the distance symbol
                           absent from an incomplete code
0x30   DIST_TOO_FAR        "invalid distance too far back"          the distance symbol
0x31   DATA_CHECK          "incorrect data check": Adler-32 or      the trailer field
                           CRC-32 trailer
0x32   LENGTH_CHECK        "incorrect length check": gzip ISIZE     the ISIZE field
0x33   INPUT_END           source ended before the final block or   8 * src_len
                           the trailer (stateless or last job)
0x34   CTX_INVALID         middle or last job: the context record   0
                           fails a check of section "Context
                           record" (corrupt, closed, or of another
                           queue or format); nothing is written
====== =================== ======================================= ==========================

Codes 0x01 to 0x0A are the descriptor checks above (offset 0), except ``UNSUPPORTED`` for a
Zstandard compressed block (section "Zstandard frames"), at the block header.

First error. A job reports the first error in stream order. A destination write error lies at
the destination offset ``X`` of the first failed burst's first byte and comes before every
error of the source whose output would lie at or after ``X``; a decompress job writes only
output decoded before its first stream error, so any failed write of the job comes first:
``WR_SLVERR`` or ``WR_DECERR`` is reported whatever the source holds after it, also when the
lane found that later error before the write response returned (it stops decoding at the
response). ``produced`` is then ``X`` (the failed burst and those after it are not counted;
after a failed write of a staged copy of a compress job's segment, which is not in place, the
bytes of the segments placed before it) and a decompress job's ``checksum`` is that of those
``X`` bytes (for a Zstandard job, the frame rule of section "Zstandard frames"; for a stateful
job, the stream's output before them). An abort is no stream error: an aborted job reports
``ABORTED`` also when one of its writes failed.

Inflate follows zlib's rules:
an incomplete literal/length or distance code is accepted only when it is a single code of
length 1, and an all-zero distance code is accepted (a block with no matches); bytes after the
end of a zlib stream or the gzip trailer are not an error and are not counted as consumed.

Context record
--------------

34,880 bytes (545 blocks of 64) at ``ctx_addr``, 64-byte aligned, little-endian, owned by the
engine from the doorbell of a stateful job to its completion record. Software allocates it and
needs to initialize nothing: a first job writes every field that a later job reads. The
save and restore sequences and their cycle costs are in ``doc/units/inflate_lane.rst``
(section "Stateful jobs") and ``doc/units/copy_engine.rst`` (section "Context record").

Header (bytes 0 to 63):

====== ===== ================== ===================================================================
Offset Bytes Field              Meaning
====== ===== ================== ===================================================================
0      4     magic              ``0x494E4643``
4      1     open               1: an open stream that the next middle or last job continues;
                                0: closed (the stream ended, a job of it failed)
5      1     format             the stream's format (descriptor byte 1)
6      1     queue              queue of the job that wrote the record
7      1     resume             where decoding continues: 0 stream header, 1 block header,
                                2 stored-block data, 3 fixed-Huffman block data, 4 dynamic-block
                                data, 5 trailer
8      1     block_flags        bit 0: BFINAL of the current block (resume 2 to 4)
9      1     reserved           zero
10     2     tail_bytes         bytes held in the tail field, 0 to 1024
12     2     tail_lead_bits     the resume point is bit ``tail_lead_bits`` of the tail field's
                                first byte (0 to 255, at most ``8 * tail_bytes``)
14     2     stored_left        resume 2: bytes of the stored block still to copy
16     2     replay_bytes       resume 4: bytes held in the replay field, 0 to 1024
18     2     replay_lead_bits   resume 4: the dynamic header (its first bit, HLIT) starts at
                                bit ``replay_lead_bits`` of the replay field (0 to 255)
20     4     hist_valid         history bytes held, ``min(32768, output so far)``
24     4     out_total          output bytes of the stream so far, modulo ``2**32`` (gzip
                                ``ISIZE``)
28     4     checksum           Adler-32 (zlib) or CRC-32 (raw, gzip) of the output so far, as a
                                completion record carries it
32     28    reserved           zero
60     4     check              bitwise NOT of the XOR of the 32-bit words at offsets 0 to 56
====== ===== ================== ===================================================================

Data fields:

====== ===== ================== ===================================================================
Offset Bytes Field              Meaning
====== ===== ================== ===================================================================
64     32768 history            the last ``hist_valid`` output bytes of the stream, oldest first,
                                ending at byte 32831 (the bytes before them are not written)
32832  1024  replay             resume 4: ``replay_bytes`` source bytes from byte 32832 that hold
                                the current block's dynamic header, from which the lookup tables
                                are built again
33856  1024  tail               the source bits not yet decoded: ``tail_bytes`` bytes ending at
                                byte 34879 (right-aligned), the first of them at bit
                                ``tail_lead_bits`` of byte ``34880 - tail_bytes``
====== ===== ================== ===================================================================

The tail holds every source bit from the resume point to the end of the job's source (with up
to one read beat of earlier bytes in front of it). The resume point is the start of the first
unit that the source does not complete:

* the stream header (resume 0): the stream's first bit (the zlib or gzip header is parsed again
  from the tail);
* a block header of 3 bits, a stored block's ``LEN``/``NLEN``, or a dynamic block's header
  (resume 1): the block header's first bit (BFINAL);
* stored data (resume 2): the next byte of the block;
* Huffman-coded data (resume 3, 4): the first bit of the first literal/length code not decoded
  (a length code and its distance code and extra bits are decoded as one unit);
* the trailer (resume 5): its first byte.

So a tail longer than 1024 bytes arises only from a stream header (gzip ``FEXTRA``, ``FNAME``,
``FCOMMENT``) of over about 1,000 bytes that a job's source does not complete: such a job
completes with ``UNSUPPORTED`` and closes the record. A dynamic header takes at most 563 bytes.

Checks of a middle or last job, before anything is decoded or written (any failing check
gives ``CTX_INVALID`` with offset 0, ``consumed`` and ``produced`` 0, and the job writes
neither its destination nor the record): ``magic``; ``open`` = 1; ``format`` = the descriptor's
format; ``queue`` = the job's queue; ``check``; ``resume`` <= 5; ``tail_bytes`` <= 1024 and
``tail_lead_bits`` <= ``8 * tail_bytes``; ``replay_bytes`` <= 1024 when ``resume`` = 4;
``hist_valid`` <= 32768. The history, replay and tail bytes are not covered by ``check``: a
corrupt history byte gives wrong output bytes (never a write outside the destination or a
hang), a corrupt replay or tail gives the error that such a source would give.

Writes of a stateful job at its end, after its destination writes have completed and before
its completion record: a job that saves writes the history, replay (resume 4), tail and
header fields, the header last; a job that reaches the end of the stream, or fails with any
code but ``CTX_INVALID`` and ``ABORTED``, writes the 64-byte header with ``open`` = 0 (a later
middle or last job then gets ``CTX_INVALID``). An aborted job writes no record.
