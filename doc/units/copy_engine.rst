Copy engine
===========

``rtl/copy/`` holds one copy engine per inflate lane: ``amp_copy_engine`` (history, copy and
replication, bypass), ``amp_copy_cksum`` (output checksum, cut at the write's burst boundaries,
and the checksum before the first failed burst) and ``amp_copy_pack`` (packing to AXI width and
the write-DMA requester).

Function
--------

The engine takes the lane's commands in order and turns them into the output byte stream:

* ``LIT``: 1 to 16 literal bytes (one byte from a Huffman block, up to 16 from a stored block);
* ``COPY``: length 3 to 258 (or fewer, 1 to 257, for a copy that the lane cut to the
  destination's room), distance 1 to 32768, from the history of the last 32768 output bytes;
* ``END``: the end of the job's output; the packer sends the last beat.

The stream goes to the lane's ``amp_wr_if`` at the AXI width, to the checksum unit
``amp_cksum #(.Bytes(16))`` at the packer's input, and 16 bytes a cycle to the XXH64 unit
``amp_zstd_xxh64`` of Zstandard frames (``doc/units/zstd_decoder.rst``). The history is 32 KiB
per lane in both
configurations (``amp_cfg_pkg::InflateHistBytes``).

Interfaces
----------

================== ======================== ==================================================
Port               Type                     Use
================== ======================== ==================================================
``clk_i, rst_ni``  in                       clock, synchronous active-low reset
``start_i``        in                       new job: output position 0, checksum cleared
``dst_addr_i``     in                       destination address (with ``start_i``)
``dst_cap_i``      in                       destination capacity (with ``start_i``)
``wopen_*``        in                       a further write (context record): address, capacity
``ck_load_*``      in                       checksum state load: CRC-32 and Adler-32 so far
``ck_adler_i``     in                       the job's checksum is Adler-32 (zlib), else CRC-32
                                            (for ``ck_snap_o``)
``cmd_*``          valid/ready              commands from the lane's FIFO (kind, mode, data)
``idle_o``         out                      no command in the pipeline or the packer
``crc_o``          out                      CRC-32 of the output so far
``adler_o``        out                      Adler-32 of the output so far
``ck_busy_o``      out                      checksums (and ``ck_snap_o``) not final
``ck_snap_o``      out                      checksum of the output before the first burst not
                                            answered OKAY (section "Checksum after a write
                                            error")
``xxh_clear_i``    in                       XXH64 state reset (a Zstandard frame starts; also
                                            with ``start_i``)
``xxh_final_i``    in                       XXH64 of the bytes so far wanted (the engine idle)
``xxh_done_o``     out                      one cycle: ``xxh_value_o`` final
``xxh_value_o``    out                      XXH64 (seed 0) of the output since the clear
``done_*``         valid (pulse)            write finished: error and bytes written
``wr_err_o``       out                      a burst of the open write was answered SLVERR or
                                            DECERR (``amp_wr_if.ack_err`` once the write's
                                            command was accepted)
``wr``             ``amp_wr_if.requester``  destination writes (the job's output, the record)
``win_en_i``       in                       debug-window reads allowed (lane idle or held)
``win``            ``amp_dbg_win_if.tgt``   debug-window reads of the history
================== ======================== ==================================================

Pipeline
--------

===== =====================================================================================
Stage Work
===== =====================================================================================
C0    takes a command; a copy is cut into chunks of up to 16 bytes, one a cycle. For a
      chunk at output position ``P`` (kept here, 15 bits) the source is ``S = P - distance``;
      the history words ``S / 16`` and ``S / 16 + 1`` are read, one from each bank. C0
      computes where each byte C1 produces comes from: for each of the 16 chunk lanes the
      bypass selection (tail register or RAM, and the tail index); from these, for each of
      the 32 bytes of the merged assembly word and each of the 32 bytes of the next tail,
      whether it is kept (assembly bytes below ``P mod 16``), a tail byte (and which) or a
      RAM byte; and three rotation amounts
C1    the RAM pair (32 bytes as read, even word first; a literal in its place) is rotated
      three times, by ``S mod 32`` (the chunk in lane order), ``S mod 32 - P mod 16`` (the
      chunk placed in the assembly word) and ``S mod 32 + n`` (the chunk placed at the end
      of the tail); each produced byte is then one select of kept, tail or rotated byte. The
      chunk goes to the chunk FIFO (4 entries) and the XXH64 unit, the merged word to the
      history write and the assembly register, the next tail to the tail register
Cut   ``amp_copy_cksum``: the chunk FIFO's head, cut at a burst boundary, enters a register
      slice; a piece leaving it goes to the packer and, if it is output (OUT), to
      ``amp_cksum``
Pack  the pieces are packed into beats of ``D/8`` bytes (see below)
===== =====================================================================================

Throughput: one command, or one 16-byte chunk of a copy, per cycle: a literal takes one cycle,
a copy ``ceil(length / 16)`` cycles. C0 stops while the chunk FIFO level (a register) is above
1, so the one chunk in C1 always has room; C1 never stalls.

Latency: 2 cycles from a command to the chunk FIFO, two more to the packer (one of them the
cut's slice); a chunk that crosses a burst boundary leaves the chunk FIFO in two cycles, one
in every ``B / 16`` chunks of 16 bytes at most (16 server, 8 bring-up; ``B`` below). A literal
command
carries 1 to 16 bytes (the lane sends two for a literal pair, up to 16 for stored data), so
literal runs pass at more than one byte a cycle.

History RAMs
------------

Two banks of 1024 words of 16 bytes, even and odd words (word ``w`` in bank ``w mod 2`` at
address ``w / 2``), each an ``amp_ram_2p`` of 1024 x 128 bits: one read and one write per cycle,
read latency 1, a same-cycle read of a written address returns the old word. Any 16 bytes from
any byte position lie in two consecutive words, which are in different banks, so a chunk needs
one read of each bank. With ``AMP_ASAP7_MACROS`` each bank is tiled from ``fakeregfile_128x64``
macros (8 rows by 2 columns, 16 macros a bank, 32 a lane): the one-port ``fakeram7`` macros
cannot read and write in the same cycle.

Writes are whole aligned words: the output bytes are gathered in the assembly register (the
bytes of ``P`` rounded down to 16 up to ``P``), and a word is written when it is complete. A
chunk of at most 16 bytes completes at most one word, so one write port per bank is enough
(and there is no need for byte write enables, which the two-port macros' wrapper does not
offer).

Read-after-write hazard and the bypass
--------------------------------------

A read in C0 in cycle ``t`` does not see the word written by C1 in cycle ``t`` (same-cycle read
returns old data), nor the bytes still in the assembly register. These bytes are always the
last ``(P mod 16) + 16 <= 31`` bytes before the chunk's position. The tail register holds the
last 32 output bytes (updated by C1 each cycle, so it already holds the previous chunk), and a
byte lane whose source is at most 32 bytes back takes its byte from the tail register; every
older byte is in a word written at least one cycle before the read.

Replication: for a distance ``d < 16`` the chunk would read bytes it is itself producing. Lane
``k`` of the chunk then takes tail byte ``d - (k mod d)`` back, which repeats the last ``d``
bytes; ``k mod d`` comes from a constant table per lane (no modulo operator). Each later chunk
of the same copy uses the same rule on the tail register, which by then holds the previous
chunk. Distances 16 to 32 mix tail and RAM bytes lane by lane; larger distances read the RAM
only.

Debug window (``amp_dbg_win_if.tgt``, path port ``win_hist[i]``)
-----------------------------------------------------------------

The debug unit reads the history through the window (``doc/units/debug_perf.rst``, section
"Debug window"). Word address ``k`` (32 bits each) holds history bytes ``4k`` to ``4k + 3``,
byte ``4k`` in bits 7:0. History byte ``b`` is the byte of the history RAMs at ring position
``b`` (``0 <= b < 32768``): address 0 is the RAMs' first byte (row 0 of the even bank), not
the oldest byte. Output byte ``n`` of the lane's stream (counted since the job start, or since
the restored history's first byte) is at ring position ``n mod 32768``, so the newest byte is
at ``(P - 1) mod 32768`` and, once 32,768 bytes have been written, the oldest at ``P``.
Addresses ``k >= 8192`` answer ``rsp_err``. Bytes never written since reset read whatever the
RAMs hold (the history is not cleared: neither by reset nor by a job start); the bytes of
the current partial word, still in the assembly register, are answered from it.

Timing: a request is taken (``req_ready``) in a cycle in which the lane allows window reads
(idle or held: ``win_en_i``) and C0 issues no history read; it reads word ``k / 4`` of the
16-byte history (bank ``(k / 4) mod 2``, row ``k / 8``) and answers one cycle later with
``rsp_valid`` and the four bytes (the assembly register's bytes replace those below ``P`` in
the word that holds ``P``). A request while the lane runs waits until it is held or idle.
One request at a time, as the interface allows.

Packing and the write-DMA requester (``amp_copy_pack``)
-------------------------------------------------------

An accumulation buffer of ``D/8 + 16`` bytes takes a chunk at its fill position while at most
``D/8`` bytes are held after this cycle's beat. A full beat is sent only once more bytes are
known to follow or ``END`` has arrived, so the last beat (``dat_last``) always carries at least
one byte. The write command (``dst_addr``, ``dst_cap``) is sent just before the first beat; a
job that produces no byte sends no command and waits for no done. After ``END`` the engine
waits for ``done_valid`` and reports ``done_err`` and ``done_bytes`` to the lane.

Checksum after a write error (``amp_copy_cksum``)
-------------------------------------------------

The completion record's checksum of a decompress job is that of the bytes produced, which after
a destination write error are the bytes before the first failed burst, while the engine has
sent the checksum unit every output byte, also those after it. The write DMA cuts a write into
bursts at 8-beat aligned blocks (``amp_wdma_pack``): every burst but the first starts at a
block, so, at output offsets, burst ``k >= 1`` starts at ``b_k = k * B - (dst_addr mod B)``
with ``B = 8 * D/8`` bytes, 8 beats (256 server, 128 bring-up; for an aligned destination
``b_k = k B``, otherwise the first burst is short).

* Cut: ``dist`` (9 bits) counts the output bytes left to the next boundary, from
  ``B - (dst_addr mod B)`` at the start; an OUT chunk longer than ``dist`` leaves the chunk
  FIFO in two pieces, ``dist`` bytes and the rest (a 16-byte right shift by the bytes already
  sent). A chunk holds at most one boundary (``B > 16``). RAW chunks (the record's writes) and
  ``END`` pass whole.
* Snapshots: a piece that ends at a boundary is tagged; its checksum is final in the checksum
  unit 5 cycles (CRC-32, Adler-32's ``s1``) and 9 cycles (``s2``) later, and enters the
  snapshot FIFO (Adler-32 for a zlib job, else CRC-32; flops: ``MW + 8`` entries of 32 bits,
  1,280 bits server, 384 bring-up). Boundaries are at least ``B / 16`` pieces apart, so one
  held word covers the two capture times. The snapshots waiting are those of bursts not yet
  answered: at most the ``MW`` bursts awaiting B, the bursts the write DMA holds before
  their grant (its 16-beat staging region and packer registers: 3) and those in the packer
  and in capture, below ``MW + 8``. So the FIFO fills only when responses stop, that is after
  an error response (the write DMA stops ``ack_beats``), when the later snapshots are no
  longer wanted: a snapshot that finds it full is dropped. The cut never waits for the FIFO
  (waiting could hold the bytes that complete the bursts whose responses would free it).
* Answers: ``snap`` starts as the job's initial checksum (1 or 0, or the loaded state of a
  restored job) and is the checksum at the start of the first burst not yet answered OKAY.
  ``nb``, the first beat of the next burst counted from the write's first beat
  (``8 - (dst_addr / (D/8)) mod 8``, then plus 8), is compared with ``amp_wr_if.ack_beats``;
  while ``ack_beats >= nb`` and the FIFO holds a snapshot, its head replaces ``snap``. The
  write DMA stops ``ack_beats`` at a write's first error response, so ``snap`` ends as the
  checksum of the bytes before the first failed burst. Only the job's destination write moves
  it (a further write, the record's, freezes it).
* ``ck_busy_o`` is high while a chunk waits in the FIFO or the slice, the checksum unit is busy,
  a snapshot is in capture or a head is due: the lane reads the checksums only after it.

Cost: one cycle in every ``B / 16`` cycles of a lane that writes 16 bytes a cycle (a stored
block); the inflate lane's decode loop, at 1 to 2 symbols a cycle, does not reach that rate.

Timing
------

Pre-placement timing at the slow corner and 500 MHz, 20% of the period of delay on every port,
of the engine alone::

   make synth SYNTH_TOP=amp_copy_engine CONFIG=0 MACROS="fakeregfile_128x64"

(the engine then had flat ports; ``amp_copy_engine_flat #(Config)`` now gives it flat ports
for unit synthesis, ``SYNTH_TOP=amp_copy_engine_flat``, not run yet)

and inside the lane (``doc/units/inflate_lane.rst``, section "Timing"), in both runs with
``syn/unit.sdc`` (every input and output has 20% of the period of delay).
``amp_copy_cksum`` (the cut at burst boundaries, its slice and the snapshot FIFO) came after
these runs and has not been synthesized: its longest paths by construction are the cut (a 5-bit
subtract and a 9-bit compare from the chunk FIFO's head to the slice's valid and the FIFO's
read) and the snapshot pop (a 32-bit compare of two registers to the FIFO's read and the
busy output).

Engine alone: worst slack +164.3 ps, total negative slack 0; 67,404 cells (16,162 um2 with
the macros), 3,442 flops, 32 ``fakeregfile_128x64`` macros (the two history banks). The worst
path is from the ``cmd_i`` input port (its 400 ps of input delay) through the source address
``P - distance`` to the history read address, a path that inside the lane starts at the
command FIFO's register. C1's worst endpoint, the assembly register, has +410.0 ps: after the
history read (the macro output and the wrapper's 8:1 row multiplexer) there are the five
levels of one 32-byte rotation and two of select; the selects are registered in C0 (their
indices come from ``P``, ``S``, the distance and the chunk length, all known there), and the
swap of the even and odd word is part of the rotation amount. The earlier C1, which rotated
the pair by ``S mod 16``, chose tail or RAM per lane, then placed the chunk at ``P mod 16``
with a second byte multiplexer and chose the assembly register's next half, had +38.2 ps.

Context record
--------------

The copy engine's part of a stateful job (``doc/descriptors.rst``, section "Context record";
``doc/units/inflate_lane.rst``, section "Stateful jobs"): it writes the history back into the
history RAMs on restore, reads it out on save, and carries every write of the record.

Command modes. Each command carries a mode besides its kind:

========= ===============================================================================
Mode      Effect
========= ===============================================================================
OUT       the normal mode: history written, position ``P`` advanced, output to the packer
          and the checksum unit
HIST      history only: written to the history RAMs (and the assembly and tail registers)
          and ``P`` advanced, not sent to the packer or the checksum unit; used for the
          history of a restore (literal commands of up to 16 bytes)
RAW       output only: sent to the packer, not to the checksum unit; the history RAMs, the
          assembly and tail registers and ``P`` are left unchanged. A RAW literal carries up
          to 16 bytes (the replay, tail and header fields of a save); a RAW copy of length
          ``n`` <= 16 and distance ``d`` >= ``n`` reads the ``n`` bytes from ``P - d`` (through
          the same RAM read and tail-register bypass as a copy) and sends them out: the
          history read-back of a save, ``d`` from ``hist_valid`` down to 16
========= ===============================================================================

Write streams. ``start_i`` opens the job's destination write (``P`` 0, checksum cleared, as
before); ``wopen_i`` with ``wopen_addr_i`` and ``wopen_cap_i`` opens a further write on the
same requester without touching the history, ``P`` or the checksum, once the previous write's
done has been reported. Every write ends with an ``END`` command and its ``done_*`` report.
A save is four such writes after the destination's (``doc/units/inflate_lane.rst``).

Checksum load. ``ck_load_i`` (one cycle, while no chunk is in flight) sets the checksum unit's
state from ``ck_load_crc_i`` (the CRC-32 of the output so far, as ``crc_o`` gives it) and
``ck_load_adler_i``; the output that follows continues both checksums (``amp_cksum``'s
``load_i``).

Cycle costs: a HIST literal of 16 bytes or a RAW copy of 16 bytes takes one cycle, as any
command; the restore of ``H`` history bytes takes ``ceil(H / 16)`` cycles and the read-back the
same, plus the packer's beat rate (``D/8`` bytes a cycle). A position ``P`` after a restore is
``H mod 32768``; copies of the new job reach back ``d`` <= ``H`` (the decode loop's history
bound) into the restored bytes, as in one job.
