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
``seg``             ``amp_seg_if.dst``: the lane's segment command (huff, seg_len)
``tok``             ``amp_tok_if.dst #(W)``: tokens of the match-search lane
``lit``             ``amp_tok_if.dst #(W)``: literal tokens from the feeder (stored segments)
``blk_*``           block record to the encoder: ``blk_valid_o``, ``blk_ready_i``,
                    ``blk_seg_end_o`` (this block is the segment's last)
``row_*``           token rows to the encoder: ``row_valid_o``, ``row_ready_i``,
                    ``row_tok_o[W]``, ``row_count_o`` (0 to W), ``row_blk_end_o`` (last row of
                    a block), ``row_seg_end_o`` (last row of the segment)
``busy_o``          a segment is open
=================== ====================================================================

The token input is taken from ``tok`` for fixed (and, later, dynamic) segments and from ``lit``
for stored segments; the other input is held not ready.

Blocks and the last-block decision
----------------------------------

Block ``k`` of a segment is the tokens ``k * TB .. k * TB + TB - 1``; it fills half ``k mod 2``
from its first row, so every block starts at a half boundary and every block but the last fills
its half. The fixed block header carries BFINAL, which depends on whether the block is the
segment's last, and the encoder sends the header before the block's tokens. The buffer issues
the block record as soon as that is known:

* Block 0 of a segment with ``seg_len <= TB``: at the segment command: every token covers at least one
  byte, so the whole segment fits in one block. The tokens then go through to the encoder as they arrive (cut-through): this is
  the path of the 4 KiB latency target.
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
        written to the current half's RAM with its count and flags; the rest stays staged
read    the RAM row at the read pointer is read when the row count shows a row written in an
        earlier cycle (``amp_ram_2p`` returns the old word for a same-cycle read and write)
out     a two-entry output FIFO of rows, refilled ahead of use as in ``amp_fifo_ram``
======= ==================================================================================

Latency: a row written in cycle ``n`` is at the encoder input in cycle ``n + 2``. Tokens of a
partial row wait in the staging register until the row fills or its block ends.

Throughput: one beat of up to ``W`` tokens a cycle in, one row of ``W`` tokens a cycle out.
The writer stalls (``tok.ready`` low) only when both halves are full.

Handshakes and hazards
----------------------

* ``tok``/``lit``: AXI-style; a beat is taken only when the row it may complete can be written
  (row count below ``2 R``).
* The row counter counts written rows minus rows handed to the read stage; a row is read only
  in a cycle after its write, never in the cycle it is written.
* Block records go through a two-entry FIFO (at most one per half).
* A segment ends for the buffer when the row with ``row_seg_end_o`` has left the output FIFO;
  only then is the next segment command taken, so two segments' rows never share a half.

Histograms (not built)
----------------------

The literal/length (286 bins) and distance (30 bins) histograms of each block, updated with
``W`` tokens a cycle (8 in the server configuration) with same-bin updates of one cycle merged
before the increment, feed the Huffman table builder. They are not in this build; they will
sit on the write stage and be read by the table builder when a block closes.

RAMs and ASAP7 mapping
----------------------

Each half is one ``amp_ram_2p`` of ``R`` rows of ``W * 26 + CountW + 2`` bits (tokens, count,
block end, segment end): server 2048 x 214, bring-up 1024 x 109. With ``AMP_ASAP7_MACROS`` the
wrapper tiles them from ``fakeregfile_128x64``: 16 x 4 = 64 macros per half in the server
configuration (the wrapper's limit), 8 x 2 = 16 per half in bring-up. Two ports are needed
because a cut-through block is written and read in the same half at once.
