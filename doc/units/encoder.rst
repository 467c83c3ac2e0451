Encoder and bit packer
======================

``rtl/enc/amp_encoder.sv`` turns one lane's token rows into the segment's compressed bytes, as
``doc/compressed_output.rst`` defines them, and writes them through the lane's write-DMA
requester. Submodules: ``amp_enc_seq`` (segment sequencer: headers, blocks, trailers),
``amp_enc_code`` (code and extra-bit look-up, one stage per step), ``amp_enc_merge`` (one level
of the bit-field merge tree) and ``amp_enc_pack`` (bit accumulator and output beats).

Notation: ``W`` tokens per row (8, 4), ``D`` AXI data width in bits (256, 128).

Interfaces
----------

====================== ==============================================================
Port                   Meaning
====================== ==============================================================
``seg_*``              segment command: valid, ready, ``amp_seg_t`` (format, level,
                       huff, first, last, seg_len, dst_addr, dst_cap)
``blk_*``, ``row_*``   block records and token rows from the token buffer
``trl_*``              trailer input: ``trl_valid_i``, ``trl_checksum_i`` (Adler-32 for
                       zlib, CRC-32 for gzip), ``trl_isize_i`` (source length modulo 2**32)
``wr_*``               signals of ``amp_wr_if.requester``, data width ``D``
``done_*``             segment result: ``done_valid_o``, ``done_ready_i``, ``done_err_o``,
                       ``done_bytes_o`` (bytes written, from the write DMA)
``busy_o``             a segment is open
====================== ==============================================================

The ports are flat signals named after the interface they carry (``wr_cmd_valid_o`` is
``cmd_valid`` of ``amp_wr_if``), so that the encoder can be synthesized and timed alone;
``amp_cmp_path`` connects them to the interface instances.

Sequencer
---------

For each segment command the sequencer opens the write (``cmd_addr = dst_addr``,
``cmd_cap = dst_cap``) and then issues, one a cycle, *groups* into the pipeline. A group has
``W`` slots; each slot is a token or a raw bit field of up to 32 bits (already in transmission
order); a group may ask for alignment to a byte boundary before it, and the last group of a
segment asks for the flush. The groups of a segment:

#. ``first`` and zlib: ``CMF FLG`` (``78 5E`` fast, ``78 9C`` default in the server
   configuration; ``48`` and its FCHECK in bring-up); ``first`` and gzip:
   ``1F 8B 08 00 00 00 00 00 XFL FF`` (XFL ``04`` fast, ``00`` default).
#. ``huff = fixed``, per block record: the 3-bit header (BFINAL = ``last`` and
   ``blk_seg_end``, BTYPE = 01); the block's rows, one row a cycle, until ``row_blk_end``; the
   end-of-block code (7 zero bits).
#. ``huff = stored``: blocks of ``min(65535, remaining)`` bytes from ``seg_len``: the 3-bit
   header (BFINAL = ``last`` and no bytes remain after the block), ``LEN`` and ``NLEN`` with
   byte alignment, then the bytes as 8-bit slots, a row a cycle. A row that crosses a
   65535-byte boundary is issued in two parts (slots outside the part have length 0) with the
   next header between them. With ``seg_len = 0`` the segment is one empty stored block.
#. Not ``last``: the empty stored block (header ``000``, alignment, ``00 00 FF FF``).
   ``last`` and zlib: alignment and the Adler-32, most significant byte first; ``last`` and
   gzip: alignment, the CRC-32 and ISIZE, least significant byte first. Both wait for
   ``trl_valid_i``.
#. The flush group (alignment and the end of the stream).

Then it waits for the write DMA's done and reports the segment result. A token-buffer row with
``row_seg_end`` ends the data of the segment in every case, so an input shortened by an abort
still ends the segment (its stored ``LEN`` then overstates the bytes; the job reports
ErrAborted).

Code look-up (Deflate spec., sections 3.2.5 and 3.2.6)
-------------------------------------------------

* Literal ``v``: 8 bits ``0x30 + v`` (``v < 144``) or 9 bits ``0x190 + v - 144``.
* Length ``L``: ``u = L - 3``; ``u < 8``: code ``257 + u``, no extra bits; ``L = 258``: code
  285, no extra bits; otherwise ``e = msb(u) - 2`` extra bits of value ``u mod 2**e`` and code
  ``257 + 4 e + (u >> e)``. Codes 257..279 are 7 bits (``code - 256``), 280..285 are 8 bits
  (``0xC0 + code - 280``).
* Distance ``d``: ``u = d - 1``; ``u < 4``: code ``u``, no extra bits; otherwise
  ``e = msb(u) - 1`` extra bits of value ``u mod 2**e`` and code ``2 e + (u >> e)``; 5 bits.
* Huffman codes are bit-reversed (wiring) so that the whole stream is packed least significant
  bit first. A match is at most 8 + 5 + 5 + 13 = 31 bits.

Pipeline at 2 ns
----------------

======== ==========================================================================
Stage    Work
======== ==========================================================================
seq      group register (tokens, or raw fields; slot range; align; flush)
code 1   per slot: leading-one position of ``L - 3`` and ``d - 1``, code numbers, extra
         values (masks); literal codes
code 2   per slot: fields joined into one bit field of up to 32 bits and its length
         (three shifts by at most 13)
merge    ``log2(W)`` levels (3 server, 2 bring-up): pairs joined, ``a | b << len_a``; level
         ``m`` shifts by at most ``32 * 2**(m-1)``
pack     accumulator: alignment, ``acc | group << fill``, one ``D``-bit beat out when more
         than ``D`` bits are held (so between groups it holds 1 to ``D`` bits)
out      four-entry output FIFO of beats; ``wr_dat_*`` come from its head
======== ==========================================================================

The whole pipeline advances together on one enable, high while the output FIFO holds at most
two beats; the sequencer issues a group only with that enable. A group holds at most
``W * 31 <= D - 8`` bits and the accumulator holds at most ``D`` bits between groups, so a
group never produces more than one beat; the flush (at most ``D`` bits rounded up to whole
bytes) is always a single beat.

Latency: a token row reaches the output FIFO ``5 + log2(W)`` cycles after the sequencer takes
it. Throughput: one row of ``W`` tokens a cycle (fixed) or ``W`` bytes a cycle (stored); each
block costs two extra cycles (header and end-of-block groups).

Timing
------

Synthesis and pre-placement timing of the unit alone, server configuration, slow corner,
2 ns clock with 20% of the period as input and output delay (``syn/unit.sdc``), measured with

.. code-block:: text

   make synth SYNTH_TOP=amp_encoder CONFIG=0 \
     MACROS="fakeram7_128x64 fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32 fakeram7_256x34 \
     fakeram7_64x21 fakeram7_64x25 fakeram7_64x256 fakeram7_64x28 fakeregfile_128x64 \
     fakeregfile_32x46 fakeregfile_64x64"

worst setup slack +754.9 ps, no failing path. The worst path runs from the token buffer's
``row_count_i`` through the stored-row arithmetic of the sequencer to ``row_ready_o``.

Handshakes and hazards
----------------------

* ``wr_*``: the command is issued before the first data beat and ``done`` is awaited before the
  segment result; commands of two segments never overlap.
* The accumulator keeps every bit above its fill level at zero (slot fields are masked to their
  lengths), so alignment pads with zeros without a mask.
* The flush emits the rest, rounded up to whole bytes, as the beat with ``dat_last``; since at
  least one bit is always held, the last beat has at least one byte.

RAMs
----

None: the output FIFO (4 x ``D + 7`` bits) and the pipeline registers are flops.
