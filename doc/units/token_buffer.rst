Token buffer
============

``rtl/tokbuf/amp_tok_buf.sv`` sits between a lane's match-search unit and its encoder. It packs
the lane's tokens into rows of ``W`` tokens, holds them in two halves of ``TB`` tokens
(ping-pong: one half fills while the other is read), cuts the segment's token blocks at ``TB``
tokens and at the segment's tail boundaries as ``doc/compressed_output.rst`` ("Blocks")
requires, and tells the encoder, for each block, whether
it is the segment's last block and how many source bytes it covers. For dynamic and auto
segments it counts each block's literal/length and distance histograms and streams them, once
the block has closed, to the Huffman table builder. Submodules: ``amp_tok_row_store`` (row
storage: packing, the two single-port halves, the read-out to the encoder), ``amp_tok_hist``
(histograms: counting, block lock, read-out), ``amp_tok_hist_slot`` (one sub-histogram RAM
with its read-modify-write pipeline) and ``amp_tok_tail`` (the tail boundaries of a segment
of a multi-segment job, below).

Notation: ``W`` tokens per beat (8, 4), ``TB`` tokens per half (16384 server, 4096 bring-up),
``R = TB / W`` rows per half (2048, 1024), token width 26 bits at the ports
(``amp_pkg::amp_tok_t``) and 24 bits in storage (below), ``K``
histogram bins a read-out beat (``amp_cfg_pkg::hist_bins_per_beat``, 8), ``NB = 40`` read-out
beats (316 bins in ``ceil(316 / K)`` beats).

Interfaces
----------

=================== ====================================================================
Port                Meaning
=================== ====================================================================
``seg``             ``amp_seg_if.dst``: the lane's segment command, ``amp_seg_t`` (huff,
                    seg_len; first and last for the tail boundaries)
``tok``             ``amp_tok_if.dst #(W)``: tokens of the match-search lane
``lit``             ``amp_tok_if.dst #(W)``: literal tokens from the feeder (stored
                    segments)
``rows``            ``amp_tok_row_if.src #(W)`` to the encoder: block records
                    (``blk_valid``, ``blk_ready``, ``blk_seg_end``: this block is the
                    segment's last, ``blk_bytes``: source bytes covered by the block's
                    tokens) and token rows (``row_valid``, ``row_ready``, ``row_tok[W]``,
                    ``row_count`` (0 to W), ``row_blk_end`` (last row of a block),
                    ``row_seg_end`` (last row of the segment)), two independent handshakes
``hist``            ``amp_hist_if.src #(K)``: histogram read-out of a closed dynamic or auto
                    block to the Huffman table builder
``dbg_blk``         ``amp_dbg_blk_if.lane``: block-boundary hold and step from the debug unit
                    (``amp_cmp_path`` port ``blk[l]``)
``win_hist``        ``amp_dbg_win_if.tgt``: debug window on the histograms
                    (``amp_cmp_path`` port ``win_hist[l]``)
``busy_o``          a segment is open
=================== ====================================================================

Every port but the clock, reset and ``busy_o`` is an interface port; ``amp_cmp_path``
connects them to the lane's interface instances. ``amp_tok_buf_flat`` gives each interface flat
ports named after its signals (``seg_valid_i``, ``seg_ready_o``, ``seg_i``; ``tok_*`` and
``lit_*``; ``blk_valid_o``, ``blk_ready_i``, ``blk_seg_end_o``, ``blk_bytes_o``;
``row_valid_o``, ``row_ready_i``, ``row_tok_o``, ``row_count_o``, ``row_blk_end_o``,
``row_seg_end_o``; ``hist_valid_o``,
``hist_ready_i``, ``hist_freq_o``, ``hist_last_o``, ``hist_mode_o``, ``hist_blk_first_o``,
``hist_blk_bytes_o``; ``dbg_hold_i``, ``dbg_step_i``, ``dbg_held_o``; ``win_req_valid_i``,
``win_req_ready_o``, ``win_req_addr_i``, ``win_rsp_valid_o``, ``win_rsp_err_o``,
``win_rsp_data_o``), so that the buffer can be synthesized and timed alone. The token input
is taken from ``tok`` for fixed, dynamic and auto segments and from ``lit`` for stored
segments; the other input is held not ready.

``rows.blk_bytes`` is the sum of the lengths of the block's tokens (1 for a literal, the length
for a match), so the encoder can re-read the bytes of a block chosen stored under auto. For the
cut-through block 0 of a fixed segment (below) the record leaves before the tokens and carries
``seg_len``.

Blocks and the last-block decision
----------------------------------

A block closes after its ``TB``-th token and, in a dynamic or auto segment of a job of two or
more segments, before the first token that starts at or after one of the segment's tail
boundaries (section "Tail boundaries" below); the last block holds the rest. A block's rows
follow the previous block's rows in the row storage, from the next pair of rows: the two halves
are one ring of ``2R`` rows. Until a segment's first short block (and in every fixed or stored
segment, and every job of one segment) each block but the last holds ``TB`` tokens, so block
``k`` fills half ``k mod 2`` from its first row, as ping-pong halves; after a short block the
next one starts in mid-half and may run on into the other half. A block of ``TB`` tokens and
the block before it always fit the ring together (a block takes at most ``R`` rows, a short
one at most ``R`` with its unused odd row). The histograms keep their two sets by block, set
``k mod 2`` for block ``k``, whatever rows the block takes. The block header carries BFINAL, which depends on whether the block is the segment's
last, and the encoder sends the header before the block's tokens. The buffer issues the block
record as soon as that is known and, for dynamic and auto blocks, the block's histograms are
complete:

* Block 0 of a fixed segment with ``seg_len <= TB``: at the segment command: every token covers
  at least one byte, so the whole segment fits in one block. The tokens then go through to the
  encoder as they arrive (cut-through): this is the path of the 4 KiB latency target.
* Any other block of a fixed segment: when it closes. A block closes at its ``TB``-th token, and
  is then the last when no token follows it in the same beat and the bytes counted so far
  (``in_bytes``) reach ``seg_len`` or the beat has ``last``; or it closes at a tail boundary
  (dynamic and auto only), and is then not the last; or it closes at the segment end (the
  lane's ``last`` beat), and is then the last. The record leaves three cycles after the
  close, when the block's byte count is summed. The encoder reads the block after its record;
  meanwhile the next block fills the other half.
* Every block of a dynamic or auto segment (block 0 included, whatever ``seg_len``): no
  cut-through, since the code table needs the whole histogram. The block closes as above; its
  histogram request is offered on ``hist`` after the close, and its record is released in the
  cycle its request is first offered (never earlier).
* When the lane's ``last`` beat arrives after a block closed as not last (an input shortened by
  an abort or a read error), an empty last block is opened: one row with ``count = 0``; under
  dynamic and auto its histogram holds only the end-of-block code.
* Stored segments use no block records (the encoder cuts stored blocks of 65535 bytes itself);
  their rows flow through both halves in turn.

Tail boundaries
---------------

``amp_tok_tail`` sits between the lane's ``tok`` port and the writer. At the segment command
it is on for a dynamic or auto segment that is not both ``first`` and ``last`` (a job of two or
more segments), with ``G = TB / 8`` (2,048 server, 512 bring-up) and the segment's boundaries
relative to its first byte, ``r_j = (seg_len & ~(W - 1)) - G * 2**j`` for ``j = 3 .. 0``, kept
where ``seg_len >= G * 2**j + W`` (``b_j = P + r_j`` of ``doc/compressed_output.rst``; the
floor to a multiple of ``W`` is a mask, and ``G * 2**j`` is a multiple of ``W``). It keeps one
boundary at a time: the smallest kept one first, as the bytes from the next beat's first token
to it (``dist``, 32 bits, never 0 while a boundary is ahead). Consecutive boundaries are
``G * 2**(j - 1)`` apart, so passing boundary ``j`` adds a constant to ``dist``; after
``j = 0`` the stage is off until the next segment.

Token ``i`` of a beat starts ``S_i`` bytes after the beat's first token (``S_0 = 0``, ``S_i``
the sum of the lengths of tokens ``0 .. i-1``). A beat *passes* the boundary when its
``in_bytes`` reach ``dist``: then the first token that starts at or past the boundary is
either a later token of the same beat or the first token of the next beat, and the block closes
after the beat's last token with ``S_i < dist``. ``k``, the number of such tokens, is at least 1
(token 0 starts before the boundary, since ``dist > 0``).

* ``k`` equal to the beat's count: the beat goes to the writer whole, marked ``close``.
* ``k`` below the count: the beat goes as two beats, tokens ``0 .. k-1`` marked ``close`` with
  ``in_bytes = 0`` and no ``last``, then tokens ``k ..`` (moved to index 0) with the beat's
  ``in_bytes`` and ``last``. The writer counts a segment's bytes only to find its last block,
  so the split moves the beat's bytes to its second part; the block byte counts come from the
  tokens.

A beat never passes two boundaries: its bytes from its first token's start to its end are
below ``G`` (the selector's beat holds at most one match extended from earlier windows and
the tokens that start in its window, each at most 258 bytes), and the boundaries are at least
``G`` apart; ``amp_tok_tail_chk`` asserts it. The writer closes the block after a beat marked
``close`` unless the beat ends the segment's bytes (then it is the last block, as the rule
says):

* the joined tokens (staged and the beat's) fill less than a row: they are written as a
  partial row with block end;
* they fill exactly a row: the row is written with block end;
* they overfill a row: the full row is written (with block end only if it is the block's
  ``R``-th row, a close at ``TB`` tokens), and the rest, which starts before the boundary,
  is written in the next cycle (state ``WrClose``) as the last row of its block. A block then
  holds the rest alone only when the full row closed a block at ``TB`` tokens, which is the
  rule's ``TB`` close followed by the boundary close of a block of at least one token.

A block that has just closed at its ``TB``-th token when the boundary's first token arrives is
empty, and the boundary closes nothing (the rule's "at least one token"): the stage marks the
beat that reaches the boundary, and the writer's ``TB`` close and the boundary close then fall
on the same row. The writer counts a block's rows (``R``-th row: close at ``TB`` tokens)
instead of the half's row pointer, and a block's last row written at an even position ends its
pair: the next block starts at the next pair (``amp_tok_row_store``), so a pair never holds the
rows of two blocks.

Cost: two register stages of a beat (``W`` tokens of 26 bits, count, bytes, last), the
first with the ``W - 1`` prefix sums and the clamped ``dist``, the second with ``k``, and the
boundary state (``dist``, the boundary index); a cycle for each split beat and each
``WrClose`` row: at most four boundaries, so at most eight such cycles a segment, and the lane
keeps ``W`` bytes a cycle. Timing: the prefix sums (``W - 1`` sums of 9-bit lengths, 12 bits
for ``W = 8``) are registered in the first stage with the beat; the ``W`` compares with
``dist`` (12 bits, and a flag for a ``dist`` beyond any beat's bytes), the count ``k`` and
the split are the second stage's; the next ``dist`` is ``dist - in_bytes`` plus one of three
constants (32 bits), beside the compare of ``in_bytes`` with ``dist``.

Pipeline at 2 ns
----------------

======= ==================================================================================
Stage   Work
======= ==================================================================================
tail1   (``tok`` only) the lane's beat with the prefix sums of its token lengths and the
        bytes to the next tail boundary; whether the beat passes it
tail2   (``tok`` only) the count of tokens that start before the boundary; a passing beat
        leaves marked ``close``, split in two when later tokens start past the boundary
write   the beat's tokens join the 0 to ``W-1`` tokens left from earlier beats (a ``W``:1
        multiplexer per row position); a full row, or the last partial row of a block, is
        loaded into the write register with its count, flags and half; the rest stays
        staged
pair    the chosen row, packed, is loaded into its half of the pair register (rows ``2p``
        and ``2p + 1`` make pair ``p``); when it completes the pair (an odd row, or a block's
        last row), the half's port register is set for a write
wram    the pair register writes the pair into its half's RAM (the RAM ports see registers
        only: every port fans out to all macros of a half); the histogram unit decodes the
        row's symbols from the same register
choose  a pair is chosen for reading when the pair count shows one, the output FIFO has room
        for it and the pairs in flight, and no pair is written to the same half in the same
        cycle; the half's port register takes its address
rram    the port register reads the RAM (``amp_ram_1p``, data the next cycle)
out     a three-entry output FIFO of pairs (two pairs in the read stages, one of margin), so
        one pair every two cycles flows without the encoder's ready in the read choice; rows
        leave it one a cycle, unpacked
======= ==================================================================================

Latency: a pair completed in cycle ``n`` (its second row chosen, or a block's last row) has its
first row at the encoder input in cycle ``n + 4``. A lane beat taken on ``tok`` in cycle ``m``
reaches the writer's join at the earliest in ``m + 2`` (the two stages of ``amp_tok_tail``;
stored segments' ``lit`` beats go to the writer directly). The first row of a pair waits for the second
(at most one row time at the full rate); tokens of a partial row wait in the staging register
until the row fills or its block ends.

Throughput: one beat of up to ``W`` tokens a cycle in, one row of ``W`` tokens a cycle out,
also when the encoder reads the half that the lane writes (a cut-through block, or the start
of block ``k + 2`` while the end of block ``k`` is still read): a pair is written at most once
every two cycles (twice in a row only at a segment's flush), and a pair read delivers two rows,
so the one port of a half serves both. The writer stalls (``tok_ready_o`` low) when both halves are full, in the ``NB`` cycles in which
the histogram read-out of a dynamic or auto block takes the sub-histogram RAM ports (below),
and when a dynamic or auto block would close while the previous block's histogram is still
locked.

Histograms
----------

Function. For every block of a dynamic or auto segment, ``flit[0..285]`` counts the
literal/length symbols of its tokens with ``flit[256] = 1`` (end of block), and
``fdist[0..29]`` the distance symbols of its matches (Deflate specification, section 3.2.5).
Fixed and stored segments are not counted. The counts are taken from the rows in the write
register, ``W`` tokens a cycle, so every row, and with it every histogram update, belongs to
exactly one block.

Organisation. The literal/length alphabet and the distance alphabet are counted in different
ways, each the cheaper for its size:

* Literal/length: ``W`` sub-histograms, one per row position ``i``, each in its own
  ``amp_ram_2p`` (``amp_tok_hist_slot``). Token ``i`` of a row updates only sub-histogram
  ``i``, so the ``W`` tokens of a row never contend, however many fall in the same bin; the
  sub-histograms are merged (summed) at read-out. Row position ``i`` holds at most ``R``
  tokens of a block, so a sub-histogram count has ``SW = clog2(R + 1)`` bits (12, 11). A RAM
  word holds ``K`` consecutive bins (``K * SW`` bits: 96, 88), so a read-out beat reads one word
  of every sub-histogram. The RAM holds two sets (address ``{set, word}``, ``set = k mod 2``
  for block ``k``, words 0 to ``NB - 1`` of each set), so the next block counts while the
  closed one waits for the builder. Each update is a read-modify-write: read the word, add one
  to the token's bin, write the word back two cycles after the read. The two updates just
  ahead of a read may hit its word and are not yet in the RAM (the one ahead is written a
  cycle after the read, the one two ahead in the cycle of the read, whose data a macro leaves
  undefined): their new words are forwarded from the write register and from a register of
  the last written word, the newer first, so the RAM's data is never used in either case.
* Distance: one counting set of 30 counters of ``HistFreqW`` (15) bits in flops. The ``W``
  tokens of a row that fall in one bin are merged into one increment (per bin the number of the
  row's matches with that symbol) before the add, so same-bin collisions cost nothing. When a
  block closes, the counts including its last row go into a 30-counter snapshot and the
  counting set restarts from 0 for the next block.

Counting pipeline (cycle ``n``: a row is chosen for writing):

===== ==========================================================================================
Cycle Work
===== ==========================================================================================
n+1   write register: literal/length symbol, distance symbol and byte length of each token
      (registered)
n+2   sub-histogram RAM read of word ``{set, sym / K}``; forwarding compares against the two
      updates ahead; per distance bin the merged increment; the row's byte sum
n+3   RAM data, forwarded word, bin plus one into the write register; distance counters
      (snapshot at the close); block byte count (request and record at the close)
n+4   RAM write
===== ==========================================================================================

Read-out. While a block's histograms are locked, the read-out issues one word index a cycle,
0 to ``NB - 1``, in cycles in which the writer writes no row (the read-out has priority: the
writer's ready is low in the cycle of each issue). A word index goes down the same pipeline as
a row, so it reads word ``{set, index}`` of all ``W`` sub-histograms at ``n+2``, takes the
forwarded words at ``n+3`` and writes the word back as zero at ``n+4`` (clear on read: a set is
all zero again when its next block opens). The ``W`` words are summed per bin by a pipelined
adder tree, one level a cycle (the first at ``n+3``; three levels for ``W = 8``, two for
``W = 4``); the last stage puts in the distance snapshot for bins 286 to 315, 1 for bin 256 and
0 for bins 316 to 319, and writes the beat into an eight-entry output FIFO that drives
``hist``. The read-out issues only against a credit of that FIFO (eight, one per entry,
returned when a beat is taken), so a beat is never dropped and the builder's ready never
reaches the writer's ready. A beat issued in cycle ``n`` is offered in cycle ``n + 7`` (server)
or ``n + 6`` (bring-up); with ready high, the ``NB`` beats follow one a cycle, so the first
beat is offered 8 cycles after the close (bring-up 7) and the last beat is taken ``NB + 7``
cycles after it (bring-up ``NB + 6``: 47 and 46 cycles). Each histogram takes the writer's
cycles exactly ``NB`` times, whatever the builder's ready.

Request fields, held over all beats: ``mode`` = the segment's huff, ``blk_first`` = block 0 of
the segment, ``blk_bytes`` = the block's byte count (as ``blk_bytes_o``).

Lock and release. A block's histograms are locked from the cycle its last row is chosen (the
close) until the handshake of its last beat. While locked: its sub-histogram set is written
only by its own read-out (the next block counts into the other set), its distance snapshot and
request fields do not change, and the next dynamic or auto block may not close: the writer
holds a beat that would complete the next block's last row (``tok_ready_o`` low at the last row
of a half) and the segment's last row, until the release. The counts are therefore never
cleared or overwritten while the builder reads them, and at most one block is locked at a time.
The next segment command is taken only when no block is locked.

Reset. The sub-histogram RAMs are not reset: after reset the unit writes zeros to all 128
words (128 cycles, one word of every sub-histogram a cycle, through the same pipeline), and the
first segment command is taken after that.

Block-boundary hold
-------------------

``dbg_blk`` (``rtl/if/amp_dbg_blk_if.sv``) stops the buffer between two Deflate blocks, so
that the lane's match search, behind it, stops too (the buffer holds ``tok_ready_o`` low).

* Where it stops. A fixed, dynamic or auto block closes at its last row; when the segment goes
  on, the next token written starts the next block (tokens of the closing beat past the
  block's end wait in the staging register, not yet in any half). If ``hold`` was high when the
  block closed, the writer takes no further beat (and writes no flush row) until a step or until
  ``hold`` falls. At a segment command the writer takes no command while ``hold`` is high. A
  stored segment stops only at segment commands: its halves are not Deflate blocks (the encoder
  cuts stored blocks itself).
* ``held`` is high while ``hold`` is high, no step is pending, the writer stands at one of these
  points (or is idle, waiting for a segment command), and the closed block is handed on: its
  rows have all left the output FIFO to the encoder, its record has been taken, and its
  histogram read-out has been taken by the builder to the last beat (no block locked).
* ``step``: a pulse while ``held`` lets one block start (the credit is used by the next beat
  taken at the stop, its flush row, or the next segment command); ``held`` falls in the next
  cycle and rises again when that block has closed and been handed on. ``hold`` low resumes.
* Output. Holding changes only when tokens are taken, never which tokens form a block or what
  is counted, so the encoder's output is that of an unheld run.
* Counts kept for the window. A dynamic or auto block that closes while ``hold`` is high has
  its literal/length counts written back unchanged by the read-out (not cleared), so that the
  window can read them while held. Its set is then marked dirty, and before a block counts
  into a dirty set (the next segment command, or the first beat of a block of that set) the
  set is cleared: ``2 ** (AddrW - 1)`` = 64 cycles in which the writer waits. This costs time
  only after a block closed under ``hold``.

Debug window
------------

``win_hist`` (``rtl/if/amp_dbg_win_if.sv``) reads the histograms of the last dynamic or auto
block that closed, as its read-out gave them to the builder. Word layout, one 32-bit word a
bin, the count in bits 14:0 and bits 31:15 zero:

========= ===============================================================================
Address   Word
========= ===============================================================================
0..285    literal/length bin ``a`` (bin 256, the end-of-block code, reads 1)
286..315  distance bin ``a - 286``
316 up    ``rsp_err`` (past the end)
========= ===============================================================================

* Which block: the last closed dynamic or auto block. Its literal/length counts are exact only
  when it closed while ``hold`` was high (above); a block that closed without ``hold`` had its
  counts cleared by its read-out, and its literal/length words read 0 (bin 256 reads 1), while
  its distance words still read its counts. Fixed and stored blocks are not counted and do not
  change what the window reads. Before the first dynamic or auto block after reset every word
  reads 0.
* When: a read is accepted (``req_ready``) only while the writer is idle or held, no block is
  locked, and no read-out or clearing runs; in that cycle the writer chooses no row, so the
  read has the sub-histogram pipeline to itself. It is a read-out of one word of the block's
  set, written back unchanged, summed by the same adder tree; the response comes
  ``4 + log2 W`` cycles after the acceptance (7 server, 6 bring-up). One read is outstanding
  at a time. An address past the end is answered in the next cycle with ``rsp_err``.

Handshakes and hazards
----------------------

* ``tok_*``/``lit_*``: AXI-style; a beat is taken only when the row it may complete can be
  written (a pair slot free if the row starts a pair: pair slots in use below ``R``) and the
  read-out does not take the cycle; a beat that may close a block (its row is the block's
  ``R``-th, or it is marked ``close``) also needs room for the block record and, for a dynamic
  or auto block, no block locked. Other beats go on while the record FIFO is full, so a lane
  whose encoder is still on an earlier block searches on until its next close. Ready depends
  on state only (the tail stage's output register included), never on the input's valid.
* Pair slots count from the choice of a pair's first row to the choice of the pair's read;
  the pair count (pairs readable) from the pair's completion (cycle ``n``) to its read
  choice. The pair is written at the end of cycle ``n + 1`` and read at the earliest at the
  end of cycle ``n + 2``. A slot freed by a read choice in cycle ``c`` is read at the end of
  ``c + 1``; the earliest rewrite of that pair is at the end of ``c + 2`` (a block's last row
  chosen in ``c + 1``), after the read.
* One port a half: the write of a completed pair is never delayed; a read choice of the same
  half waits for the next cycle. The choice is made a cycle ahead, so the port's request,
  write enable and address are registers. No pair is ever read and written at once, and the
  read-during-write behaviour of the macros never matters.
* Block records go through a two-entry FIFO (the writer takes no beat that may close a block
  while it is full), their byte counts through a
  second two-entry FIFO filled at the segment command (cut-through), three cycles after the
  close (fixed) or when the histogram request is first offered (dynamic, auto); a record
  leaves when both are there.
* ``hist``: AXI-style; ``valid`` is held until ``ready``, with the beat and the request fields
  stable. The builder must take every request to its last beat: the segment ends only then.
* A segment ends for the buffer when the row with ``row_seg_end_o`` has left the output FIFO;
  only then is the next segment command taken, so two segments' rows never share a half.

``dv/assertions/amp_tok_buf_chk.sv`` (bound by ``amp_tok_buf_bind.sv``) checks the ``hist``
handshake (valid held, beat and request fields stable, ``NB`` beats with ``last`` on the final
one, no beat while unlocked), the lock (no block closes while one is locked, no counted row
enters the locked set after its closing row, the request fields do not change while locked),
that the read-out never takes a cycle in which a row is written, and that the byte-count FIFO
is never written when full. It also checks the row storage (pair slots at most ``R``,
readable pairs at most the slots in use, no read choice of the half a pair is written to in
the same cycle, the pair FIFO never written when full), the block hold (``held`` only while
``hold``, a block starts from a held stop only after a step, ``held`` low after a block
starts) and the window (one read outstanding, each answered once, ``rsp_err`` exactly for an
address past the last bin).

RAMs and ASAP7 mapping
----------------------

Tokens are packed into 24 bits for storage: the match flag, 8 bits of length or literal, 15
bits of distance. A length of 256 to 258 is stored as its low 8 bits (0 to 2, which no length
takes) and a distance of 32768 as 0 (which no distance takes), so packing is wiring and
unpacking is a compare and a zero test per token. A row is ``W * 24 + CountW + 2`` bits
(tokens, count, block end, segment end; the count and flags ride in the word, in bits that the
macro width leaves free anyway): 198 server, 101 bring-up.

Each half is one single-port ``amp_ram_1p`` of ``R / 2`` words, a word being a pair of rows
(396 bits server, 202 bring-up) padded to a multiple of 256 bits: server 1024 x 512, bring-up
512 x 256. The wrapper picks the macro shape of least area; at a width of a multiple of 256
the ``fakeram7_256x256`` ties in area with the narrower shapes and wins on count, so with
``AMP_ASAP7_MACROS`` a half is 4 x 2 = 8 ``fakeram7_256x256`` in the server configuration and
2 x 1 = 2 in bring-up (at the unpadded width the wrapper would pick 48 ``fakeram7_256x34`` a
server half). The padding bits are constants and cost no flop. Row storage: 16 macros server
(was 128 ``fakeregfile_128x64``), 4 bring-up (was 32), counted from the wrapper's shape choice
as above; the synthesis figures below are from the earlier two-port organisation and were not
measured again.

Why pairs in one word and not one row a word on one port: a half can be written and read at
once (a cut-through block; the first rows of block ``k + 2`` while the last rows of block ``k``
are read), which one port serves at one row a cycle each way only when an access moves two
rows. The same pairing keeps the count and flags in the RAM word: count and flags in flops
beside the RAM, one set a half, would not do, since a half can hold the tail of block ``k`` and
the head of block ``k + 2`` at once.

Each literal/length sub-histogram is one ``amp_ram_2p`` of 128 words (two sets of 64 word
addresses, 40 used) of ``K * SW`` bits: 128 x 96 server, 128 x 88 bring-up, each two
``fakeregfile_128x64``: 16 macros in the server configuration, 8 in bring-up. Two ports are
needed because a read-modify-write reads one word and writes another in the same cycle.

Macros of the unit, counted from the wrappers' tiling as above: server 16 ``fakeram7_256x256``
and 16 ``fakeregfile_128x64``, 32 in all (144 before the single-port halves); bring-up 4 and 8,
12 in all (40 before). The same counts come from the elaborated unit (Yosys ``read_slang``
with ``AMP_ASAP7_MACROS`` and the macros as black boxes, ``hierarchy`` and ``stat`` on
``amp_tok_buf_flat``), not from a synthesis report; register bits counted the same way (after
``proc``, ``stat -width``): 6,601 server and 3,802 bring-up, against 5,748 and 3,350 before,
the RAM wrappers' capture registers included.

Synthesis figures
-----------------

With the tail stage (this page's organisation: single-port halves, block hold, window, tail
boundaries), ``make synth SYNTH_TOP=amp_tok_buf_flat CONFIG=0`` (server) with the macro list
below: 60,386 cells, 9,044 flops, 16 ``fakeram7_256x256`` and 16 ``fakeregfile_128x64``,
area 56,497 um2, worst setup slack +386.1 ps. The worst paths are the tail stage's prefix
sums, from the ``tok`` input port (20% of the period as input delay) to the first stage's
registers of the sums of tokens 0 to 6. The bring-up configuration was not synthesized. The
table below is older:

The figures of this section were measured on the two-port row storage, before the
single-port halves, the block hold and the window; ``make synth`` has not been run on the unit
since.

Synthesis of the unit alone, slow corner, 2 ns clock with 20% of the period as input and output
delay (``syn/unit.sdc``), measured with

.. code-block:: text

   make synth SYNTH_TOP=<top> CONFIG=<0|1> \
     MACROS="fakeram7_128x64 fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32 fakeram7_256x34 \
     fakeram7_64x21 fakeram7_64x25 fakeram7_64x256 fakeram7_64x28 fakeregfile_128x64 \
     fakeregfile_32x46 fakeregfile_64x64"

with ``<top>`` = ``amp_tok_buf_flat``. "Before" was measured with ``<top>`` = ``amp_tok_buf`` on
the unit's previous organisation (flat ports, fixed segments counted into two sets of 316
counters in flops, no read-out); "after" is the organisation above with the read-out. Cells
and area are the synthesis report's totals, flops and macros included.

=============================== ============ ============ ============ ============
Figure                          server,      server,      bring-up,    bring-up,
                                before       after        before       after
=============================== ============ ============ ============ ============
cells (flops, macros incl.)     141,154      59,184       82,103       30,408
flops                           11,701       7,557        9,408        4,759
``fakeregfile_128x64`` macros   128          144          32           40
total area (um2)                52,500       47,200       19,500       15,200
worst setup slack (ps)          +623.3       +623.3       +932.3       +904.7
=============================== ============ ============ ============ ============

In the server configuration the row storage keeps its 128 macros and the sub-histograms add
16; in bring-up 32 and 8.

Where the flops of the histogram unit are (from the register widths, server; bring-up in
brackets): sub-histogram pipelines about 230 (210) per row position, mostly the write and
last-written word registers used for forwarding; distance counting set and snapshot 900;
adder tree 840 (360); output FIFO 968; the rest (merged increments, byte count, request,
lock and credit state) about 300. The histogram's share fell from about 9,800 flops (two
counting sets of 4,740 bits and their increment logic) to these, and the logic from one
comparator and adder per bin and token position (``286 * W`` comparators per set) to ``W``
read-modify-write pipelines, 30 merged distance counters and the adder tree.

Alternatives considered and not built: one literal/length counting set in flops with a
snapshot RAM keeps the ``286 * W`` comparators of one set (about half the earlier logic) and
needs a 40-cycle copy per block during which the next block cannot count; counters in one
RAM with read-modify-write forwarding need ``W`` read and ``W`` write ports for ``W`` tokens a
cycle, which the two-port macros do not have. The per-position sub-histograms avoid both. For the
distance alphabet (30 bins) per-position sub-histograms of two sets would be 720 bits each,
below the 4,096-bit macro threshold, so 5,760 flops in the server configuration: more than
its merged counting set and snapshot (900). Figures of the alternatives were not measured.

No failing path in either configuration. The server configuration's worst path is unchanged:
the row RAMs' read address register, which drives every macro of a half, back through its own
load enable (before placement that net is not buffered). In bring-up the worst paths are port
paths that the I/O delays of ``syn/unit.sdc`` dominate, for example ``blk_ready_i`` through the
record FIFO's full-and-read ready to ``tok_ready_o``.

Tests run
---------

The unit has no testbench of its own. With the single-port halves, the block hold and the
window in place, the top-level compress tests passed in both configurations: ``make test``'s
``test_top_compress``, ``test_top_compress_dyn``, ``test_top_compress_sizes``,
``test_top_compress_cross``, ``test_top_compress_file``, ``test_top_compress_unsupported``
and ``test_top_compress_figures``, and the compress jobs of ``test_top_macros`` (the macro
models of the ``fakeram7_256x256`` halves), every output byte for byte against the reference
model and inflated by Python's zlib, with the bound checkers on. The last change (the
window's ready held low through its response cycle) came after those builds; it is reachable
only through the window, which the top does not drive. The 4 KiB latency figures are unchanged
(``test_top_compress_latency_4k``: 934 cycles fixed, 1,605 dynamic). The block hold and the
window are not exercised by any test in the repository: the top drives them to 0 until the
debug unit is connected (``doc/known_issues.rst``).
