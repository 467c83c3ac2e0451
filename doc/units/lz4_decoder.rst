LZ4 block decoder
=================

The ``amp_lz4_*`` files of ``rtl/inflate/`` hold the LZ4 block decoder of the inflate lanes
(part of the lane, as its other sub-units): ``amp_lz4_dec`` (the sequence parser, its checks
and the literal and match commands), ``amp_lz4_len`` (the scan of a length's extra bytes) and
``amp_lz4_far`` (matches past the lane's 32 KiB history, read back from the destination).
Every inflate lane has one set; the server configuration has two lanes, bring-up one. The job
format, the record and the error codes are in ``doc/descriptors.rst`` (section "LZ4 blocks");
the format is "LZ4 Block Format Description", section "Compressed block format".

Function
--------

A decompress job with ``format = 4`` runs on an inflate lane like a Zstandard job: the queue
manager checks the descriptor (``amp_qm_check``: format 4 is accepted for decompress; a
compress job with format 4, and a decompress job with format 4 and exactly one of first, last
and middle, complete with ``UNSUPPORTED``), ``amp_inf_path`` gives it to a free lane, and the
lane's controller ``amp_inf_ctrl`` starts the source read and hands the bit buffer and the
command path to ``amp_lz4_dec`` (the controller's walk state ``StZstd``, shared by the two
formats; the lane selects the unit of the job's format by a flag registered with the
descriptor) until the decoder's ``done_o`` or
``fail_o``. The controller then ends the job as it ends a Deflate job (end marker to the copy
engine, write done, read drain, result). The record's checksum is the copy engine's CRC-32 of
the output, as for raw Deflate, and after a destination write error the copy engine's
snapshot of the bytes before the failed burst (``doc/units/copy_engine.rst``, "Checksum after
a write error").

What the LZ4 decoder shares with the lane's other decoders:

* the source reads, their chunking and read cap (``amp_inf_rdreq``) and the input bit buffer
  ``amp_inf_bitbuf``: the decoder reads the 16-byte view ``bytes_o`` at the bit pointer (always
  byte-aligned in an LZ4 job), ``avail``, ``in_end`` and the absolute bit offset, and advances
  the buffer by up to 128 bits a cycle (the lane's advance owner ``AdvByZstd``);
* the command FIFO and the copy engine: literals as ``LIT`` commands of up to 16 bytes and
  matches up to 32 KiB back as ``COPY`` commands of up to 256 bytes, both in ``OUT`` mode
  (history, output, checksums); the copy engine replicates copies of distance below 16;
* the far-read path of the Zstandard executor (``doc/units/zstd_decoder.rst``, "History past
  32 KiB"; ``doc/units/inflate_lane.rst``, "Far reads"): the same requester ports, far mode,
  acknowledged-byte count ``acked`` and rewind of the source, used by ``amp_lz4_far`` with the
  Zstandard resolve stage's piece rule (below).

The Deflate units and the Zstandard frame walk are idle during an LZ4 job.

Interfaces
----------

The lane's interfaces do not change (``doc/units/inflate_lane.rst``, "Interfaces"). Inside
the lane the LZ4 decoder has flat ports, as the lane's other sub-units do.

``amp_lz4_dec #(AvailW, FarDataW)`` (``FarDataW``: the lane's read data width):

====================== ============== ======================================================
Port                   Direction      Use
====================== ============== ======================================================
``clk_i``, ``rst_ni``  in             core clock, synchronous active-low reset
``clear_i``            in             job start: the unit returns to idle
``start_i``            in             one cycle: the controller enters its walk state for an
                                      LZ4 job
``run_i``              in             the job runs (no read error, abort or write error this
                                      cycle); nothing moves while it is low
``src_len_i``          in [31:0]      the source's bytes (``INPUT_END`` offset)
``dst_cap_i``          in [31:0]      the destination's capacity (the room at the job's start)
``far_ok_i``           in             far reads allowed (not a gather job)
``bytes_i``            in [127:0]     16 source bytes from the bit pointer
``avail_i``            in             valid source bits from the bit pointer
``in_end_i``           in             the source's last beat is in the bit buffer
``abs_i``              in [31:0]      absolute bit offset of the bit pointer
``adv_o``              out [7:0]      bit-buffer advance (a multiple of 8, at most 128)
``chunk_valid_o``      out            a command: ``chunk_op_o`` (``LIT`` or ``COPY``),
``chunk_op_o``         out            ``chunk_bytes_o`` (1 to 16, ``LIT``) and
``chunk_bytes_o``      out            ``chunk_data_o`` (the bytes from bit 0; ``COPY``: length
``chunk_data_o``       out [127:0]    in bits 8:0, distance in bits 31:16), ``OUT`` mode
``cmd_room_i``         in             the command FIFO has room for a command
``acked_i``            in [31:0]      destination bytes whose write responses have returned
``far_mode_o``         out            far mode: from a far match's check to its last byte
``far_valid_o``        out            a far read of ``far_len_o`` bytes at destination
``far_ready_i``        in             offset ``far_off_o`` (valid/ready; withdrawn untaken
``far_off_o``          out [31:0]     only when the job stops: a failure or ``run_i`` low)
``far_len_o``          out [31:0]
``far_dvalid_i``       in             a beat of the far read (the read requester's response:
``far_dready_o``       out            ``far_data_i``, ``far_bytes_i``, ``far_last_i``,
``far_data_i`` ...     in             ``far_err_i``; valid/ready)
``done_o``             out            one cycle: the source ended right after a sequence's
                                      literals (status 0, ``consumed = src_len``)
``fail_o``             out            one cycle: the first error; ``fail_code_o``,
``fail_code_o``        out            ``fail_off_o`` (bit offset)
``fail_off_o``         out [31:0]
====================== ============== ======================================================

``amp_lz4_len`` (combinational): ``bytes_i`` and the valid bytes of the view in, the count
of bytes to take (``take_o``, 0 to 16), whether the length ends in the view (``found_o``:
a byte other than 255) and the length's increment from the bytes taken (``inc_o``, 12 bits).

``amp_lz4_far #(FarDataW)``: ``start_i`` with the match's destination offset ``Q``
(``pos_i``), its offset and length; the requester's far ports and the data ports above;
``cmd_*`` (``LIT`` commands of the far data, under ``cmd_room_i``), ``done_o`` (every byte of
the match pushed) and ``fail_o`` with the read's error code.

Sequence parser
---------------

States of ``amp_lz4_dec`` (the view holds the next source bytes; a state that needs ``k``
bytes waits until ``avail >= 8k`` or the source has ended):

============== ===========================================================================
State          Work
============== ===========================================================================
``LzTok``      the token (1 byte): its two fields registered, its offset kept for the
               run's ``OUT_OVERFLOW``. A literal field below 15 is the run's length: its
               room check in this cycle (a 4-bit compare with the room), then ``LzLit``
               (or ``LzOff`` for no literals). Field 15: ``LzLen``. With no byte left
               (the source ended right after a match): ``INPUT_END``
``LzLen``      the length's extra bytes, up to 16 a cycle (``amp_lz4_len``): every leading
               byte of 255 and the first other byte are taken in the cycle; their increment
               ``255 * k + b`` is registered and added to the length in the next cycle
``LzSum``      the last increment added; then ``LzLitChk`` or ``LzMatChk``
``LzLitChk``   a run of 15 or more: its room check (``OUT_OVERFLOW`` at the token)
``LzLit``      the run's bytes as ``LIT`` commands, the least of 16, the run's rest and the
               bytes held a cycle, while the FIFO has room; a source that ends inside the
               run ends the job with ``INPUT_END`` after the bytes it holds are pushed
``LzOff``      with no byte left, the block's end (``done_o``); one byte left,
               ``INPUT_END``. Else the 2-byte offset (little-endian) and its checks:
               ``LZ4_OFFSET`` (0, or past the bytes written), then ``LZ4_HISTORY`` (past
               32768 in a gather job), both at the offset field. A match field below 15
               (length 4 to 18): its room check (``OUT_OVERFLOW`` at the offset field) in
               this cycle, then ``LzMatch`` or ``LzFar``. Field 15: ``LzLen`` from 19
``LzMatChk``   a match of 19 or more: its room check; then ``LzMatch`` or ``LzFar``
``LzMatch``    ``COPY`` commands of up to 256 bytes, one a cycle while the FIFO has room
``LzFar``      a match more than 32 KiB back: ``amp_lz4_far`` until its ``done_o``
============== ===========================================================================

The room and the bytes written are two registers (``room``, from ``dst_cap_i`` at the start,
and ``pos``, from 0), changed by a run's or a match's length in the cycle of its room check
(two 32-bit adders side by side, from registers), so they are exact for the next check,
which comes at least a cycle later. A check uses them before the run or match is pushed, so
nothing of a run or match that fails is written. Lengths are held at ``2**32 - 1``: the
increment's add saturates (the carry out of the 32-bit add selects all ones and sets a flag),
and a length that passed it is ``OUT_OVERFLOW`` whatever the room.

Errors, in stream order (each field is judged once its bytes are in the bit buffer; a field
that the source cuts is ``INPUT_END`` at ``8 * src_len``): the literal length's bytes, the
run's room (at the token), the literals, the offset field (``LZ4_OFFSET``, then
``LZ4_HISTORY``, at the offset field; judged before the match length's extra bytes are read,
so an offset error wins over a source cut in them), the match length's bytes, the match's room
(at the offset field). A far read's ``SLVERR`` or ``DECERR`` ends the job with ``RD_SLVERR``
or ``RD_DECERR`` at the match's offset field (the specification gives no offset for LZ4 far
read-backs; this is the field whose match read it). ``consumed`` of a failed job is
``err_bit_offset / 8`` (``amp_inf_job_result``), ``src_len`` after ``done_o``.

The format's end-of-block conditions 2 and 3 are not checked (``doc/descriptors.rst``): a
block that breaks them decodes as its sequences say. The last sequence's match field is not
read.

Matches past 32 KiB (``amp_lz4_far``)
-------------------------------------

An LZ4 offset is at most 65535, more than the copy engine's 32 KiB history. A match with an
offset above 32768 (in a job that is not a gather job) reads its bytes back from the job's own
destination, with the Zstandard executor's rule (``doc/units/zstd_decoder.rst``, "History past
32 KiB"): ``Q`` is the destination offset of the match's first byte (``pos`` before the
match), ``S = Q - offset`` that of its source byte (``offset <= pos`` was checked, so
``S >= 0``), and the match is read in pieces of up to 256 bytes, each once ``acked >= S + n``
(every byte it reads has had its write response). A piece reads bytes at least ``offset - 256
>= 32,513`` bytes behind its own output, so the bytes it waits for were pushed before the
match or belong to earlier pieces of the same match that are already pushed (an overlapping
far match, longer than its offset, reads its own first bytes): the write path drains without
the lane, so the wait ends.

Far mode is high from the match's room check to its last byte pushed: the read requester then
requests no source chunk and drops the source beats that arrive, issues the far reads once no
source chunk is outstanding (up to 8 server, 4 bring-up in flight), and when far mode ends
requests the source again from the first byte the bit buffer did not take (the rewind,
``doc/units/inflate_lane.rst``, "Far reads"). The bit buffer keeps what it holds, so the
parser reads the next token as if there had been no far read. Unlike a Zstandard block, whose
sequences are all in the block RAM, an LZ4 block's next literals come from the source, so
far mode ends after each far match, and each far match pays the drain of the source chunks in
flight, the far read's latency and the source's new latency (below).

Two stages side by side in ``amp_lz4_far``:

* request stage: per piece, the end ``S + n`` (one 32-bit add), the registered compare with
  ``acked``, the request (held until taken); 3 cycles a piece;
* data stage: takes the far beats of the match's bytes (the pieces back to back) and pushes
  them 16 bytes a cycle as ``LIT`` commands, under the FIFO's room.

Latency and throughput
----------------------

Design figures from the states, not measured by a make target:

* a sequence with short fields (literal and match fields below 15, the match within 32 KiB):
  1 cycle for the token, ``ceil(L / 16)`` for ``L`` literals (0 for none), 1 for the offset
  and ``ceil(M / 256)`` commands for the match, whose bytes the copy engine writes at 16 a
  cycle; the parser takes the next token while the copy engine still writes the match, as
  far as the 8-entry command FIFO allows;
* a length field of 15: 2 cycles more (``LzSum`` and the check) plus one cycle per 16 extra
  bytes (a length of 255 * 16 = 4,080 a cycle);
* literals: 16 bytes a cycle while the bit buffer holds them (the source's rate: about 19
  bytes a cycle server at 200-cycle reads under the read cap);
* a far match: 1 cycle to the request stage, 3 cycles a piece, then the drain of the source
  chunks in flight (up to 4 KiB server, 1 KiB bring-up, a beat a cycle), the far read's
  latency, ``ceil(M / 16)`` cycles of output, and the source's latency after the rewind: at
  200-cycle reads about 450 to 600 cycles a far match (``doc/known_issues.rst``).

Every state waits only on the bit buffer, the command FIFO's room, ``acked`` or the far
read's data, and every loop counts down a length taken from the source: no state waits on a
field's value.

Stages at 500 MHz
-----------------

============================== ==========================================================
Stage                          Logic
============================== ==========================================================
token, offset                  the view's bytes (the bit buffer's 8:1 select) into the
                               fields' registers; the short checks (a 4- or 5-bit compare
                               with the room's low bits, a test of its high bits; the
                               offset against ``pos``: a 16-bit compare and a test of
                               ``pos``'s high bits); ``pos - offset`` and the room and
                               ``pos`` updates, one 32-bit add each, side by side
length scan                    16 byte compares with 255, the valid-byte mask, a
                               16-bit priority encoder into the advance; the increment
                               ``(k << 8) - k + b`` (12 bits) into a register
length add                     one 32-bit add with the carry's saturation
room check                     one 32-bit compare of registers; the updates side by side
literal chunk                  the least of three 5-bit counts (each from a test of high
                               bits) into the advance, as the controller's stored path;
                               the 32-bit count down beside it
match piece                    the least of 256 and the length (a test of high bits), a
                               32-bit count down
far piece                      one 32-bit add a cycle (end, then the registered compare)
============================== ==========================================================

The advance passes from the view's registers through at most the scan's compares and
priority encoder, then the bit buffer's shifter (``doc/units/inflate_lane.rst``, "Input bit
buffer"): no 32-bit add lies on it.

Checkers
--------

``amp_lz4_chk`` (bound by module name from ``dv/assertions/amp_lz4_bind.sv``) asserts on
``amp_lz4_dec``: commands only with the FIFO's room, ``LIT`` counts of 1 to 16 and ``COPY``
lengths of 1 to 256 with distances of 1 to 32768; the advance a multiple of 8, at most 128,
and within ``avail`` before the source's end; ``done_o`` and ``fail_o`` one at a time; far
requests only in far mode, 1 to 256 bytes, within the acknowledged bytes and the bytes
written, held stable until taken unless the job stops; far data taken only in far mode.

Synthesis
---------

The decoder alone (``amp_lz4_dec`` with ``amp_lz4_len`` and ``amp_lz4_far``, the server's
parameters), slow corner, 500 MHz, before placement (``syn/unit.sdc``: 20% of the period of
delay on every port)::

   make synth SYNTH_TOP=amp_lz4_dec CONFIG=0

5,858 cells, 636 flops, no RAM, worst setup slack +482.1 ps, total 0: the worst path is the
combinational one from ``avail_i`` to ``adv_o`` (the literal chunk's count), port to port.
In the lane ``avail`` is a register and the advance goes on through the bit buffer's shifter,
so that path is the one to watch there. The run was on the RTL before the length-hold flag
(``over_q``), one flop more. The server lane with the decoder (``make synth
SYNTH_TOP=amp_inf_lane_flat CONFIG=0``, this release's RTL) meets 2 ns by +23.5 ps, total 0
(432,594 cells, 38,144 flops, 118 macros), its worst path in the Deflate decode loop (the bit
buffer's window into the litlen table's address), not in this unit. The bring-up lane
(``CONFIG=1``: 408,917 cells, 34,123 flops, 112 macros) fails it: -55.6 ps, total -97.0 ps,
from the bit buffer's position through the view and the token check into ``pos_q`` and
``room_q``, whose update adds the run's length chosen from the view in the same cycle; the
length is to be registered and applied a cycle later (doc/known_issues.rst).

Verification status
-------------------

The tests of LZ4 jobs and the reference model's LZ4 part are written from
``doc/descriptors.rst``, not from this page or the RTL; they are not yet in this tree. Run on
this RTL: their top-level sets in both configurations (lz4.block blocks of every mode and
size up to 20 KiB with both lanes busy and under memory stalls, the hand-made length,
offset and invalid blocks, corrupted blocks, far matches read back from the destination,
mixed with Deflate and Zstandard jobs, write and read errors, gather jobs within and past
32 KiB, the format-4 descriptor checks), and their long set of 200 KiB blocks (server):
all pass, with ``amp_lz4_chk`` bound. ``make lint``
and ``make elab`` pass. The inflate and Zstandard top-level tests and the inflate lane bench
(``test_top_inflate*.py``, ``test_top_zstd*.py``, ``test_top_inf_far_drain.py``,
``test_top_queues.py``, ``dv/tests/unit/test_inflate_lane.py``, both configurations, without
the long set) pass on the RTL before the length-hold flag, which changes only the decoder's
length checks, except ``test_top_inflate[cfg0-tools-static]``, which could not run: the
machine had no ``pigz``. The rest of ``make test``, ``make coverage`` and the lane's
synthesis were not run.
