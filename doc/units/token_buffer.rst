Token buffer
============

``rtl/tokbuf/amp_tok_buf.sv`` sits between a lane's match-search unit and its encoder. It packs
the lane's tokens into rows of ``W`` tokens, holds them in two halves of ``TB`` tokens
(ping-pong: one half fills while the other is read), cuts the segment's token blocks at ``TB``
tokens as ``doc/compressed_output.rst`` requires, and tells the encoder, for each block, whether
it is the segment's last block before the encoder needs the block header.

Notation: ``W`` tokens per beat (8, 4), ``TB`` tokens per half (16384 server, 4096 bring-up),
``R = TB / W`` rows per half (2048, 1024), token width 26 bits (``amp_pkg::amp_tok_t``).

Interfaces
----------

=================== ====================================================================
Port                Meaning
=================== ====================================================================
``seg_*``           the lane's segment command: valid, ready, ``amp_seg_t`` (huff, seg_len)
``tok_*``           signals of ``amp_tok_if.dst #(W)``: tokens of the match-search lane
``lit_*``           signals of ``amp_tok_if.dst #(W)``: literal tokens from the feeder (stored
                    segments)
``blk_*``           block record to the encoder: ``blk_valid_o``, ``blk_ready_i``,
                    ``blk_seg_end_o`` (this block is the segment's last)
``row_*``           token rows to the encoder: ``row_valid_o``, ``row_ready_i``,
                    ``row_tok_o[W]``, ``row_count_o`` (0 to W), ``row_blk_end_o`` (last row of
                    a block), ``row_seg_end_o`` (last row of the segment)
``busy_o``          a segment is open
=================== ====================================================================

The ports are flat signals named after the interface they carry, so that the buffer can be
synthesized and timed alone; ``amp_cmp_path`` connects them to the interface instances. The
token input is taken from ``tok_*`` for fixed (and, later, dynamic) segments and from ``lit_*``
for stored segments; the other input is held not ready.

Blocks and the last-block decision
----------------------------------

Block ``k`` of a segment is the tokens ``k * TB .. k * TB + TB - 1``; it fills half ``k mod 2``
from its first row, so every block starts at a half boundary and every block but the last fills
its half. The fixed block header carries BFINAL, which depends on whether the block is the
segment's last, and the encoder sends the header before the block's tokens. The buffer issues
the block record as soon as that is known:

* Block 0 of a segment with ``seg_len <= TB``: at the segment command: every token covers at
  least one byte, so the whole segment fits in one block. The tokens then go through to the
  encoder as they arrive (cut-through): this is the path of the 4 KiB latency target.
* Any other block: when it closes. A block closes at its ``TB``-th token, and is then the last
  when no token follows it in the same beat and the bytes counted so far (``in_bytes``) reach
  ``seg_len`` or the beat has ``last``; or it closes at the segment end (the lane's ``last``
  beat), and is then the last. The encoder reads the block after its record; meanwhile the next
  block fills the other half.
* When the lane's ``last`` beat arrives after a block closed as not last (an input shortened by
  an abort or a read error), an empty last block is opened: one row with ``count = 0``.
* Stored segments use no block records (the encoder cuts stored blocks of 65535 bytes itself);
  their rows flow through both halves in turn.

Pipeline at 2 ns
----------------

======= ==================================================================================
Stage   Work
======= ==================================================================================
write   the beat's tokens join the 0 to ``W-1`` tokens left from earlier beats (a ``W``:1
        multiplexer per row position); a full row, or the last partial row of a block, is
        loaded into the write register with its count, flags and half; the rest stays
        staged
wram    the write register writes the row into its half's RAM (the RAM ports see registers
        only: every port fans out to all macros of a half)
choose  a row is chosen for reading when the row count shows one and the output FIFO has
        room for it and the rows in flight; the read register takes its address and half
rram    the read register reads the RAM (``amp_ram_2p``, data the next cycle)
out     a four-entry output FIFO of rows (two rows in the read stages, one row of margin),
        so one row a cycle flows without the encoder's ready in the read choice
======= ==================================================================================

Latency: a row completed in cycle ``n`` is at the encoder input in cycle ``n + 4``. Tokens of a
partial row wait in the staging register until the row fills or its block ends.

Throughput: one beat of up to ``W`` tokens a cycle in, one row of ``W`` tokens a cycle out.
The writer stalls (``tok_ready_o`` low) only when both halves are full.

Timing
------

Synthesis and pre-placement timing of the unit alone, server configuration, slow corner,
2 ns clock with 20% of the period as input and output delay (``syn/unit.sdc``), measured with

.. code-block:: text

   make synth SYNTH_TOP=amp_tok_buf CONFIG=0 \
     MACROS="fakeram7_128x64 fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32 fakeram7_256x34 \
     fakeram7_64x21 fakeram7_64x25 fakeram7_64x256 fakeram7_64x28 fakeregfile_128x64 \
     fakeregfile_32x46 fakeregfile_64x64"

worst setup slack +623.3 ps, no failing path (the 128 ``fakeregfile_128x64`` macros of the two
halves included). The worst path is the read address register, which drives every macro of a
half, back through its own load enable; before placement that net is not buffered.

Handshakes and hazards
----------------------

* ``tok_*``/``lit_*``: AXI-style; a beat is taken only when the row it may complete can be written
  (row count below ``2 R``).
* The row counter counts a row from its entry into the write register (end of cycle ``n``) to
  its choice for reading. The RAM write is at the end of cycle ``n + 1`` and the earliest read
  at the end of cycle ``n + 2``, so a row is never read in the cycle it is written. A slot
  freed by a read choice is written at the earliest two cycles later, after that read.
* Block records go through a two-entry FIFO (at most one per half).
* A segment ends for the buffer when the row with ``row_seg_end_o`` has left the output FIFO;
  only then is the next segment command taken, so two segments' rows never share a half.

Histograms
----------

``amp_tok_hist`` counts the literal/length (286 bins) and distance (30 bins) symbols of each
block into one of two sets (block ``k`` into set ``k mod 2``), ``W`` tokens a cycle from the
write stage (fixed segments only), with the tokens of one beat that fall in the same bin merged
into one increment. A set is cleared (end-of-block bin 1, others 0) when its block opens. Its
read port is for the Huffman table builder, which this build does not have; ``amp_cmp_path``
ties it off.

RAMs and ASAP7 mapping
----------------------

Each half is one ``amp_ram_2p`` of ``R`` rows of ``W * 26 + CountW + 2`` bits (tokens, count,
block end, segment end): server 2048 x 214, bring-up 1024 x 109. With ``AMP_ASAP7_MACROS`` the
wrapper tiles them from ``fakeregfile_128x64``: 16 x 4 = 64 macros per half in the server
configuration (the wrapper's limit), 8 x 2 = 16 per half in bring-up. Two ports are needed
because a cut-through block is written and read in the same half at once.
