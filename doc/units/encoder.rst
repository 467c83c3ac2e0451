Encoder and bit packer
======================

``rtl/enc/amp_encoder.sv`` turns one lane's token blocks into the segment's compressed bytes, as
``doc/compressed_output.rst`` defines them, and writes them through the lane's write-DMA
requester. It codes each block fixed, dynamic (with the Huffman table builder's codes and
header) or, under ``huff = auto``, as the builder chose, stored blocks included, whose source
bytes it re-reads through the lane's second read-DMA requester. Submodules:

==================== =========================================================================
Module               Function
==================== =========================================================================
``amp_enc_tab``      code-table results of the builder: block codings, two table sets (literal
                     RAM copies and flop tables), header rows
``amp_enc_seq``      segment sequencer: headers, blocks, trailers; one slot group a cycle
``amp_enc_rrd``      source re-read requests of blocks stored under auto, one per stored piece
``amp_enc_win``      code-table window: debug reads of the last loaded table set
``amp_enc_code``     code and extra-bit look-up, three stages
``amp_enc_merge``    one level of the bit-field merge tree
``amp_enc_pack``     bit accumulator, output beats, output FIFO
``amp_encoder_flat`` the encoder with flat ports (``seg_*``, ``blk_*``, ``row_*``, ``htab_*``,
                     ``rd_*``, ``wr_*``, ``win_*``), for unit synthesis only
==================== =========================================================================

Notation: ``W`` tokens per row (8, 4), ``D`` AXI data width in bits (256, 128), ``K`` code-table
entries a beat (8 in both configurations), ``TB`` tokens per block (16384, 4096).

Interfaces
----------

====================== ==============================================================
Port                   Meaning
====================== ==============================================================
``seg``                ``amp_seg_if.dst``: segment command, ``amp_seg_t`` (format, level,
                       huff, first, last, prime_len, seg_len, src_addr, dst_addr,
                       dst_cap)
``rows``               ``amp_tok_row_if.dst #(W)`` from the token buffer: block records
                       (``blk_seg_end``: the segment's last block, ``blk_bytes``: source
                       bytes of the block; used for blocks stored under auto) and token
                       rows (``W`` tokens, count, block end, segment end)
``htab``               ``amp_htab_if.dst #(K)``: the builder's result for each block of a
                       dynamic or auto segment, in block order
``rd``                 ``amp_rd_if.requester``, data width ``D``: source re-read
``trl_*``              trailer input: ``trl_valid_i``, ``trl_checksum_i`` (Adler-32 for
                       zlib, CRC-32 for gzip), ``trl_isize_i`` (source length modulo 2**32)
``wr``                 ``amp_wr_if.requester``, data width ``D``: compressed output
``done_*``             segment result: ``done_valid_o``, ``done_ready_i``, ``done_err_o``,
                       ``done_bytes_o`` (bytes written, from the write DMA)
``busy_o``             a segment is open
``blk_wait_o``         standing between blocks (the debug unit's block hold): idle
                       with no segment command, waiting for the next block's record,
                       or a stored segment waiting for its first row (debug_perf.rst,
                       "Halt and step")
``win``                ``amp_dbg_win_if.tgt``: debug-window reads of the code tables
====================== ==============================================================

The token buffer's block records and rows come on ``rows`` (``amp_tok_row_if``, the interface
the token buffer drives); the trailer values and the segment result are flat signals (the
scheduler has flat ports for them). ``amp_encoder_flat`` gives every
interface port as flat signals named after the interface's (``wr_cmd_valid_o`` is ``cmd_valid``
of ``amp_wr_if``), for unit synthesis.
``done_err_o`` is the first read error of a re-read (``ErrRdSlverr``, ``ErrRdDecerr``) if there
was one, else the write DMA's result.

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
   ``blk_seg_end``, BTYPE = 01) in the cycle the record is taken; the block's rows, one row a
   cycle, until ``row_blk_end``; the end-of-block code (7 zero bits).
#. ``huff = dynamic`` or ``auto``, per block: the block record and the builder's ``HtabInfo``
   are taken together (both come in block order), then by the choice:

   * fixed: as above;
   * dynamic: once the block's table set is loaded, the 3-bit header (BTYPE = 10), the
     builder's header rows (``W`` raw 32-bit fields a group, the last field of the header
     1 to 32 bits), the rows coded with the block's set, and the end-of-block code (symbol
     256 from the set) which releases the set for the block after next;
   * stored: the block's ``B = blk_bytes`` source bytes, at offset ``o`` (the sum of the
     segment's earlier blocks' bytes) from ``src_addr + prime_len``, in pieces of
     ``min(65535, remaining)`` bytes (one empty piece for ``B = 0``): per piece the 3-bit
     header (BFINAL = ``last``, ``blk_seg_end`` and no bytes after the piece), ``LEN`` and
     ``NLEN`` with byte alignment, then the piece's re-read beats as ``W`` raw 32-bit fields
     a group (``W * 32 = D``). The re-read is requested (``amp_enc_rrd``, one range per
     piece) when the block starts; meanwhile the block's rows are taken and dropped.
#. ``huff = stored``: blocks of ``min(65535, remaining)`` bytes from ``seg_len``: the 3-bit
   header (BFINAL = ``last`` and no bytes remain after the block), ``LEN`` and ``NLEN`` with
   byte alignment, then the feeder's literal rows as 8-bit slots, a row a cycle. A row that
   crosses a 65535-byte boundary is issued in two parts (slots outside the part have length 0)
   with the next header between them. With ``seg_len = 0`` the segment is one empty stored
   block.
#. Not ``last``: the empty stored block (header ``000``, alignment, ``00 00 FF FF``).
   ``last`` and zlib: alignment and the Adler-32, most significant byte first; ``last`` and
   gzip: alignment, the CRC-32 and ISIZE, least significant byte first. Both wait for
   ``trl_valid_i``.
#. The flush group (alignment and the end of the stream).

Then it waits for the write DMA's done and reports the segment result. A token-buffer row with
``row_seg_end`` ends the data of the segment in every case, so an input shortened by an abort
still ends the segment (its stored ``LEN`` then overstates the bytes; the job reports
ErrAborted).

The next-state logic is split by function: one block finds whether the current state's action
completes this cycle (``go``), one gives the next state, one the group contents of each issuing
state, one the handshakes; the counters have their own register blocks.

Code tables (``amp_enc_tab``)
-----------------------------

The builder's result for a block is ``HtabInfo`` (choice, cost), and for a dynamic block 40
``HtabCode`` beats (``K = 8`` bit-reversed codes and lengths a beat, bins 0..315 in order) and
the ``HtabHdr`` beats (``rtl/if/amp_htab_if.sv``). The choice goes to a two-entry FIFO for the
sequencer. The codes of the ``s``-th dynamic block go to table set ``s mod 2``, so that the
next block's codes load while the current block is coded. A set is loaded only while it is free,
is full after its last code beat, and is released when the block's end-of-block group leaves
code stage 1 for stage 2, after the block's last table read.

A table entry is the bit-reversed code with a marker bit just above it,
``entry = 1 << len | code_rev``: 16 bits hold any code of up to 15 bits, and the length is the
position of the highest set bit. Each token slot needs one literal/length and one distance
look-up a cycle, so the tables are replicated or multiplexed per slot:

================== ====================================== =================================
Table              Size                                   Implementation
================== ====================================== =================================
literals 0..255    per slot: 2 sets x 64 rows x 4 entries ``W`` ``amp_ram_2p`` of 128 x 64
                   (row ``{set, literal[7:2]}``)          (one ``fakeregfile_128x64`` each:
                                                          8 macros a lane, 4 in bring-up)
bins 256..285      2 sets x 30 x 16 bits                  flops, a 60:1 read multiplexer
                                                          per slot
distance bins      2 sets x 30 x 16 bits                  flops, a 60:1 read multiplexer
                                                          per slot
header rows        ``64 / W`` rows of ``W`` x 32 bits     ``amp_fifo_sync`` (flops) and a
                   (+ count, end, last-field bits)        staging row of ``W`` fields
================== ====================================== =================================

The literal table alone is 2 x 256 x 16 = 8192 bits, past the flop-array limit; per slot it
fills exactly one 128 x 64 two-port macro (the four-entry row is what makes one macro enough;
with 19-bit entries three would fit a row and each slot would need two macros). Flop copies of
the literal table (8192 flops and a 256:1 multiplexer of 16 bits per slot, about 40,000 cells a
lane) would be larger than the eight macros. The 30-entry tables are flops (1,920 bits for
both), shared by the slots through multiplexers. The literal RAM's write port is a register
broadcast to the ``W`` copies (one row a cycle: a literal code beat of ``K = 8`` entries takes
two cycles); the read port of slot ``s`` is addressed from the group register.

The header FIFO holds 64 beats plus the staging row: a whole header (at most
``14 + 3 * 19 + 7 * 316`` bits, 72 beats) in the server configuration; in bring-up the longest
headers make the builder wait until the sequencer takes the first rows.

Code-table window (``amp_enc_win``)
-----------------------------------

The encoder's ``win`` port (``amp_dbg_win_if.tgt``, the path's ``win_codes[l]``) is the
debug window's WIN_CODES target (``doc/units/debug_perf.rst``, "Debug window"). It reads the
table set that was loaded last (the codes of the lane's latest dynamic block; the set stays
readable after its release until the next dynamic block's codes overwrite it). Words:

================ ===============================================================================
Word address     Contents
================ ===============================================================================
0 .. 285         literal/length symbol ``a``: bits 14:0 its code bit-reversed (the first bit
                 sent in bit 0, bits at and above the length 0), bits 19:16 the code length
                 (0: the symbol has no code), bits 31:20 and 15 zero
286 .. 315       distance symbol ``a - 286``, in the same form
316 and above    past the end: ``rsp_err``
================ ===============================================================================

Literals 0..255 are read through the read port of the slot-0 literal RAM copy, in a cycle when
the code look-up does not read it (``req_ready`` is low while it does); bins 256..285 and the
distance bins are read from the flop tables. The answer (``rsp_valid``) comes 2 cycles after
the request is taken. Before the lane's first dynamic block since reset the words are the RAM's
and flops' unwritten contents. Reading changes nothing the encoder codes: the code look-up
has priority on the shared read port.

Tests: ``test_top_dbg_halt_window[*-compress]`` reads words 0 to 315 of every compression
lane after a dynamic one-lane job, halted at the job boundary, against the canonical codes
and lengths of the model's last dynamic block, and word 316 (SLVERR);
``test_top_dbg_halt_block_window`` reads them at each block boundary of a dynamic job against
that block's codes. Both run in both configurations.

Code look-up (Deflate spec., sections 3.2.5 to 3.2.7)
-----------------------------------------------------

* Fixed literal ``v``: 8 bits ``0x30 + v`` (``v < 144``) or 9 bits ``0x190 + v - 144``.
* Length ``L``: ``u = L - 3``; ``u < 8``: code ``257 + u``, no extra bits; ``L = 258``: code
  285, no extra bits; otherwise ``e = msb(u) - 2`` extra bits of value ``u mod 2**e`` and code
  ``257 + 4 e + (u >> e)``. Fixed: codes 257..279 are 7 bits (``code - 256``), 280..285 are 8
  bits (``0xC0 + code - 280``).
* Distance ``d``: ``u = d - 1``; ``u < 4``: code ``u``, no extra bits; otherwise
  ``e = msb(u) - 1`` extra bits of value ``u mod 2**e`` and code ``2 e + (u >> e)``; fixed: 5
  bits.
* Dynamic: the literal from the slot's RAM copy, the length symbol and symbol 256 from the
  flop table of bins 256..285, the distance symbol from the distance table.
* Fixed Huffman codes are bit-reversed (wiring) and dynamic table entries are bit-reversed by
  the builder, so that the whole stream is packed least significant bit first. A slot is at
  most 15 + 5 + 15 + 13 = 48 bits (a dynamic match), a fixed match 31 bits.

Pipeline at 2 ns
----------------

======== ==========================================================================
Stage    Work
======== ==========================================================================
seq      group register (tokens, or raw fields; slot range; align; flush; table set)
code 1   per slot: leading-one position of ``L - 3`` and ``d - 1``, symbol numbers, extra
         values (masks); fixed codes; raw fields masked to their length (the bytes of a
         re-read beat past its count are undefined); the literal RAM copies are read
         (address from the group register)
code 2   per slot: literal entry from the RAM row, flop-table entries (60:1 multiplexers),
         entry decode (highest set bit)
code 3   per slot: parts joined into one field of up to 48 bits and its length (three shifts
         by at most 35)
merge    ``log2(W)`` levels (3 server, 2 bring-up): pairs joined, ``a | b << len_a``; level
         ``m`` shifts by at most ``48 * 2**(m-1)``; a group is at most ``48 W`` bits (384,
         192)
pack P0  position: the fill level after alignment plus the group length (the packer's only
         loop, a 10-bit add), the number of beats the group completes (0, 1 or 2)
pack P1  the group shifted by the start position's low 5 bits
pack P2  the group shifted by the start position's multiples of 32 (to ``D + 48 W`` bits)
pack P3  joined to the held bits (``acc | group``), 0 to 2 beats written into the output
         FIFO, the rest (1 to ``D`` bits) kept
out      output FIFO: two banks of two beats; beats go to the banks alternately and are read
         alternately, so two beats can be written in a cycle and one read; ``wr_dat_*`` come
         from the head of the bank in turn
======== ==========================================================================

The whole pipeline advances together on one enable, high while each output bank has room for a
beat (registered levels only, no path from the write DMA's ready). A group of at most
``48 W <= 2 D`` bits and at most ``D`` bits held give at most two beats and leave at most ``D``
bits; the flush (at most ``D`` bits rounded up to whole bytes) is always a single beat.

Latency: a token row reaches the write data port ``8 + log2(W)`` cycles after the sequencer
takes it (11 server, 10 bring-up). Throughput: one row of ``W`` tokens a cycle (fixed,
dynamic), ``W`` bytes a cycle (stored segment) or one ``D``-bit read beat a cycle (stored under
auto), as long as the output stays under one beat a cycle; a group that completes two beats
stalls the pipeline for one cycle. Each fixed block costs two extra cycles (header and
end-of-block groups), a dynamic block ``2 + ceil(n / W)`` for ``n`` header beats; a block of a
dynamic or auto segment waits for the builder's result, and a dynamic block for its table set
(40 code beats, 72 cycles to load at one beat a cycle).

Timing
------

Synthesis and pre-placement timing of the unit alone (``amp_encoder_flat``, since a synthesis
top has flat ports), server configuration, slow corner, 2 ns clock with 20% of the period as
input and output delay (``syn/unit.sdc``), on earlier RTL of this tree: the encoder was not
synthesized alone on this release's RTL (``doc/known_issues.rst``). Measured with

.. code-block:: text

   make synth SYNTH_TOP=amp_encoder_flat CONFIG=0 \
     MACROS="fakeram7_128x64 fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32 fakeram7_256x34 \
     fakeram7_64x21 fakeram7_64x25 fakeram7_64x256 fakeram7_64x28 fakeregfile_128x64 \
     fakeregfile_32x46 fakeregfile_64x64"

on that RTL: worst setup slack +819.6 ps, no failing path; 103,243 cells, 11,739 flops, 8 macros
(``fakeregfile_128x64``, the literal-table copies), cell area 14,903 um2 (macros included). The
worst path runs from the token buffer's ``row_count_i`` through the stored-row arithmetic of
the sequencer to ``row_ready_o`` (port to port); the packer's shifts, the merge tree and the
table read multiplexers have more slack. The largest flop groups: pipeline registers of the
code stages, merge tree and packer (about 5,500), the header FIFO and staging row (2,400), the
output FIFO (1,050), the flop tables (1,920). Not run: the bring-up configuration, placement.

Handshakes and hazards
----------------------

* ``wr``: the command is issued before the first data beat and ``done`` is awaited before the
  segment result; commands of two segments never overlap.
* ``htab``: every block record of a dynamic or auto segment is matched by one builder result,
  in block order; the encoder takes ``HtabInfo`` while its coding FIFO has room, code beats
  while the set to load is free, header beats while the header FIFO has room. The set of
  block ``k + 2`` can only be busy while block ``k`` is still being read, and the token buffer
  closes block ``k + 2`` only after block ``k`` has left its half, so in practice the builder is
  not held.
* Table sets: the set a dynamic group uses is full from before its header is issued until its
  end-of-block group has passed code stage 1; the literal RAM write of a set is at least two
  cycles before that set's first read, and a read never meets a write of the same set.
* The accumulator keeps every bit above its fill level at zero (slot fields are masked to their
  lengths), so alignment pads with zeros without a mask; the accumulator register is ignored
  while nothing is held (out of reset, after a flush).
* The flush emits the rest, rounded up to whole bytes, as the beat with ``dat_last``; since at
  least one bit is always held, the last beat has at least one byte.
* Re-read (``rd``): one range per stored piece, so each returned range is one piece. An error
  beat ends its piece early; the piece's ``LEN`` then overstates the bytes and the segment
  result reports the read error. The re-read is never cancelled (``rd.abort`` stays low): a
  job abort cuts the token input short, not the re-read, which runs to its end. ``rd.idle``
  is not needed.
* Checkers (``dv/assertions/amp_enc_chk.sv``, ``amp_enc_tab_chk.sv``, bound in
  ``amp_enc_bind.sv``): valid/ready rules of ``htab``, the order and kinds of its beats, block
  record and coding taken together, re-read requests (pieces of 1 to 65535 bytes) and beats,
  write beats, writes only into free table sets, releases of full sets, dynamic groups only
  with their set loaded.
* ``dv/assertions/amp_tok_row_chk.sv`` (bound to the ``rows`` port by
  ``amp_tok_row_bind.sv``): on the block records and on the token rows, valid held until
  ready with the payload stable, a row count of at most ``W``, valid and ready known; while
  ``blk_wait_o`` is 1 no block record and no token row is taken.

RAMs
----

``W`` literal-table copies, ``amp_ram_2p`` of 128 x 64 (``fakeregfile_128x64`` with
``AMP_ASAP7_MACROS``): 8 macros a lane in the server configuration (32 for the four lanes), 4 a
lane in bring-up. Everything else is flops: the flop tables (2 x 2 x 30 x 16), the header FIFO,
the output FIFO (4 x ``D + 7`` bits) and the pipeline registers.
