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
1      1     format         0 raw Deflate, 1 zlib, 2 gzip
2      1     level          compress: 0 fast (greedy), 1 default (one-position lazy)
3      1     huff           compress: 0 stored, 1 fixed, 2 dynamic, 3 auto (cheapest)
4      1     lanes          compress: match-search lanes, 1 to the configuration's count;
                            0 means all
5      1     flags          bit 0 first, bit 1 last (stateful streams), bit 2 gather,
                            bit 3 irq (send the queue's MSI after the completion record)
6      2     prime_len      compress: dictionary priming bytes per segment, 0 to 32768
8      8     src_addr       source buffer, or the gather list when flags.gather is set
16     4     src_len        source bytes (the sum of the gather list's lengths)
20     4     dst_cap        destination capacity in bytes
24     8     dst_addr       destination buffer
32     8     cmpl_addr      completion record address, 32-byte aligned
40     8     ctx_addr       context record of a stateful job (flags first/last), 64-byte aligned
48     4     job_id         software tag, returned in the completion record
52     2     gather_count   gather-list entries when flags.gather is set
54     10    reserved       must be zero
====== ===== ============== ===========================================================

A nop carries only opcode, flags, cmpl_addr and job_id. It is a fence in both directions: it
completes after every earlier job of its queue has completed, and no later job of its queue is
dispatched to an engine (and so reads its source) before the nop's completion record has been
issued. Its record's stamps measure the queue's latency from the doorbell to the completion
write.

Gather list: ``gather_count`` entries of 16 bytes at ``src_addr``: address (8 bytes), length
(4 bytes), reserved (4 bytes). Entries are read in order and their bytes form the source.

Address fields use 48 bits; bits 63..48 must be zero.

Descriptor checks
-----------------

The queue manager checks each descriptor before dispatch. A failing descriptor completes at
once with the first matching code below and the queue goes on with the next descriptor.

=========================== ================================================================
Code                        Condition
=========================== ================================================================
``0x01 BAD_OPCODE``         opcode above 2
``0x02 BAD_FORMAT``         format above 2
``0x03 BAD_LEVEL``          compress: level above 1
``0x04 BAD_HUFF``           compress: huff above 3
``0x05 BAD_LANES``          compress: lanes above the configuration's lane count
``0x06 BAD_PRIME``          compress: prime_len above 32768, or above the window (bring-up)
``0x07 BAD_LENGTH``         decompress with src_len 0; src_len of 2**29 or more
``0x08 BAD_ADDR``           address bits 63..48 set; cmpl_addr not 32-byte aligned; ctx_addr
                            not 64-byte aligned for a stateful job
``0x09 BAD_FLAGS``          undefined flag bits, or reserved bytes not zero
``0x0A UNSUPPORTED``        a defined feature that this build does not implement yet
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
12     4     produced         destination bytes written
16     4     checksum         compress: Adler-32 (zlib) or CRC-32 (raw, gzip) of the source;
                              decompress: the same of the output
20     4     err_bit_offset   decompress errors: bit offset in the source (table below)
24     4     start_stamp      core cycle counter when the doorbell was seen
28     4     end_stamp        core cycle counter when the record write was issued
====== ===== ================ =========================================================

The record is written only after the write responses of all of the job's data writes have
returned; the queue's MSI (when enabled and requested) is written after the record's response.
Records of one queue are written in descriptor order.

Error codes
-----------

Bit offsets count from bit 0 of the first source byte, bits numbered least significant first
within a byte (the Deflate bit order). Where the table says "the symbol", the offset is that of
the symbol's first bit.

====== =================== ======================================= ==========================
Code   Name                Condition (zlib's message, where one)    Bit offset reported
====== =================== ======================================= ==========================
0x10   RD_SLVERR           RRESP SLVERR on a source read            0
0x11   RD_DECERR           RRESP DECERR on a source read            0
0x12   WR_SLVERR           BRESP SLVERR on a destination write      0
0x13   WR_DECERR           BRESP DECERR on a destination write      0
0x18   ABORTED             queue abort while the job ran            0
0x19   OUT_OVERFLOW        output would pass dst_cap                decompress: the symbol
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
0x2E   LITLEN_CODE         "invalid literal/length code": 286, 287, the symbol
                           or a code absent from an incomplete code
0x2F   DIST_CODE           "invalid distance code": 30, 31, or      the distance symbol
                           absent from an incomplete code
0x30   DIST_TOO_FAR        "invalid distance too far back"          the distance symbol
0x31   DATA_CHECK          "incorrect data check": Adler-32 or      the trailer field
                           CRC-32 trailer
0x32   LENGTH_CHECK        "incorrect length check": gzip ISIZE     the ISIZE field
0x33   INPUT_END           source ended before the final block or   8 * src_len
                           the trailer
====== =================== ======================================= ==========================

Codes 0x01 to 0x0A are the descriptor checks above (offset 0). Inflate follows zlib's rules:
an incomplete literal/length or distance code is accepted only when it is a single code of
length 1, and an all-zero distance code is accepted (a block with no matches); bytes after the
end of a zlib stream or the gzip trailer are not an error and are not counted as consumed.

The context record of stateful jobs (history, bit position, checksum) is specified with the copy
engine (``doc/units/copy_engine.rst``).
