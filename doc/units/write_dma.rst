Write DMA
=========

``rtl/wdma/amp_wdma.sv`` writes the byte streams of every write requester (completion records and
MSI, one encoder per compression lane, one copy engine per inflate lane, the segment scheduler's
output mover, the debug unit's job trace ring) over the AXI4 write channels. It shifts each stream
to its destination's byte offset, clips it at the capacity, cuts it into INCR bursts with WSTRB,
interleaves the requesters at burst granularity, keeps up to ``MW`` bursts awaiting B and reports
each command once after its last write response (``amp_wr_if``).

Notation: ``D`` data bits (256 server, 128 bring-up), ``DB = D / 8`` (32, 16), ``N`` requesters
(``num_wr_requesters``: 9, 6), ``MW`` bursts awaiting B (``max_wr_outstanding``: 32, 4),
``BB = 8`` beats a burst at most.

Interfaces
----------

=================== ====================================================================
Port                Meaning
=================== ====================================================================
``clk_i``           core clock, 500 MHz
``rst_ni``          synchronous reset, active low
``wr[N]``           ``amp_wr_if.dma`` array, ``DataW = D``; index 0 queue manager, then the
                    compression encoders, then the inflate lanes, then the segment
                    scheduler's output mover (``ReqMoveWr``), then the debug unit's job
                    trace ring (``ReqTraceRing``, the last)
``axi``             ``amp_axi_wr_if.manager``: AW, W and B channels
=================== ====================================================================

Parameters: ``Config``, ``NumReq`` (must equal ``num_wr_requesters(Config)``).

AW fields: ``awid`` = requester index, ``awsize = log2(DB)``, ``awburst = INCR``,
``awcache = 0011``, ``awprot = 000``. ``bready`` is always high. ``awvalid`` and ``wvalid`` are
the register-slice valids ANDed with the unit's reset, which the reset synchronizer asserts
asynchronously: from the moment reset is asserted no burst can be taken, not only from the next
clock edge (a W beat taken at that edge would land in memory after the reset).

IDs: every burst of requester ``i`` carries ``awid = i``. AXI returns B of one ID in issue order,
so each requester's responses come back in its own burst order and need no reorder table; the
bursts of different requesters complete in any order. The number of bursts awaiting B, over all
requesters, is held at ``MW`` by a credit counter.

Acknowledged beats (``amp_wr_if.ack_beats``) and the write error (``amp_wr_if.ack_err``):
``amp_wdma_resp`` keeps each issued burst's beat count in a FIFO of ``MW`` entries and, at each
OKAY B of its requester (in issue order), adds the head's count to a 32-bit count cleared when
a command is accepted. The first SLVERR or DECERR B after the acceptance sets ``ack_err`` (a
register, cleared at the next acceptance) and stops the count. So the destination from the
command's address, aligned down to a beat, is written up to that many beats: every beat but a
stream's last is whole and bursts cover the stream's beats in order. The inflate lanes read
both: the count for Zstandard history read back from the destination and for the checksum of
the bytes before a failed burst (``doc/units/copy_engine.rst``, "Checksum after a write
error"), ``ack_err`` to end the job's decoding while it runs (two cycles after the B on the
bus). They are meaningful for a requester that opens a command only after the previous one's
done report. Unread outputs of the other requesters are removed by synthesis.

Modules
-------

================== =====================================================================
Module             Function
================== =====================================================================
``amp_wdma``       top: requester slices, burst arbiter, AW register slice, W engine,
                   outstanding-burst credits, B decode
``amp_wdma_pack``  per requester: command FIFO, capacity clip, packer, burst builder, burst
                   FIFO, command result FIFO
``amp_wdma_stage`` shared: the staging RAM, a region of 16 beats per requester, its write
                   arbiter and its read port with a three-beat output buffer that drives W
``amp_wdma_resp``  per requester: burst-count records, B counting, error capture, done FIFO,
                   acknowledged beats (``ack_beats``)
``amp_wdma_flat``  ``amp_wdma`` with flat ports (requester signals as vectors indexed by
                   requester, AXI channels ``m_axi_*``), for unit synthesis and timing and
                   for integrations without SystemVerilog interfaces; wires only
================== =====================================================================

Per-requester pipeline (``amp_wdma_pack``)
------------------------------------------

======= ==================================================================================
Stage   Work (2 ns each)
======= ==================================================================================
I       command FIFO (``amp_fifo_sync``, 2 entries); data input ``amp_reg_slice``
C       capacity clip: at the first beat of a stream the command is loaded (beat address,
        offset ``o = addr mod DB``, capacity left); each beat keeps ``k = min(dat_bytes,
        capacity left)`` bytes (32-bit compare and subtract); a beat that offers more than it
        keeps sets overflow; the beat is the stream's final memory beat when it has
        ``dat_last``, or the capacity reaches 0, or a write error was reported for this command
        (``k`` = 0 from then on); after the final memory beat the stream is accepted and dropped
        up to ``dat_last``. At ``dat_last`` the command result (kept bytes, the destination's
        byte offset in its beat, overflow) enters the result FIFO.
P       packer: rotation left by ``o`` bytes (5-level byte rotation network), merge with the
        held previous rotated beat (bytes ``0 .. o - 1``), WSTRB from two thermometer masks of
        ``o`` and ``o + k``; output register
B       burst builder: the packed beat is offered to the shared staging RAM and taken when
        its write arbiter grants this requester; the burst closes at the last beat of an
        8-beat aligned block (256 B server, 128 B bring-up; so never across 4 KiB) or at the
        final memory beat, and its record (beat address, beats, end of command) enters the
        burst FIFO (4 entries)
======= ==================================================================================

Packing: output beat ``j`` holds the rotated beat ``j`` in bytes ``o .. DB - 1`` and the rotated
beat ``j - 1`` in bytes ``0 .. o - 1``; the first output beat has no strobes below ``o``. When
the final memory beat keeps more than ``DB - o`` bytes, one more output beat (its spill, from the
held beat) follows in the next cycle, during which the packer takes no input. Beats with no
strobe are not written; a stream that writes nothing (capacity 0, no data bytes, or all bytes
beyond the capacity) closes with a burst record that carries no burst, only the end of command.

Throughput: one beat a cycle from one requester, and one beat a cycle over all requesters
together, which is the AXI W channel's rate. A full burst is granted one cycle after it closes
and read from its staging region from the next cycle while the next burst fills; a region holds
at most about 10 beats in that steady state.

Shared staging (``amp_wdma_stage``)
-----------------------------------

One ``amp_ram_2p`` of ``NR x 16`` words of ``D + DB`` bits (``NR`` requesters; address
``{requester, pointer}``) holds every requester's staged beats, each requester's region a FIFO
of 16 beats with its write pointer, read pointer and two counts in flops: beats granted and not
yet read (room) and beats written and not yet read (readable).

* Write: an ``amp_arb_rr`` grants one of the requesters that offer a beat and have room; the
  packer's output register is the offer (its valid comes from registers and does not depend on
  the grant, and a beat is offered only when the burst FIFO can take the record it closes, so a
  taken beat always advances the packer). The granted beat is registered and written in the
  next cycle.
* Read: the W engine names the region of the head W command; a read starts when that region
  holds a written beat and the three-beat output buffer, counting the read in flight, has
  room. The buffer drives ``wvalid``, ``wdata``, ``wstrb`` and
  ``wlast``.
* One write and one read a cycle carry the whole write DMA: the W channel takes at most one
  beat a cycle. A requester waits for the write arbiter only while others offer beats in the
  same cycles; every beat of a granted burst has been taken at or before the cycle its burst
  record entered the burst FIFO, so the W engine never waits on a packer.
* A region is read only at beats written in earlier cycles, so the RAM's read-during-write
  behaviour does not matter. The bound checker (``amp_wdma_stage_chk``) checks the one-hot
  grant, offers held until taken, region bounds and reads of held beats only.

Issue (``amp_wdma``)
--------------------

======= ==================================================================================
Stage   Work
======= ==================================================================================
G       ``amp_arb_rr`` among requesters whose burst FIFO head holds a burst, with the AW
        slice and W command FIFO ready, an outstanding credit (``amp_credit_cnt`` of ``MW``)
        and, for the command's last burst, room for its record; the AW enters an
        ``amp_reg_slice``; ``(requester, beats)`` enters the W command FIFO (2 entries).
        A burst FIFO head that carries only an end of command is retired by its requester
        without a grant.
W       the W engine reads the head W command's beats from that requester's staging region
        into the staging output buffer, ``wlast`` on the last; the next command follows without
        an idle cycle
======= ==================================================================================

Ordering AW/W: the W engine never waits for ``awready``. A W command is written in the cycle
its AW enters the AW slice, and the W engine reads it a cycle later, so the W beats of each burst
follow the grant, in the order of the AWs, whether or not the subordinate has accepted the AW: a
subordinate that holds ``awready`` low until it sees ``wvalid`` (which the AXI specification
allows, section A3.3.1, "Dependencies between channel handshake signals") does not deadlock the
port. W may lead AW on the bus, by at most the two bursts that the AW slice can hold (a grant
needs room in the AW slice); AW may run ahead of W by up to the W command FIFO depth plus one.
Each burst takes its outstanding credit at the grant, so W beats never belong to more than
``MW`` bursts awaiting B.

From the closing beat of a full burst in the burst builder to ``awvalid``: 2 cycles; to the first
``wvalid``: 4 cycles (independent of ``awready``).

Observable: with a host memory that raises ``awready`` only after ``wvalid`` (or after the
burst's ``wlast``), writes complete; the AXI4 checker's W-to-AW length pairing accepts W that
leads AW.

Responses (``amp_wdma_resp``)
-----------------------------

At the grant of a command's last burst (or at its end-only record) the number of bursts of the
command enters that requester's record FIFO (4 entries). B responses with ``bid = i`` are counted
per requester; when the count equals the head record's burst count, the command is done: the
worst response of its bursts, the result FIFO head and the record give ``done_err``:
``ErrWrSlverr`` or ``ErrWrDecerr`` (first error response of the command) before
``ErrOutOverflow`` before ``ErrNone``; ``done_bytes`` is the bytes kept, and after an error
response the bytes before the command's first failed burst: a second count adds each OKAY B's
beats up to the command's first error, and every burst before the failed one ends at an 8-beat
aligned block, so those bytes are that count of beats less the destination's byte offset in its
first beat (0 when the first burst failed); the offset comes with the kept bytes in the result
FIFO. Bursts answered after the failed one, OKAY or not, are not counted. The done report enters a
4-entry ``amp_fifo_sync`` that drives ``done_*``. A B error is also sent to the packer: if the
packer is still on that command (3-bit command sequence numbers), the rest of its stream is
accepted and dropped.

Commands in flight per requester (accepted and not yet reported) are held at 4 by a credit
counter on ``cmd_ready``, so the record, result and done FIFOs never fill and the B channel is
never stalled by a requester that does not take ``done``. The record FIFO's room, which gates the
grant of a command's last burst, is taken from its registered level, so the grant does not
depend on a read of the FIFO in the same cycle.

Hazards and ordering
--------------------

* The capacity clip counts stream bytes, so no strobe is ever set at or past
  ``cmd_addr + cmd_cap``; bursts are not lengthened past the final memory beat.
* A command's bursts are granted in order and its record is written at the grant of its last
  burst, before any of its B can arrive.
* A B that arrives in the cycle a command is done belongs to the next command and is counted
  for it.

RAMs and ASAP7 mapping
----------------------

================= ======================== ==============================================
Array             Size                     Mapping (``amp_ram_2p``)
================= ======================== ==============================================
staging, shared   ``NR x 16`` x ``D + DB`` server (9 requesters) 144 x 288 (41,472 b),
                  bits                     bring-up (6 requesters) 96 x 144 (13,824 b):
                                           ``fakeregfile`` tiles chosen by the wrapper
                                           (least macro area)
================= ======================== ==============================================

Other storage is flops: per requester the command FIFO (2 x 80), the clip and packer registers
(about 3 x ``D``), burst FIFO (4 x 48), result, record and done FIFOs (4 entries each).

Checks
------

``amp_wr_if_chk`` (``dv/assertions``) checks each requester port of the unit from the
interface's definition (``rtl/if/amp_wr_if.sv``). ``amp_wdma_bind.sv`` binds it, by module
name, to the modules that hold the ports (``amp_qm``: completion records and MSI;
``amp_seg_hold``: a compression lane's output; ``amp_inf_lane``; ``amp_seg_mover``;
``amp_dbg_ring``), with ``CmdCap`` 4, in every top-level build with assertions. It asserts:

* ``cmd``, ``dat`` and ``done``: valid held until ready, payload stable while it waits;
* ``dat_bytes`` equal to ``DB`` on every beat but a stream's last, never above it;
* done codes only none, output overflow, write SLVERR or DECERR; no done without a command
  in flight, and none before the last beat of its command's stream; commands accepted and not
  yet reported at most 4;
* done reports in command order, one each: a model of the commands in flight keeps each
  command's capacity and its stream's bytes, and the done at its head must report the stream's
  bytes when it reports no error (the stream within the capacity), the capacity after an
  overflow (the stream longer than the capacity), and no more than either after a write error;
* ``ack_beats`` 0 and ``ack_err`` low in the cycle after a command is accepted, ``ack_beats``
  never falling until the next acceptance, and both held while ``ack_err`` is high.

Cover properties: a command offered with 4 in flight (``CmdAtCap_C``), a done with a write
error (``DoneWrErr_C``). It does not assert that every command is eventually reported (a
missing done shows as a later done that does not match its command, or as a stalled test),
nor that two dones of equal bytes come in their commands' order.

Other bound checkers of the unit: ``amp_wdma_stage_chk`` (staging, above), ``amp_axi4_mgr_chk``
on the AXI4 port (AW and W handshakes, W beats per burst equal to ``awlen + 1``, writes
outstanding), and the common cells' checkers on its arbiters, credit counters, FIFOs and
register slices (``amp_common_bind.sv``). No bound checker asserts that no strobe is set at or
past the capacity (``doc/known_issues.rst``).

Planted faults, each on a copy of the tree (never in it) and run in one bring-up top-level
test with the checkers bound, fired: the done bytes plus one at the DMA's output
(``DoneBytes_A``, ``test_top_compress[zlib-fixed-fast-cfg1]``), each requester's first done
presented twice (``DoneCmd_A``, same test), a completion record's first beat with 15 bytes
(``DatBytes_A``, same test), the acknowledged count not cleared at a command's acceptance
(``AckClear_A``, same test), a fifth command admitted per requester (``CmdCap_A``,
``test_top_nop[100-1]``), and, with the completion writer's ``done_ready`` low every other
cycle, ``done_valid`` withdrawn after a stalled cycle (``DoneValidHeld_A``, the first test).
With the write DMA's data input stalled every other cycle, a completion-record beat changed
while it waits (``DatStable_A``, the first test); the same change at a compression lane's
encoder or output hold was caught first by those units' own checkers (``amp_enc_chk``,
``amp_seg_hold_chk``). Each requester's first done dropped (its credit returned), and the completion
writer's alone, were not caught: the test (``test_top_jobpath_irq_order[1]``) stalled at its
watchdog (above).

Run with the checkers bound (``AMP_COVERAGE=0``, ``pytest -n 3`` or fewer), these top-level
tests passed: 75 in the bring-up configuration (the error and abort matrices' cases that
``make test`` runs, the stateful, debug, trace-ring, Zstandard write-error and stress tests,
compress of one and more segments, inflate, Zstandard, MSI order, AXI errors, class readiness,
queue caps and fences) and 45 in the server configuration (the same error-matrix cases, abort
cases, four-lane segment jobs, stateful, trace-ring, Zstandard write-error, compress, inflate,
MSI order, AXI errors). Not run with it: the rest of ``make test`` and ``make test-long``.
