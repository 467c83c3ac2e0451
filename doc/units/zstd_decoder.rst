Zstandard decoder
=================

The ``amp_zstd_*`` files of ``rtl/inflate/`` hold the Zstandard frame decoder of the inflate
lanes (part of the lane, as its other sub-units): ``amp_zstd_frame`` (the frame walk: frame and
skippable-frame headers, block headers, raw and RLE blocks, the content size and content
checksum checks) and ``amp_zstd_xxh64`` with ``amp_zstd_xxh_fin`` and ``amp_zstd_mul64`` (the
XXH64 content checksum). Every inflate lane has one of each; the server configuration has two
lanes, bring-up one. The job format, the record and the error codes are in
``doc/descriptors.rst`` (section "Zstandard frames"); the format is "Zstandard Compression
Format", version 0.4.3.

Function
--------

A decompress job with ``format = 3`` runs on an inflate lane like a Deflate job: the queue
manager checks the descriptor (``amp_qm_check``: format 3 is accepted for decompress; a
compress job with format 3, and a decompress job with format 3 and any of first, last and
middle, complete with ``UNSUPPORTED``), ``amp_inf_path`` gives it to a free lane, and the
lane's controller ``amp_inf_ctrl`` starts the source read and, instead of the zlib or gzip
header parser, hands the bit buffer and the lane's command path to ``amp_zstd_frame`` until the
frame walk ends. The controller then ends the job as it ends a Deflate job (end marker to the
copy engine, write done, read drain, result).

What the Zstandard decoder shares with the Deflate decoder of the same lane:

* the source reads: the lane's read-DMA requester (``amp_rd_if.requester``), the chunking
  and read cap of ``amp_inf_rdreq`` (``doc/units/inflate_lane.rst``, "Source reads and their
  cap"); the same requester also reads history past the lane's 32 KiB back from the job's
  destination (section "History past 32 KiB");
* the input bit buffer ``amp_inf_bitbuf``: the frame walk is byte-aligned and reads the 16-byte
  view ``bytes_o`` at the bit pointer and ``avail``, ``in_end`` and the absolute bit offset;
  it advances the buffer by up to 128 bits a cycle;
* the copy engine (``doc/units/copy_engine.rst``): raw and RLE block bytes go to it as
  ``LIT`` commands of up to 16 bytes in ``OUT`` mode, so they enter the 32 KiB history (for the
  sequences of later blocks) and the output, at 16 bytes a cycle; the copy engine's ``COPY``
  commands (16 bytes a cycle, replicated below distance 16) will carry the sequences' matches;
* the command FIFO and its accounting in ``amp_inf_decode`` (``produced``, ``room``), which
  the controller's stored-block path already uses;
* the write requester (``amp_wr_if.requester``) through the copy engine's packer.

The Deflate header parser, dynamic header parser, table fills and decode loop are idle during
a Zstandard job.

Interfaces
----------

The lane's interfaces do not change (``doc/units/inflate_lane.rst``, "Interfaces"):
``job`` (``amp_job_if.engine``) at ``amp_inf_path``, and per lane ``rd``
(``amp_rd_if.requester``), ``wr`` (``amp_wr_if.requester``), ``blk``
(``amp_dbg_blk_if.lane``) and ``win_hist`` (``amp_dbg_win_if.tgt``). Inside the lane the
Zstandard units have flat ports, as the lane's other sub-units do:

``amp_zstd_frame #(AvailW, FarDataW)`` (``FarDataW``: the lane's read data width, for the far
reads' beats):

====================== ============== ======================================================
Port                   Direction      Use
====================== ============== ======================================================
``clk_i``, ``rst_ni``  in             core clock, synchronous active-low reset
``start_i``            in             one cycle: the controller enters its Zstandard state
``run_i``              in             the job runs (no read error, no abort this cycle)
``bytes_i``            in [127:0]     16 source bytes from the bit pointer (byte-aligned)
``avail_i``            in             valid source bits from the bit pointer
``in_end_i``           in             the source's last beat is in the bit buffer
``abs_i``              in [31:0]      absolute bit offset of the bit pointer
``adv_o``              out [7:0]      bit-buffer advance (a multiple of 8, at most 128)
``chunk_valid_o``      out            a ``LIT`` command of ``chunk_bytes_o`` bytes in ``OUT`` mode
``chunk_bytes_o``      out            1 to 16
``chunk_data_o``       out [127:0]    the bytes, from bit 0
``cmd_room_i``         in             the command FIFO has room for a command
``room_i``             in [31:0]      ``dst_cap`` minus the bytes pushed so far
``drained_i``          in             every pushed command is through the copy engine
``far_ok_i``           in             the job may read its destination back (not a gather job)
``produced_i``         in [31:0]      bytes pushed so far in the job (the command FIFO's count)
``acked_i``            in [31:0]      destination bytes whose write responses have returned
``far_mode_o``         out            far mode: from a block's first far piece to its end
``far_valid_o``        out            a far read of ``far_len_o`` bytes at destination offset
``far_ready_i``        in             ``far_off_o`` (valid/ready; withdrawn untaken at the
                                      block's end, below)
``far_dvalid_i``       in             a beat of the far read (the read requester's response:
``far_dready_o``       out            ``far_data_i``, ``far_bytes_i``, ``far_last_i``,
                                      ``far_err_i``; valid/ready)
``xxh_clear_o``        out            one cycle: a Zstandard frame starts (checksum state reset)
``xxh_final_o``        out            one cycle: the frame's content is all through the copy
                                      engine; the checksum unit finalizes
``xxh_done_i``         in             one cycle: ``xxh_value_i`` is final
``xxh_value_i``        in [31:0]      low 32 bits of XXH64 of the frame's content
``done_o``             out            one cycle: the source ended at a frame boundary
``fail_o``             out            one cycle: an error; ``fail_code_o``, ``fail_off_o``
``checksum_o``         out [31:0]     the record's checksum (below)
``ck_upd_o``           out            one cycle: ``checksum_o`` takes a frame's value (its
                                      content complete); ``amp_zstd_wr_ck`` keeps it with the
                                      frame's end for a job with a write error
                                      (``doc/units/inflate_lane.rst``, "Zstandard checksum
                                      after a write error")
====================== ============== ======================================================

``amp_zstd_xxh64``: ``clear_i`` (new stream, no bytes in flight), ``in_valid_i``,
``in_data_i`` (16 bytes), ``in_bytes_i`` (1 to 16) from the copy engine's checksum feed (the
bytes of ``OUT`` commands, in output order; ``amp_cksum`` takes the same bytes at the packer's
input), ``final_i``,
``done_o``, ``value_o`` (64 bits). It takes a beat every cycle (no ready). It sits in the copy
engine (``amp_copy_engine`` ports ``xxh_clear_i``, ``xxh_final_i``, ``xxh_done_o``,
``xxh_value_o``, also on ``amp_copy_engine_flat``), beside ``amp_cksum``, on the same beats.

Frame walk
----------

States of ``amp_zstd_frame`` (one field a cycle; every field's bytes must be in the bit buffer,
or the source must have ended, before it is judged):

============== ===========================================================================
State          Work
============== ===========================================================================
``ZsMagic``    At a frame boundary: with no source byte left (``in_end`` and ``avail`` 0) the
               job ends (``done_o``); 1 to 3 bytes left give ``INPUT_END``. Else the 4-byte
               magic: ``0xFD2FB528`` to ``ZsFhd``, ``0x184D2A50`` to ``0x184D2A5F`` to
               ``ZsSkipLen``, anything else ``ZSTD_MAGIC``
``ZsSkipLen``  ``Frame_Size`` (4 bytes, little-endian)
``ZsSkip``     the skippable frame's bytes passed over, 16 a cycle
``ZsFhd``      ``Frame_Header_Descriptor``: the reserved bit; the sizes and offsets of the
               fields after it registered (one cycle)
``ZsFields``   ``Window_Descriptor``, ``Dictionary_ID`` and ``Frame_Content_Size`` in one cycle
               from the 16-byte view, at the registered offsets (at most 13 bytes); checks in
               stream order (below); ``Window_Size`` and the block maximum ``min(Window_Size,
               131072)`` registered; ``xxh_clear_o``
``ZsBhdr``     ``Block_Header`` (3 bytes): ``Last_Block``, ``Block_Type``, ``Block_Size``; checks
``ZsRaw``      raw block: ``Block_Size`` source bytes as ``LIT`` commands, up to 16 a cycle
               (the block's rest, the bytes in the bit buffer, one command a cycle while the
               FIFO has room)
``ZsRleByte``  RLE block: the one source byte, registered
``ZsRle``      the byte replicated as ``LIT`` commands of up to 16 bytes until ``Block_Size``
               bytes are pushed
``ZsBlk``      compressed block: ``amp_zstd_blk`` has the buffer's advance and the commands
               until its ``done_o`` (its byte count added to the frame's content) or
               ``fail_o`` (section "Compressed blocks")
``ZsDrain``    after the last block: every command through the copy engine (``drained_i``:
               command FIFO empty, copy engine idle, so every byte has entered the XXH64
               unit), then ``xxh_final_o``
``ZsFinal``    waits for ``xxh_done_i``; the content size check
``ZsCsum``     ``Content_Checksum`` (4 bytes, little-endian) against the low 32 bits of XXH64;
               then ``ZsMagic``
============== ===========================================================================

Frame header checks, in stream order, each at the first byte of its field:
``Reserved_bit`` set (``ZSTD_RESERVED``); ``Window_Descriptor`` with a window over 8 MiB
(exponent above 13, or 13 with a non-zero mantissa: ``ZSTD_WINDOW``); ``Dictionary_ID`` not
zero (``ZSTD_DICT``); in a single-segment frame, ``Frame_Content_Size`` (the window) over
8,388,608 (``ZSTD_WINDOW`` at the content size field). ``Unused_bit`` is not interpreted. A
field that passes the source's end gives ``INPUT_END`` before its value is judged (a check
of an earlier field still wins). ``Frame_Content_Size`` of flag 1 is the 2-byte value plus
256. A ``Frame_Content_Size`` above ``2**32 - 1`` is kept as "over" (the frame's content
can never reach it: ``ZSTD_CONTENT_SIZE``, or an ``OUT_OVERFLOW`` first).

Block header checks, in this order, at the block header's first byte: ``Block_Type`` 3
(``ZSTD_BLOCK_TYPE``); ``Block_Size`` over the block maximum (``ZSTD_BLOCK_SIZE``; for an RLE
block ``Block_Size`` is the regenerated size); then a compressed block goes to
``amp_zstd_blk`` (its room is checked per sequence); for raw and RLE blocks ``Block_Size``
over ``room`` (``OUT_OVERFLOW``: nothing of the block is written). A raw block whose bytes pass the source's end gives ``INPUT_END`` after the bytes
before the end have been written.

After the last block: the frame's content (the bytes regenerated by its blocks, a 32-bit count)
against ``Frame_Content_Size`` when the header has one (``ZSTD_CONTENT_SIZE`` at the last block
header), then, when ``Content_Checksum_flag`` is set, the checksum field (``ZSTD_CHECKSUM`` at
its first byte; a field cut by the source's end is ``INPUT_END``).

The content count (``content_q``) is cleared at ``ZsFields``. A raw or RLE block's
``Block_Size`` is added in the cycle after its header (the first cycle of ``ZsRaw`` or
``ZsRleByte``), from the block's remaining-byte register, which the header loads with the size:
the 32-bit add starts at registers, not at the bit buffer's 16-byte view. A compressed block's
byte count is added in its ``done_o`` cycle. The count has two readers: a compressed block's
start (its offset checks against the frame's bytes so far, sampled at its header) and the
content size check in ``ZsFinal``. Both come at least one cycle after either add, since
``ZsRaw`` and ``ZsRleByte`` each last a cycle or more, even for a block of size 0, so the
count costs no cycle between blocks (checked by ``a_content_pend`` in ``amp_zstd_chk``).

Result fields:

* ``consumed``: ``src_len`` when the job ends at a frame boundary; on an error
  ``err_bit_offset / 8``;
* ``produced``: destination bytes written (the write DMA's count);
* ``checksum``: the low 32 bits of XXH64 (seed 0) of the content of the last Zstandard frame
  whose walk reached ``ZsFinal``, whether or not it carries a checksum; ``0x51D8E999`` (XXH64 of
  no bytes) when no frame got there (only skippable frames, or an error in the first frame);
* ``err_code``, ``err_bit_offset``: the first error in stream order and eight times the byte
  offset of the field named in ``doc/descriptors.rst``; read errors, aborts and write errors as
  for Deflate jobs.

Content checksum (``amp_zstd_xxh64``)
-------------------------------------

XXH64 with seed 0 ("Zstandard Compression Format", section "Content_Checksum", which names
XXH64) of each frame's content, taken from the copy engine's output at up to 16 bytes a cycle,
so that sequences' copies are covered when they are built. Every beat is taken (no ready).

* Input register: the beat, with the bytes above its count zeroed.
* Stripe packer: a 32-byte stripe register and a fill count ``f`` (0 to 31). A beat of ``k``
  bytes is placed at byte ``f`` (a byte rotation of 48 bytes); when ``f + k >= 32`` the low 32
  bytes leave as a stripe and the rest stays with ``f + k - 32``. Since ``k <= 16``, stripes
  leave at least two cycles apart.
* Input multiply, per stripe, the four 8-byte lanes ``x_i`` (little-endian) times ``PRIME64_2``
  in three stages: ``amp_zstd_mul64``'s sixteen-by-sixteen partial products, its carry-save
  reduction into a sum and a carry register, then their 64-bit add: ``m_i = x_i * PRIME64_2
  mod 2**64``. Not in a loop: the third stage adds a cycle of latency and no cycle a stripe.
* Round loop, two cycles a stripe for the four lanes in parallel, on ``u_i = acc_i + m_i`` (the
  next stripe's ``m_i`` already added): cycle B registers the partial products of
  ``rotl(u_i, 31) * PRIME64_1``; cycle C reduces them with the next stripe's ``m_i`` (carry-save)
  and adds the two vectors into the new ``u_i``. Folding the add of the next input into the
  product's reduction keeps one carry-propagate add in the loop; a stripe's round starts
  (cycle B) only once the next stripe's ``m_i`` is there or the frame's end is given, and the
  last round sums without an ``m_i`` into the final ``acc_i``. The first stripe's ``m_i`` is
  added to the seed values by a separate 64-bit add. One stripe per two cycles is 16 bytes a
  cycle, the copy engine's rate; a stripe leaves the packer at least two cycles after the one
  before (a beat holds at most 16 bytes), so a lane product is never overwritten before its
  round (both checked by ``amp_zstd_xxh64_chk``).
* The unit is cleared at each frame's header (``xxh_clear``) and at every job's start; it
  also takes the output of Deflate jobs, whose value is not used.
* Finalizer (``amp_zstd_xxh_fin``), after ``final_i`` with the stripes through the loop: the
  convergence of the four lanes and four merges (frames of 32 bytes or more) or
  ``PRIME64_5``, the length, the 0 to 31 bytes left in the packer (8-byte lanes, one 4-byte
  word, single bytes) and the avalanche, one operation at a time on one ``amp_zstd_mul64``.
  A multiply takes three cycles: the issue cycle selects the operands (state, rotations, the
  byte shift of the packer's rest) into an operand register, ``FnMul`` loads the partial
  products, ``FnWait`` reduces and adds them and writes ``h`` or ``t``. At most 108 cycles
  from the start to ``done_o`` (a frame of 32 bytes or more with 31 bytes left), 11 for a frame
  of no bytes.

Stages at 500 MHz:

============================== ==========================================================
Stage                          Logic
============================== ==========================================================
input register, packer         byte mask; 48-byte rotation by the fill count
partial products               one 16x16 multiply (``amp_zstd_mul64`` stage 1: the partial
                               products of ``i + j <= 3``, those of ``i + j = 3`` only to 16
                               bits)
input multiply, reduction      eleven terms (at most eight a column) through five levels of
                               3:2 compressors into the sum and carry registers
input multiply, add            one 64-bit carry-propagate add into ``m``
round loop, cycle B            the rotation (wiring) and the 16x16 multiplies
round loop, cycle C            the addend select (``m`` or 0), the five compressor levels,
                               one 64-bit carry-propagate add, the select into ``u``
finalizer, issue               operand multiplexers into the operand register
finalizer, ``FnMul``           the 16x16 multiplies
finalizer, ``FnWait``          the five compressor levels, one 64-bit add, ``h`` or ``t``
============================== ==========================================================

``amp_zstd_mul64`` has no carry-propagate add: it gives the product as a sum and a carry
vector, which its user adds, after a register (input multiply) or in the same cycle (round
loop, finalizer). The 64-bit add is longer than the 32-bit add of the project's stage budget;
its timing is in section "Timing and area".

Latency and throughput
----------------------

* Frame header: 1 cycle for the magic, 1 for the descriptor, 1 for its fields; a skippable
  frame 2 cycles plus ``ceil(Frame_Size / 16)``.
* Block header: 1 cycle. Raw block: 1 cycle per 16 bytes (the copy engine's rate and the
  source's: under the lane's read cap the source arrives at about 19 bytes a cycle in the
  server configuration at 200-cycle reads, ``doc/units/inflate_lane.rst``). RLE block: 1 cycle
  for the byte, then 1 cycle per 16 bytes.
* Frame end: the drain of the copy engine (a few cycles after the last command), the last
  stripe's input multiply (3 cycles) and round (2), the XXH64 finalizer (up to 108 cycles) and
  1 cycle for the checksum field, per frame.

These are design figures from the pipeline above, not measured.

Compressed blocks
-----------------

A compressed block (``Block_Type`` 2) is decoded by ``amp_zstd_blk`` and its sub-units, one
set per inflate lane, under the frame walk: ``ZsBhdr`` checks the block header as for raw and
RLE blocks (``Block_Type`` 3, then ``Block_Size`` over the block maximum; the room is checked
per sequence, below), starts ``amp_zstd_blk`` and waits in ``ZsBlk`` for its ``done_o`` (the
block's regenerated byte count, added to the frame's content) or ``fail_o`` (the block's first
error, which ends the walk; registered with its code and the operands of its offset, so it
comes the cycle after the failing check, when the block walk is already idle). The block
decoder takes the bit buffer's view and advance while it copies the block in, and the lane's command path (``LIT`` and ``COPY`` commands, ``OUT`` mode)
while it executes sequences.

Units (``rtl/inflate/``):

======================= ===================================================================
Module                  Work
======================= ===================================================================
``amp_zstd_blk``        the block decoder's sub-units and their connections: the forward
                        window and backward window 0 shared by the two walks below
``amp_zstd_blk_walk``   block walk: the block copied into the block RAM, the literals
                        section header, the tree description's header and direct weights,
                        the jump table, the streams' start and end, the hand-off to the
                        sequences walk, the block's end and errors (the error offset)
``amp_zstd_lit_hdr``    the literals section header's fields and the jump table's sum at the
                        forward window's view (combinational)
``amp_zstd_seq_walk``   sequences walk: the sequences section header and modes, the order of
                        the table builds and the table unit's request (also taken for the
                        tree description's FSE-coded weights), the frame's sequence-table
                        state, the sequence decoder's and executor's start
``amp_zstd_blk_ram``    the block RAM and the literal RAM with their port arbiters
``amp_zstd_fwd``        forward window on the block RAM: 128 bits from any bit position
``amp_zstd_bwd``        backward bit window on the block RAM (four: one per literal stream;
                        the first also reads the weight stream and the sequence bitstream)
``amp_zstd_wdec``       FSE-coded Huffman weights: two interleaved states on the backward
                        stream, through the ``FSE_HUF`` table of ``amp_zstd_fse_tab``
``amp_zstd_huf_dec``    one Huffman literal stream (four side by side), with its copy of the
                        decoding table
``amp_zstd_huf_pack``   the Huffman table unit's entries merged four to a word for the
                        copies (``doc/units/zstd_tables.rst``, "Huffman table storage")
``amp_zstd_seq``        the sequence bitstream: three FSE tables (literal lengths, offsets,
                        match lengths), three interleaved states, baselines and extra bits
``amp_zstd_exec``       sequence execution, execute stage: literal copies and matches as
                        copy-engine commands, far data as ``LIT`` commands; instances the
                        resolve stage
``amp_zstd_resolve``    sequence execution, resolve stage: the checks of each sequence, the
                        repeat offsets, the far reads' requests, the resolved FIFO
``amp_zstd_fse_tab``    FSE decoding table from a description, a predefined distribution or
                        RLE (the table unit, ``doc/units/zstd_tables.rst``)
``amp_zstd_huf_tab``    Huffman decoding table from the weights (the table unit)
======================= ===================================================================

Storage per lane (both configurations: the format's block maximum does not depend on the
configuration):

=================== ============== ================================================ ==========
Array               Words x bits   Use                                              Wrapper
=================== ============== ================================================ ==========
block RAM           8192 x 128     the block's bytes (at most 128 KiB), word ``k``  amp_ram_1p
                                   bytes ``16k`` to ``16k + 15`` of the block
literal RAM         8192 x 128     decoded Huffman literals; in four streams,       amp_ram_1p
                                   stream ``s`` from word ``2048 s`` (a stream
                                   holds at most 32 KiB)
Huffman tables (4)  512 x 48       one copy per stream decoder, four entries a      amp_ram_2p
                                   word, written together (one write port)
literal lengths     512 x 19       FSE decoding table                               amp_ram_1p
match lengths       512 x 19       FSE decoding table                               amp_ram_1p
offsets             256 x 19       FSE decoding table                               amp_ram_1p
weights table       64 x 19        FSE table of the Huffman weights (1,216 bits)    flops
=================== ============== ================================================ ==========

With ``AMP_ASAP7_MACROS`` the RAM wrappers' shape rule (least macro area within 64 tiles)
maps the block RAM and the literal RAM to 16 ``fakeram7_2048x39`` each, each Huffman table to
4 ``fakeregfile_128x64`` (16 for the four copies), the literal and match length tables to 8
``fakeram7_64x21`` each and the offset table to 4: 68 macros a lane (as the syntheses in
section "Synthesis of the compressed-block decoder" count them). The Huffman copies' trade: four entries a word in two-port
register files (one read port a stream, one shared write port) take 16 macros and about 4,400
um2 of macro area, where one entry a word took 128 ``fakeram7_64x21`` (about 7,200 um2) and a
single ``fakeram7_2048x39`` a copy would take 4 macros at about 13,400 um2 (a 39-bit word for a
12-bit entry); the price is the word merge before the write (``amp_zstd_huf_pack``) and a
4-to-1 entry select after the read.

Raw literals are not copied: the executor reads them from the block RAM. RLE literals are the
one byte. The block RAM is written only while the block is copied in and read afterwards; its
one port is shared by the forward window, the four backward windows and the executor's raw
literal reads (fixed priority: backward windows first, then the forward window, then the
executor; each window asks for one word at a time and at most once per 128 bits it uses, so
no requester waits on another for long). The literal RAM is written by the stream decoders
(one 16-byte word a decoder at a time, fixed priority) and read by the executor, in different
phases of the block.

Forward bit window (``amp_zstd_fwd``): the literals section header, the tree description's
header and direct weights, the jump table, the sequences section header and the FSE table
descriptions are read from ``view_o[63:0]``, the 64 block bits from the window's position
(``view_o[0]`` the bit at it), while ``valid_o``. A user seeks to a byte (``seek_i``) or
advances by up to 64 bits (``adv_i``, ``adv_n_i``), each decided from the view of the same
cycle, so the window takes both requests into registers at its ports, with none of its own
logic behind them: no path runs from the window through a user (the walks, the FSE table
unit's description parser) and back into the window's position or words in one cycle. Its
outputs are formed from its registers: the view's position ``pos_o`` is the applied position
plus the pending advance (a 7-bit add whose carry selects the word index or the index plus 1),
the view one 256-to-64 shift of its two words by that position. A pending advance that
carries into the next word shifts the words at the clock edge and requests the new upper
word in its own cycle; a pending seek requests its word in its own cycle (a word granted
before it, arriving then, is dropped). So the window shows an advance in the view of the next
cycle and asks the block RAM for the same words in the same cycles as a window that applied
its requests at once (the window before the registers, shown equal to it by a check of the
two modules side by side, section "Hierarchical synthesis of the block decoder"), and
a user's advance costs no cycle: one field a cycle while the view stays valid. With every
block-RAM request granted at once, an advance into the next word leaves the view invalid for
the 2 cycles after it (the new word requested, then arriving), and a seek gives a valid view
from the fifth cycle after it (the two words read one at a time, each requested the cycle
after the one before arrives); a backward window's request, which the arbiter takes first,
delays these. ``amp_zstd_fwd_chk`` (bound) checks that an advance comes only while the view
is valid and is at most 64 bits, that the position shown while valid is the one the requests
name, and that a word arrives only for the one read outstanding.

Backward bit window (``amp_zstd_bwd``; the same definition serves every reader of a backward
stream, "Zstandard Compression Format", section "Bitstream"): a stream occupies bytes
``[start, end)`` of the block; its last byte's highest set bit is the padding, and the bits
below it are read from the highest down. ``left_o`` (signed, 22 bits) is the number of bits not
yet read (the model's ``pos``). ``win_o[63:0]`` holds the 64 stream bits just below the read
position, ``win_o[63]`` the next bit to be read; bits below the stream's first byte read as 0.
A field of ``n`` bits is ``win_o[63 -: n]`` (its most significant bit the first read), the
next field follows below it. ``win_valid_o`` says that all 64 bits are present; the user
consumes ``n <= 64`` bits a cycle (``take_i``, ``take_n_i``) only while it is high. ``left_o``
may go below 0 (the weights stream's end rule); the window is then 0. ``nopad_o`` (after
``load_i``) flags a stream with ``end <= start`` or a last byte of 0. The window holds two block
words (256 bits) and asks for the next lower word as soon as the read position enters the
lower one, so 128 bits are used before a refill is needed. The window's shift (the read
position's offset in the two words, minus 64) and its mask (the bits left, 0 to 64) are
registered with the position, so ``win_o`` is one 256-to-64 shift and one AND from registers;
the refill decision after a take uses the offset (9 bits) and the low bits of ``left_o`` (a
take reaches the stream's start when it is at least ``max(left, 0)``), not the full position.
A reader advances the window in every reading cycle, before its check that enough bits were
left; a failing read ends that reader's stream.

Block walk (``amp_zstd_blk_walk`` for steps 1 to 3, ``amp_zstd_seq_walk`` for steps 4 and 5,
started in the cycle the literals section ends, so the walk takes the same cycles as one state
machine), in stream order; each check at the offset given in ``doc/descriptors.rst``:

1. Copy-in: ``Block_Size`` bytes from the bit buffer, one 16-byte word a cycle (``INPUT_END``
   when the source ends first: nothing of the block is written).
2. Literals section header (forward window at byte 0): type, size format, regenerated and
   compressed sizes, stream count, the checks of ``ZSTD_LITERALS``; raw and RLE literals are
   recorded (position or byte).
3. Compressed literals: the tree description (direct weights one a cycle into
   ``amp_zstd_huf_tab``; FSE-coded weights: ``amp_zstd_fse_tab`` kind ``FSE_HUF`` from the
   forward window, then ``amp_zstd_wdec`` on backward window 0), or the frame's previous table
   (treeless); the jump table; then the one or four streams decoded side by side into the
   literal RAM. A stream's error is reported for the lowest stream that failed.
4. Sequences section header: the count; none: the literals are the block's output. Else the
   modes byte, then the literal length, offset and match length tables in that order
   (predefined, RLE, FSE description, or repeat: the table RAM keeps the frame's last table
   of that kind, with its accuracy log).
5. Sequences: ``amp_zstd_seq`` decodes them into a four-entry token FIFO (a sequence, the
   bitstream's error, or its end), the executor (``amp_zstd_resolve``, then
   ``amp_zstd_exec``) checks and executes them in order, so a sequence with a bad field writes
   nothing and those before it stay written.

Sequence execution checks, per sequence and in this order: literals past the section
(``ZSTD_LIT_OVERRUN``), the offset after the repeat-offset rules 0, past the frame's bytes so
far, or past the window (``ZSTD_OFFSET``), the block's output past the block maximum
(``ZSTD_BLOCK_OUTPUT``), in a gather job only, an offset past the lane's 32 KiB history
(``ZSTD_HISTORY``, section "Not built yet"), then the room (``OUT_OVERFLOW`` at the block
header; nothing of the sequence is written). Matches of offsets up to 32768 go to the copy
engine as ``COPY`` commands of up to 256 bytes; overlapping copies (offset below the length)
are the copy engine's replication. Matches of larger offsets (up to the window's 8 MiB) are
read back from the destination (section "History past 32 KiB").

Latency and throughput (design figures from the state machines, not measured):

* copy-in: ``ceil(Block_Size / 16)`` cycles (the source's rate bounds it);
* literals section header, tree header, jump table: a window seek each (the view valid from
  the fifth cycle after the seek, forward bit window above), then the header read the cycle
  after the view is valid (the block walk reads a registered copy of the view) and checked in
  one cycle; the sequences header: the seek, then one cycle on the valid view;
* a forward-window field (a header byte, a direct weight, an FSE description field): one a
  cycle, the advance registered in the window at no cycle's cost, 2 cycles more where the
  field's advance crosses into the next 16-byte word;
* registered starts, each decided from the forward window's view: an FSE table's request
  (the sequences walk's, and the tree description's weights table) reaches the table unit the
  cycle after it is decided, the stream decoders and their backward windows start the cycle
  after the jump table, and the sequences walk the cycle after the literals section's end. A
  compressed description's parser and the sequences walk wait for the forward window's seek
  in any case, so those cost no cycle; a predefined or RLE sequence table, the weights table
  and the streams' start cost one cycle each: with the registered header view (the headers'
  item above: one cycle each for the literals header, the tree header and the jump table), at
  most 8 cycles a block, and none a field;
* direct weights: one a cycle; FSE weights: the table build (``doc/units/zstd_tables.rst``),
  then one weight a cycle;
* Huffman table: ``amp_zstd_huf_tab``'s bound (``doc/units/zstd_tables.rst``);
* literal streams: one literal a cycle per stream (the cycle that takes a code reads the next
  table entry at the window after it: the indexes after a code of each length 0 to 15 are
  formed from the window beside the table read and the entry's length selects one), two more
  cycles per 16 literals (the word written and the next read), and a wait while a backward
  window refills; four streams side by side: up to four literals a cycle (four-stream
  literals), one (one stream);
* sequence decoding: two cycles a sequence (table read, then the extra bits and the state
  update), ahead of the execution through the token FIFO; a token is registered with its
  codes and extra bits and leaves the cycle after (the baseline adds follow the register), and
  the entries' state-update fields are registered in the extra-bits cycle, so the update cycle
  starts from registers; execution: one cycle of checks, then
  one command a cycle (literal chunks of up to 16 bytes that do not cross a 16-byte word of
  their RAM, and matches in pieces of up to 256 bytes, 16 bytes a cycle in the copy engine).

Cycle bound of a block: every state waits only on the bit buffer (copy-in), a RAM read, a
table unit's ``done_o``/``err_o`` or the command FIFO's room, and every loop counts down a
length taken from the block (bytes, weights, literals, sequences) that its checks bound by the
block's size: no state waits on a field's value.

History past 32 KiB (far reads)
-------------------------------

The copy engine keeps the last 32 KiB of a lane's output. A match whose offset is larger (a
frame's window may be up to 8 MiB) is a far match: its bytes are read back from the job's own
destination, which holds every byte the job has produced, through the lane's read requester,
and enter the output as literal bytes (``LIT`` commands in ``OUT`` mode, so they also enter the
32 KiB history and the checksums). Let ``Q`` be the destination offset of the match's next
output byte (``produced`` at the block's start, plus the bytes the executor has pushed in the
block) and ``S = Q - offset`` that of its source byte; the format's checks (offset within the
frame's bytes and the window) give ``dst <= dst + S`` and ``S < Q``.

The executor has two stages, each a module: ``amp_zstd_exec`` instances the resolve stage
(``amp_zstd_resolve``) and holds the execute stage. The resolve stage takes the sequence
decoder's tokens one a cycle (the checks, the repeat offsets, the positions) into a 16-entry
FIFO of resolved tokens, and issues a far match's reads; the execute stage takes the resolved
tokens in order and pushes their commands. So the reads of later far matches are in flight
while earlier tokens execute. Between the two (ports by name, inside the unit):

* ``rs_valid_o``/``rs_ready_i``/``rs_ent_o``: the resolved FIFO's head, valid/ready, of type
  ``rs_ent_t`` (``amp_zstd_blk_pkg``): kind (a sequence, the block's end with its last
  literals, or the first failure with its code), far flag, offset, both lengths, error code;
* ``end_i``: the execute stage's ``done_o`` or ``fail_o`` (one cycle), which idles the resolve
  stage, ends far mode and withdraws a far request not yet taken;
* ``out_bytes_o``: the block's output bytes, counted by the resolve stage (final once the end
  token is resolved, read with ``done_o``).

The far request (``far_valid_o``, ``far_off_o``, ``far_len_o``, ``far_mode_o``) comes from
the resolve stage, the far data (``far_dvalid_i``/``far_dready_o``) goes to the execute stage;
both reach the lane through ``amp_zstd_exec``'s ports. Each stage registers the block
values it uses at ``start_i``; the section's literal total is held in both (18 flops twice).

The resolved FIFO is 16 entries of 69 bits (kind, far flag, 24-bit offset, both lengths,
error code: 1,104 bits of flops); with four entries the rate test's frames, whose far matches
are a few sequences apart, kept only one or two far reads in flight.

Read-back sequence of a far match (resolve stage states ``RsFarSrc`` to ``RsFarReq``, execute
stage state ``ExFarData``):

1. With the block's first far match the executor enters far mode (``far_mode_o``), which it
   keeps to the block's end. In far mode the read requester issues no new source chunk, and
   every source beat that arrives is dropped (taken and discarded): the sequences wait on the
   far reads, so the bit buffer takes nothing, and far reads' beats come after the source
   chunks already requested (the read DMA returns one requester's ranges in request order).
   Dropping them lets those chunks' credits return; the bit buffer keeps what it has taken.
2. The match's source, in pieces of up to 256 bytes: ``Q`` (one add, at the token), ``S = Q -
   offset``, then per piece ``S + n`` with ``n = min(256, bytes left)`` (one 32-bit add a
   cycle).
3. Each piece waits until ``acked >= S + n``: every destination byte it reads has had its write
   response (``acked`` is the write DMA's acknowledged beat count of the job's write command,
   ``amp_wr_if.ack_beats``, 0 until that command is accepted, less the bytes before ``dst`` in its
   first beat, registered in the lane). A piece reads only bytes at least ``offset - 256 >= 32,513``
   bytes behind its own output, and the execute stage is behind the resolve stage, so the bytes a
   piece waits for are either pushed already (the write path between the executor and memory holds
   far less than 32 KiB and drains without the lane: the copy engine and write DMA never wait on a
   read) or belong to earlier tokens, which the execute stage pushes without waiting on this piece.
   A far match whose source bytes are not yet acknowledged waits; no byte is read before its write
   response.
4. The request (``far_valid_o``) goes to ``amp_inf_rdreq``, which forms the address ``dst +
   S`` and issues it once no source chunk is outstanding, with up to 8 (server) or 4
   (bring-up) far reads in flight; their beats (``rsp_far``) are then the next in the
   response stream, in piece order. Reads never leave ``[dst, dst + produced)``. The request
   is held, stable, until the requester takes it, or until the block's end (``done_o`` or
   ``fail_o``), which withdraws it: a block that fails on a far read's error response while
   a later piece waits for ``far_ready_i`` ends with that piece not requested. The requester
   registers a request only at its handshake, so a withdrawn one leaves nothing in it; a
   request it has taken goes to the read DMA only while the job runs (``run_i``), or when
   already raised there (then held until taken), and the next job's start clears it.
   ``amp_zstd_far_chk`` checks the hold and the withdrawal.
5. The execute stage, at the match, takes the far beats of its bytes (the pieces back to back)
   and pushes them 16 bytes a cycle as ``LIT`` commands through its output stage, under the
   command FIFO's room.

At the block's end (``done_o`` or ``fail_o``) far mode ends; if source beats were dropped, the
read requester requests the source again from the first byte the bit buffer did not take,
so the frame walk sees the same bytes as without far reads (``doc/units/inflate_lane.rst``,
"Far reads"). A far read's ``SLVERR`` or ``DECERR`` ends the job with ``RD_SLVERR`` or
``RD_DECERR`` at the block header's offset (the executor's other errors take the block
header's or the bitstream's offset; a source read error is at offset 0). Gather jobs (the
source is a gather list) do not read back: the requester's ranges are then source offsets
translated by the gather unit, so a far match there ends the job with ``ZSTD_HISTORY``.

Cost of a far match (design figures from the states, not measured by a make target): 4
cycles from its token to the first piece's request and 3 cycles a further piece in the
resolve stage, 1 in the requester; the read's latency (the memory's, 200 cycles in the rate
test, plus the read DMA's few cycles), overlapped with the execution of the tokens before it
and, up to 8 (server) or 4 (bring-up) pieces in flight, with other far reads; then
``ceil(n / 16)`` cycles of output a piece, as for the same bytes from the on-chip history.
So far matches that follow each other closely cost about the read latency divided by the
reads in flight each (about 28 cycles server, 55 bring-up, at 200-cycle reads), more than
the one or two cycles of a short match from the history. A block that used far reads also
pays, once, the drain of the source chunks already requested (up to ``C * K`` bytes: 4 KiB
server, 1 KiB bring-up, at a beat a cycle, dropped and read again) and the source's new
latency before its next block header. Measured by ``make test`` (``test_top_zstd_rate``,
server, both lanes busy, zstd level 3 of the 512 KiB mix: 13,160 far matches a job): 0.973
output bytes a cycle per lane, against the design aim of 4.

Not built yet
-------------

* Far matches in gather jobs: ``ZSTD_HISTORY`` (``0x52``, at the sequence bitstream's first
  byte), after the format's checks of that sequence and before its room check; nothing of
  it is written.
* Far reads in flight are bounded by the lane's burst cap (8 server, 4 bring-up): a frame
  with many short far matches runs at about the read latency over that number of cycles a
  match (section "History past 32 KiB").
* The lane's debug events count no Zstandard symbols; a Zstandard block end does not raise
  ``block_end``, and the block-boundary hold does not stop between Zstandard blocks.

Timing and area
---------------

Pre-placement synthesis of the bring-up lane with its copy engine at the slow corner and
500 MHz (``syn/unit.sdc``: 20% of the period of delay on every port)::

   make synth SYNTH_TOP=amp_inf_lane_flat CONFIG=1

========================== ================== ==================== ===================
                           first Zstandard    before the Zstandard difference
                           RTL                logic (same target)
========================== ================== ==================== ===================
cells                      244,751            158,923              +85,828
flops (``DFFHQx4``)        17,401             13,658               +3,743
area with macros (um2)     41,970.2           31,393.8             +10,576.4
macros                     44                 44                   0
worst slack (ps)           -138.7             -102.1
total negative slack (ps)  -11,748.4          -3,294.8
========================== ================== ==================== ===================

The macros are the same in both (8 ``fakeram7_256x32``, 34 ``fakeregfile_128x64``, 2
``fakeregfile_64x64``): the new logic has no RAM. The lane's worst path was the bit buffer's
pointer to its wrap count in both. Paths into the new registers, from an extra
``report_checks`` on that run's netlist (OpenSTA, endpoints selected by instance name), before
the XXH64 stages of this page:

======================================== ========== ===============================
Endpoints                                Worst (ps) Logic
======================================== ========== ===============================
frame walk, 228 registers                +232.4     from the bit buffer's pointer
XXH64 input multiply, sum stage (``m``)  -94.6      11-term sum, mapped as a chain
                                                    of carry-propagate adders
XXH64 round loop, sum stage (``u``)      -90.9      the same sum, in the loop
XXH64 finalizer, partial products        -79.9      operand multiplexers in front
                                                    of a 16x16 multiply
XXH64 packer, stripe register            +373.8,
                                         +1,281.0
======================================== ========== ===============================

67 of the XXH64 unit's 3,518 registers had negative slack then.

With the stages of this page (the carry-save reduction of ``amp_zstd_mul64`` with one 64-bit
add at its user, the third input-multiply stage, the finalizer's operand register), the same
target on the same flow gives, per group of the XXH64 unit's registers (data input ``D``,
slack at the slow corner, pre-placement, from the same kind of extra ``report_checks`` on the
netlist)::

   make synth SYNTH_TOP=amp_inf_lane_flat CONFIG=1

========================================== ========= ========= ===========
Endpoints (``u_xxh64``)                    registers negative  worst (ps)
========================================== ========= ========= ===========
input register and packer                  645       0         +323.1
input multiply, partial products           936       0         +307.9
input multiply, carry-save registers       436       0         +1,419.5
input multiply, ``m`` (64-bit add)         256       0         +185.9
round loop, partial products (cycle B)     972       0         +327.3
round loop, ``u`` (cycle C)                256       0         +208.7
finalizer, operand register                80        0         +800.5
finalizer, partial products                254       0         +237.4
finalizer, ``t``                           64        0         +488.7
the whole unit                             4,032     0         +185.9
========================================== ========= ========= ===========

No register of the XXH64 unit has negative slack (the counts are of the flops left after
synthesis removed the constant bits; ``h`` is the register named ``value_o``, in the last
row). The whole lane in that run: 249,596 cells, 17,930 flops, 42,469.3 um2 with the same 44
macros, worst slack -223.4 ps and total negative slack -12,663.2 ps, on paths outside the
Zstandard logic: the worst from the bit buffer's pointer to the literal/length table RAMs of
the decoder (the lane's RTL outside the XXH64 unit has also changed since the first table).
The new registers are the carry-save pair of the input multiply (436 flops) and the
finalizer's operands (80).

The area is mostly the nine ``amp_zstd_mul64`` (90 16x16 partial products): the round loop
uses its four in every other cycle and the input multiply its four once a stripe, so two
lanes a cycle on shared multipliers would keep the rate with about half of them. That
sharing is not built.

The tables above predate the compressed-block decoder; its own timing is in section
"Synthesis of the compressed-block decoder" below.

Verification status
-------------------

The tests of this unit (``dv/tests/top/test_top_zstd.py``) and the reference model's
Zstandard part are written from this page and ``doc/descriptors.rst``, not from the RTL.
Run on the RTL with the compressed-block decoder of section "Compressed blocks":
``verilator --lint-only -Wall`` and ``slang`` on both configurations (with the checkers bound),
which pass; ``test_top_zstd.py -k cfg1`` (bring-up): the raw and RLE sets, their error and
stall sets, the mixed-format set, and the compressed-block sets ``compressed`` (frames of the
zstandard package at levels 1 and 19, text, zeros, the zstd tool at level 3, the hand-made
literal-only, Huffman one- and four-stream, treeless, RLE-mode and window-edge frames) and
``compressed_errors`` (every error class of the literals and sequences sections, the
checksum, the room), all passing. The server configuration's sets were not run on this RTL:
the server build did not finish on the shared machine in the time given, so they stand
unverified here (the decoder is the same module in both configurations). The sets ``large``
and ``test_top_zstd_rate`` were expected failures on that RTL (their frames have matches more
than 32 KiB back, then answered ``ZSTD_HISTORY``).
The Deflate inflate tests in bring-up (``test_top_inflate.py``, ``test_top_inflate_mem.py``,
``test_top_inflate_perf.py``, ``test_top_inflate_state.py``, ``-k cfg1``: 17 passed), the
inflate lane bench ``dv/tests/unit/test_inflate_lane.py`` (6 passed) and the
elaboration check of ``make elab`` for both configurations (Yosys, 0 problems each) were run
on this RTL. The rest of ``make test`` and ``make coverage`` were not.

On the RTL with the far reads (section "History past 32 KiB"), with the checkers bound:
``verilator --lint-only -Wall`` and ``slang`` on both configurations and ``make elab`` pass;
``test_top_zstd.py -k cfg1`` (7 sets) and ``-k cfg0`` (the 7 sets, ``large`` included, and
the gather test) pass, and ``test_top_zstd_rate`` passes with 0.973 output bytes a cycle per
lane (two 512 KiB jobs, 1,048,576 bytes in 538,783 cycles; the design aim is 4: missed, far
matches bound it, section "History past 32 KiB"); with a 4-entry resolved FIFO it gave 0.46.
``test_top_inflate.py -k cfg1`` (4 of its 8 bring-up cases, and the inflate lane bench
``dv/tests/unit/test_inflate_lane.py``, 6, on the final requester; all 8 and
``test_top_inflate_state.py -k cfg1`` on the requester before its several far reads in flight)
pass. The rest of ``make test``, ``make coverage`` and ``make synth`` were not run on it.

On the RTL of section "Synthesis of the compressed-block decoder" before it met the far reads
(the Huffman tables four entries a word, the windows', sequence decoder's and block walk's registers): the whole of
``test_top_zstd.py`` in both configurations (14 passed; ``large`` and ``test_top_zstd_rate``
the expected failures above; the rate test's two server jobs took 22,436 cycles, 5 more than
on the RTL before), ``make lint`` and ``make elab`` (pass), and the inflate lane bench
``dv/tests/unit/test_inflate_lane.py`` (6 passed). The rest of ``make test`` was not run.

On the RTL with the registered requests of section "Hierarchical synthesis of the block
decoder", with the checkers bound (``amp_zstd_fwd_chk`` among them): ``make lint`` (passes),
``make elab`` (passes), the Zstandard top-level tests of ``dv/tests/top/test_top_zstd*.py`` in
both configurations and ``dv/tests/unit/test_unit_zstd_wr_ck.py`` (68 passed, run by pytest
with 3 workers and coverage off, not by ``make test``; the two long cases,
``test_top_zstd_rate`` and one of ``test_top_zstd_wr_err_corners``, left out as ``make test``
leaves them out).
``test_top_zstd_rate`` (``make test-long``) was not run on it, so its figure is of the RTL
before; by section "Latency and throughput" the registers add at most 8 cycles a block and none
a field. The rest of ``make test`` was not run on it.

Synthesis of the compressed-block decoder
-----------------------------------------

The block decoder alone, through its synthesis wrapper ``amp_zstd_blk_flat`` (the decoder's
ports unchanged; it is the same logic in both configurations, so one configuration stands for
both), slow corner, 500 MHz, before placement (``syn/unit.sdc``, 20% of the period on every
port)::

   make synth SYNTH_TOP=amp_zstd_blk_flat CONFIG=0

========================== ==================== ====================
\                          before: one entry    first pass of the
                           a word               changes below
========================== ==================== ====================
cells                      81,477               82,745
flops (``DFFHQx4``)        8,636                9,365
area with macros (um2)     125,634.0            123,156.3
``fakeram7_2048x39``       32                   32
``fakeram7_64x21``         148                  20
``fakeregfile_128x64``     0                    16
worst setup slack (ps)     -719.0               -33.7
total negative slack (ps)  -348,504.8           -213.9
========================== ==================== ====================

The "before" paths, from an extra ``report_checks`` on that netlist (worst path to each
endpoint, grouped): the Huffman table unit's entry write into the 128 table macros, through
the table address multiplexer and its 32-tile fan-out (-719.0 ps, 768 endpoints); the block
walk's error offset (-510.1 ps, an output port); the forward window's position through the
walks to the forward window's request, the block-RAM arbiter and the 16 block-RAM macros'
address pins (-419.9 ps); the sequence decoder's table output through the extra-bit count and
the bits-left check into backward window 0's position and refill (-221.0 ps); the backward
windows' 512 word registers (-205.7 ps). What changed for them:

* Huffman tables: four entries a word in two-port register files (section "Compressed
  blocks", storage), the word merge with a registered write port (``amp_zstd_huf_pack``), and
  the next index after each possible code length formed from the window beside the table read
  (``amp_zstd_huf_dec``): no multiplexer on the read address, a 4-tile read.
* Forward window: its block-RAM request is made from its registers only (a word granted in a
  seek's cycle is dropped), and an advance waited on an 8-bit add with a carry select of the
  word index (the window has since registered its users' requests: section "Hierarchical
  synthesis of the block decoder").
* Backward window: the shift and the mask of ``win_o`` registered; the refill decision from the
  9-bit offset and the low bits of ``left_o``; the bounds registered at a load (one cycle).
* Readers of a backward window take their bits before the bits-left check (section
  "Compressed blocks").
* Sequence decoder: the token registered with its codes and extra bits (baseline adds after
  the register, the offset value an OR), the state-update fields registered in the extra-bits
  cycle, each field one shift from the window.
* Block walk: the failure registered with the operands of its offset.

The column "first pass" is the run before the last two changes to the windows (the
backward window's registered bounds and the forward window's carry select), which were made
for its five worst endpoints: backward window 0's bounds from the walks' stream sums (-33.7
ps), its request address (-24.7), its state (-17.1), and the forward window's position and
word register after an advance from the FSE table unit (-9.5, -8.7). The lane's runs below
are on the RTL with those two changes.

The executor is two modules, ``amp_zstd_resolve`` and ``amp_zstd_exec``, the logic of one
executor module moved: a Yosys equivalence check against that one module (``equiv_make``,
``equiv_simple``, ``equiv_induct``, each design flattened, moved registers matched by name and
both copies of the literal total to the one module's, ``FarDataW`` 128 and 256) proved every
output and register equal, cycle for cycle (not a make target), and ``test_top_zstd_rate`` gives
the same figure on both (0.973 output bytes a cycle per lane, 1,048,576 bytes in 538,783
cycles).

Synthesis of the lane with the compressed-block decoder
-------------------------------------------------------

``make synth SYNTH_TOP=amp_inf_lane_flat CONFIG=0`` (server) and ``CONFIG=1`` (bring-up), slow
corner, 500 MHz, before placement: the lane with its copy engine, the Deflate decoder and this
decoder.

========================== =============== =============== ===============
\                          one entry a     four entries a  four entries a
                           word, server    word, server    word, bring-up
========================== =============== =============== ===============
cells                      367,646         374,432         367,995
flops (``DFFHQx4``)        28,009          28,774          27,711
area with macros (um2)     not noted       170,579.8       169,320.1
RAM macros                 230             118             112
worst setup slack (ps)     -484.9          +99.4           +62.7
total negative slack (ps)  -518,619.5      0.0             0.0
========================== =============== =============== ===============

The first column is the run on the decoder before this page's timing and storage changes
(bring-up then: 360,111 cells, 224 macros, -741.4 ps, total -504,409.9 ps), the other two on
those changes before the far-history read-back (this release's RTL: below). Server macros there:
32 ``fakeram7_2048x39`` (block and literal RAMs), 16 ``fakeregfile_128x64``
(Huffman table copies) and 20 ``fakeram7_64x21`` (sequence tables) of this decoder, and the
Deflate decoder's and copy engine's 32 ``fakeregfile_128x64``, 8 ``fakeram7_256x32``, 6
``fakeregfile_32x46`` and 4 ``fakeregfile_64x64``. The five worst server endpoints (worst path
to each, OpenSTA ``report_checks`` on the same netlist): the bit buffer's position to its level
(+99.4 ps) and to the frame layer's content count (+104.1 ps), outside this decoder; the
forward window's position through the literals walk to the sequences walk's position (+112.0
ps) and to backward window 0's registered bounds (+120.9 ps); the block walk's registered
failure offset (+122.1 ps). The worst path into one of this decoder's macros is the offset
table's enable in the sequence decoder (+165.6 ps); the lane's 400th worst endpoint is at
+196.7 ps. Bring-up (112 macros: this decoder's 68, and 34 ``fakeregfile_128x64``, 8
``fakeram7_256x32`` and 2 ``fakeregfile_64x64``): the four worst endpoints are the abort
input into the Deflate controller's restore counters (+62.7, +77.1, +106.8, +112.4 ps), the
fifth backward window 0's registered shift into the sequence decoder's offset-table enable
(+124.4 ps).

On the release's RTL before the registered requests of section "Hierarchical synthesis of
the block decoder" (with the far-history read-back, section "History past 32 KiB"; the
write checksum's entry per burst, ``doc/units/inflate_lane.rst``; the frame layer's content
count added from a registered block size, section "Frame walk"), the server lane (``make synth
SYNTH_TOP=amp_inf_lane_flat CONFIG=0``) has 412,787 cells, 35,140 flops and the same 118
macros, worst setup slack +94.9 ps, total 0: the worst path is the forward window's position
(``u_fwd.pos_o``) into the sequences walk's position (the table's +112.0 ps path); the content
count's worst input path is at +400.9 ps. The bring-up lane (``make synth
SYNTH_TOP=amp_inf_lane_flat CONFIG=1``) has 384,654 cells, 31,247 flops, 171,684.8 um2 with its
112 macros (this decoder's 68, and 34 ``fakeregfile_128x64``, 8 ``fakeram7_256x32`` and 2
``fakeregfile_64x64``), worst setup slack +83.5 ps, total 0: the worst path is the bit
buffer's window register (``u_bitbuf.win_q``) into the Deflate decode loop's entry valid
(``u_decode.ent_vld_q``), outside this decoder; this decoder's worst paths are the forward
window's position into backward window 0's registered bounds (+87.9 ps) and into the sequences
walk's state (+90.3 ps). The lane has not been synthesized since those registers were added.

Hierarchical synthesis of the block decoder
-------------------------------------------

The bring-up top synthesized hierarchically (``doc/known_issues.rst``, "Timing and layout")
failed at -441.7 ps on one cycle through four modules that such a run keeps apart: the
forward window's position through its view, the block walk, the sequences walk and the FSE
table unit's description parser, back into the forward window's position and word registers.
The lane synthesized flat passed on the same cycle, since flattening optimises across the
boundaries. Its smallest wrapper that holds the four modules is the block decoder's,
synthesized with the flow's hierarchical option (the flow keeps the larger modules apart, the
four of that cycle among them, and flattens small ones such as ``amp_zstd_lit_hdr`` into
their parent; slow corner, 500 MHz, before placement, ``syn/unit.sdc``: 20% of the period on
every port)::

   SYNTH_HIERARCHICAL=1 make synth SYNTH_TOP=amp_zstd_blk_flat CONFIG=1

The RTL now registers, each where a user's decision from the forward window's view meets
another module (sections "Compressed blocks" and "Latency and throughput" above give the
cycles):

* the forward window's requests, advance and seek, at its ports (forward bit window, above);
* the description parser's limits, taken at its start (``doc/units/zstd_tables.rst``), so
  its advance does not depend on the requester's kind in the cycle of a start;
* the FSE table unit's request in the sequences walk (kind, mode, symbol and start from
  registers);
* the sequences walk's start and position in the block walk;
* the streams' start and their backward windows' loads in the block walk, with the stream
  bounds from their registers;
* the literals section header, the tree description's header and the jump table, read in the
  block walk from a registered copy of the view (one cycle a header).

========================== ================ ================ ================
\                          before, bring-up after, bring-up  after, server
                           (``CONFIG=1``)   (``CONFIG=1``)   (``CONFIG=0``)
========================== ================ ================ ================
cells                      100,693          100,895          101,572
flops (``DFFHQx4``)        11,013           11,101           11,230
area with macros (um2)     125,533.5        125,553.0        125,641.4
RAM macros                 68               68               68
worst setup slack (ps)     -626.9           +130.7           +134.8
total negative slack (ps)  -114,310.6       0.0              0.0
========================== ================ ================ ================

The macros are the decoder's 68 in each run (32 ``fakeram7_2048x39``, 20 ``fakeram7_64x21``,
16 ``fakeregfile_128x64``). Before: the worst path ran from the forward window's position
through its view, the block walk's tree-header checks (the table request), the sequences
walk and the FSE table unit's parser (its advance, then through the kind's limits) back into
the forward window's word register (-626.9 ps, all 128 bits of ``w0_q`` and the position
behind it), as in the top; the parser's bit count (-370.0 ps) and the symbol store's
registers (-294.4 ps) failed on the same cycle. After, bring-up, worst path to each group of
endpoints (an extra ``report_checks`` on the netlist): backward window 0's offset register
through the sequence decoder to the offset and match length tables' enables (+130.7 ps, the
worst path, outside the forward window's cycle); the FSE table unit's advance into the
forward window's advance register, the loop that failed (+350.9 ps); the parser's bit count
(+377.5 ps); the block walk's state (+434.1 ps); the sequences walk's position (+688.0 ps);
the forward window's word register (+1,484.5 ps). The server run gives the same slacks on
these groups (the logic is the same; the configuration sets only the far data's width), its
worst path the same backward-window path, to the match length table's enable (+134.8 ps).
The bring-up area and cell count are within 0.2% of the run before (88 flops more).

The RTL was checked against the forward window before the change by a SymbiYosys run that is
not a make target: the two modules side by side on the same seeks, advances, grants and
words (each block-RAM word the cycle after its grant, an advance only while the view is
valid, a seek after the reset), asserting the same view validity, the same position and
words while valid, and the same block-RAM requests and addresses, from the third cycle on:
proved with ``abc pdr`` and passed by ``abc bmc3`` to depth 40.
