Segment scheduler and feeder
============================

The segment scheduler (``rtl/feed/amp_seg_sched.sv``) takes compress jobs from the queue
manager, cuts each into segment commands for the compression lanes and reports each job's
result. One feeder per lane (``rtl/feed/amp_feeder.sv``) reads the segment's source bytes
through the read DMA, converts them from the AXI data width to the lane width and hands them to
the match-search lane, with a CRC-32 and Adler-32 unit (``doc/units/checksum.rst``) on the
segment's bytes. ``rtl/cmp/amp_cmp_path.sv`` connects the scheduler and, per lane, the feeder,
match-search lane, token buffer and encoder.

Notation as in ``doc/compressed_output.rst``: ``W`` lane bytes per cycle (8 server, 4 bring-up),
``D`` the AXI data width in bits (256, 128), ``TB`` tokens per token-buffer half, ``NL`` the
configuration's compression lanes (4, 2).

Segment split
-------------

For a job of ``N`` source bytes, ``L`` lanes (descriptor ``lanes``; 0 is ``NL``) and priming
``p`` (descriptor ``prime_len``) the number of segments and their bounds are those of
``doc/compressed_output.rst`` ("Segments"):

* ``n = min(L, max(1, ceil(N / 65536)))``; when ``ceil(N / n) > 524288`` (that is,
  ``N > n * 524288``), ``n = ceil(N / 524288)`` and the segments are *sequential*.
* Side by side (``n <= L``): weights ``w_i = 9 - n + i``, ``C_k = w_0 + ... + w_{k-1}``,
  ``C_n = n * (17 - n) / 2``, ``M = ceil((N + (n - 1) * p) / 4096)``; segment ``k >= 1``
  starts at ``start_k = 4096 * ceil(C_k * M / C_n) - (k - 1) * p``, the last segment holds
  the rest. Earlier segments are shorter (for the 512 KiB benchmark with ``p = 8192``:
  106,496, 118,784, 139,264 and 159,744 bytes), so that their sizes become known in stream
  order while later segments still run ("Output placement").
* Sequential (``n > L``): every segment but the last holds 524288 bytes, the last the rest.
* ``start_i`` is as above (``k * 524288`` for sequential segments); segment ``i`` is primed
  with ``P_i = min(p, start_i)`` bytes (``P_0 = 0``).

A job with ``n = 1`` (at most 65536 bytes, or one lane and at most 524288 bytes) goes whole to
one free lane, as one segment command with ``first = last = 1`` and ``prime_len = 0``. A job
with ``n >= 2`` goes to a free entry of the job table (below). Only compress jobs come here:
the queue manager routes by opcode, and ``amp_seg_sched_chk`` asserts it. A gather job runs as a contiguous one: its reads pass the lanes'
gather translators (``doc/units/gather.rst``).

The split is computed by ``rtl/feed/amp_seg_split.sv`` without a divider operator:
``ceil(N / 65536)`` and ``ceil(N / 524288)`` are shifts, ``N > n * 524288`` a compare with a
shifted ``n``, ``(n - 1) * p`` a 3-bit by 16-bit product and ``M`` a shift (4 cycles). The
start of segment ``k`` is computed when the job layer asks for it, one segment ahead of its
dispatch: ``C_k`` and ``C_n`` are small products of ``n`` and ``k`` (at most 7), ``C_k * M`` a
shift-add over the 6 bits of ``C_k`` (one 28-bit add a cycle), ``ceil(C_k * M / C_n)`` a
restoring divider with one quotient bit a cycle (28 cycles), then ``* 4096 - (k - 1) * p``:
38 cycles a start (2 for a sequential segment).

Each segment command (``amp_pkg::amp_seg_t``) carries the job tag, format, level, huff,
``first`` (segment 0: the zlib or gzip header), ``last`` (segment ``n-1``: BFINAL and the
trailer), ``prime_len = P_i``, ``seg_len``, ``src_addr = src + start_i - P_i`` (the first
priming byte), and ``dst_addr`` and ``dst_cap`` of the segment's output (below). Every segment
but the last ends with the byte-aligned empty stored block (the encoder's ``last = 0`` path),
so the segments' outputs concatenate into one stream.

Job table
---------

The job table has two entries, each an instance of ``rtl/feed/amp_seg_job.sv`` (the job layer
below) with its own split, segment slots and checksum combine; the two share the output
mover (``rtl/feed/amp_seg_mover.sv``). An entry is three modules, connected by name with
flat ports:

====================== ========================================================================
Module                 Function
====================== ========================================================================
``amp_seg_job``        the entry: job state (``state_q``), the descriptor's fields, stop and
                       error, the dispatch (segment index, the next segment's values, lanes in
                       use, the registered segment command ``seg_q`` and its offer) and the
                       result
``amp_seg_job_prep``   the split (``amp_seg_split``) and the prepared segments: each later
                       segment's start, priming, first source byte and staging base, into a
                       FIFO of ``NL - 1`` entries that the dispatch reads with a valid/ready
                       handshake
``amp_seg_job_place``  the segment slots, the checksum combine (``amp_cksum_comb``), the
                       placement walk (``plc_idx``, ``plc_off``, the final address), the final
                       index (``fin_idx``), the releases and move commands, the errors of
                       segment ends and moves, and the produced bytes
====================== ========================================================================

The dispatch reads the placement's walk state (``fin_idx``, ``comb_idx``, ``plc_off``, their
steps, and whether the final index waits for a move) and the placement reads the dispatch's
segment index and, at each dispatch, the segment's slot values. The registers and their
next-state logic are those of the single module that the three replace (shown equal by eqy,
"What was run"), so every latency on this page holds unchanged. The entry's checker
(``amp_seg_job_chk``) is bound to ``amp_seg_job`` and reads the registers of its ``u_prep``
and ``u_place`` instances through them.

A multi-segment job is taken whenever an entry is free, so a second multi-segment job
starts its split, its segment starts and staging bases and, as lanes free, its segments while
the first one's last segments, releases, moves and result run; the jobs behind it in the
queue manager's dispatch order are taken as before. A third multi-segment job is not picked
by the queue manager until an entry's result is taken (``JobMulti`` readiness low); the jobs
of one segment behind it in dispatch order are picked meanwhile.

Entry states (``amp_seg_job``, ``state_q``):

========== ================================================================================
State      Behaviour
========== ================================================================================
Idle       ``new_ready`` high; the job is taken into entry 0 when it is idle, else entry 1
Split      the segment count (4 cycles)
Run        segments prepared (the first: segment 1's start and staging base), offered,
           placed, released, moved and combined (below)
Done       the result waits in the done arbiter; Idle in the cycle after it is taken
========== ================================================================================

Order of the two entries. ``ent_old`` names the entry of the older job: when a job enters
one entry while the other is busy, the busy one is older; otherwise the new one is. The
older job's segment offer, release and move command go first:

* Segments. The younger job's segment is dispatched only while the older job has no segment
  it could dispatch (``seg_want``: it runs, is not stopped, has segments left, fewer than
  ``L`` lanes of its own and room in its slot window), so the older job's segments keep their
  place in dispatch order, and otherwise take free lanes at once.
* Whole jobs. A segment takes the lowest free lane; a whole job takes the lowest free lane
  the segment does not take in the same cycle. A whole job therefore waits only while the
  one free lane goes to a segment, or is kept for a segment that waits only the few cycles
  of its predecessors' placement (``seg_soon``, "Sequential segments" below). Whole jobs are
  never held behind the job table otherwise. The intake decodes the descriptor only while
  the queue manager presents one (``req_ready`` is high only with ``req_valid``). The queue
  manager picks its next job on ``req_class_ready`` (``doc/units/queue_manager.rst``,
  "Dispatch"): ``JobWhole`` is high while a free lane is not taken by a segment
  (``whole_any``), ``JobMulti`` while a job-table entry is free, whatever job is presented,
  so the class of the job before never holds the next one back.
* Releases. One release a cycle (the lanes' holds share ``rel_addr`` and ``rel_cap``): the
  older entry's when it offers one, else the younger one's, to the lane whose entry and slot
  match.
* Moves. One mover for both entries (its read and write requesters are the DMAs' last ones):
  the older entry's command first. Each command carries its entry's index, which the mover
  returns with the move's result (results come in command order), so each entry takes only
  its own results; an entry counts its moves in flight for its stop and its result. A move's
  result is its first error in stream order (its write's error response, whose burst holds
  bytes read before any read error of the move, else the read error, else none) and the
  bytes its write kept (the write DMA's ``done_bytes``: the move's length, or after a write
  error the bytes before the failed burst, or after a read error the bytes before it).
* Completion order. The two jobs' results and the whole jobs' results meet in
  the done arbiter in any order; the queue manager keeps completion order per queue (it
  writes a job's result into its descriptor slot and completes slots in queue order,
  ``doc/units/queue_manager.rst``), so two multi-segment jobs of one queue may finish in
  either order. The output holds see only their lane's level and release and need no
  change: a lane runs one segment of one entry at a time.

Job layer
---------

Each entry holds one multi-segment job; whole jobs run beside it on the other lanes, one per
lane.

* Dispatch. Segments are offered in order, one at a time, to the lane layer, which gives the
  offer to the lowest-numbered free lane (a whole job takes another free lane in the same
  cycle, so segments are not starved by small jobs and small jobs not held by segments). A
  segment is offered when fewer than ``L`` lanes run segments of the job, its write limit is
  known (below), it is fewer than ``NL`` segments past the oldest segment that is not yet
  final and combined, and it need not wait for its predecessors' placement (below).
  Segments are prepared ahead of their dispatch: the job's segments' starts, priming, first
  source bytes and staging bases are computed in order (38 + 65 cycles each, plus the two
  address stages beside the base) into a FIFO of ``NL - 1`` prepared segments behind the
  one after the offered segment, whether or not a lane is free. A job that starts on idle
  lanes thus starts its segments about 105 cycles apart (each one's successor must be
  prepared, as its staging base is the segment's limit); a job that waited for lanes (the
  second job of the table) has all its segments prepared, and offers the next one 3 cycles
  after each dispatch.
* Sequential segments (and any segment whose predecessors have all ended before it found a
  lane). When every dispatched segment of the job has ended (no lane runs one) and the next
  segment's predecessors are not yet all final, the offer waits until they are placed and
  final, so that the segment is written in place (its command carries ``F_i`` and is not
  held): the ended segment is placed 1 cycle after its end is taken, final 1 cycle later, and
  the command register is current 2 cycles after that, so the next segment is offered 4
  cycles after the end was taken (the lane is free from the cycle after it). While it waits
  the lowest free lane is kept for it (``seg_soon``). It does not wait for a move: when a
  predecessor that spilled must be moved first, the segment is offered at once, held, and
  released behind the move. The segment command carries ``seg_hold_o`` (not in
  place: the lane's output hold keeps its stream until the release).
* Segment slots. Segment ``i`` holds slot ``i mod NL`` (``NL`` is 4 or 2, a power of two)
  from its dispatch until it is final and its checksum is combined. A slot holds: held or in
  place, released, the staging base, the write limit ``B_{i+1}``, ``seg_len``, the bytes
  written, the CRC-32 and Adler-32 of the segment and the segment index (about 240 flops a
  slot).
* Checksums. When the feeder of a lane that runs slot ``s`` shows its done level (only after
  that feeder took the command, so a level left from its previous segment is never taken), its
  CRC-32 and Adler-32 are copied into the slot. The combine unit
  (``rtl/feed/amp_cksum_comb.sv``, ``doc/units/checksum.rst``) folds the slots into the job's
  running values in segment order, starting from the empty stream's values (CRC-32 0, Adler-32
  1). Once all ``n`` segments are combined, the job layer's trailer level goes high, with the
  checksum of the job's format and ISIZE ``= N mod 2**32``; the lane that runs the last
  segment passes them to its encoder's trailer port (``trl_*``).
* Segment end. A lane's segment ends when its encoder reports done (after the last write
  response) and its feeder's input ended; the lane layer passes the segment's own error (read
  error, else the encoder's write error or overflow) and the bytes written to the job layer,
  one lane a cycle, and frees the lane.
* Errors and abort. A read error of a segment's feeder, a segment's error at its end, a failed
  move, or a queue abort of the job's queue sets the job's stop level. A read error sets it in the
  cycle after the feeder's registered error level rises, while the lane runs a segment of the job,
  not at that segment's end (``amp_seg_sched_chk`` asserts it): the lane layer marks every lane of
  the job aborted (the feeder's abort path: it cancels its reads, waits for the read DMA's idle
  and ends the segment early), no further segment is dispatched, placed or released and no move is
  started. A feeder's error level counts only once the feeder took the lane's present command (it
  is cleared then), so an error of the lane's previous segment or job stops no job; an entry sees
  only the lanes that run its own segments, so its error stops neither the other entry nor a whole
  job. The error code and its segment index are taken at the segments' ends (the failing segment
  reports its read error at its end); the job keeps the error of the lowest segment index (stream
  order); a lane stopped by the job's stop reports no error of its own. The result waits until no
  lane runs a segment of the job and none of its moves is in the mover, so nothing is written
  after the result. A stopped job's last segment gets its trailer level at once (its stream is not
  valid and the job reports the error).
* Result. ``err_code``: ErrAborted after a queue abort, else the first error in stream order,
  else ErrNone. ``consumed``: ``N``, or 0 after an abort or a read error (a segment's or a
  move's). ``produced``: the final stream length (the sum of the final segments' bytes).
  After a destination write error it is ``X``, the offset of the first failed burst's first
  byte (``doc/descriptors.rst``, "First error"): for a segment written at its final address
  (the first segment, or a released one), the segments placed before it plus its bytes before
  the failed burst (the write DMA's ``done_bytes``); for the move of segment ``i``, ``F_i``
  (every segment before it is final: results come in command order) plus the bytes the
  move's earlier bursts wrote (the ``done_bytes`` of its result), whether or not later
  segments were placed or staged; a staged segment's bytes are not in place and are not
  counted, so after a failed write of a segment's staged copy it is the bytes of the segments
  placed before it. After a read error or an abort it is the sum of the bytes of the
  segments that the placement walk reached before the stop (a feeder's read error stops the
  job before its segment ends; ``plc_off``: each ended, was placed in order, and is final once
  the moves in flight are done); a segment that ended before the stop but was not yet reached
  by the walk (it takes one segment every other cycle and waits for the mover to
  take a move) adds nothing, so the count may be lower than the segments that ended. A
  segment that ended with a read error, or whose move took one, is not final and adds
  nothing, nor does any after it, also where its move wrote bytes read before the error, so
  the produced bytes end at a segment's end (whole blocks and the closing empty stored
  block).
  ``checksum``: the combined Adler-32 (zlib) or CRC-32 (raw, gzip). The result joins the
  done arbiter beside the lanes' results.

Output placement
----------------

Segments run side by side but must land contiguously, and a segment's output size is known only
when it ends. A segment whose offset is not yet known keeps its output on chip, in its lane's
output hold, and writes it at its final address once the sizes before it are known; only what
does not fit in the hold goes through a staging area in the destination and a move:

* Staging bases: ``B_0 = dst``, ``B_i = dst + (floor(cap * start_i / N) rounded down to a
  multiple of 32)`` for ``i >= 1`` (the offset is rounded, not the address), and
  ``B_n = dst + cap``. Segment ``i``'s write limit is ``B_{i+1}``.
  The bases are computed by ``amp_seg_split`` one at a time, a shift-add multiply and a
  restoring divide of 32 steps each (65 cycles), after the segment's start (38 cycles), while
  the previous segment is offered.
* Final ends: ``F_0 = dst``; ``F_{i+1} = F_i + size_i``, known as soon as segments ``0 .. i``
  have ended (their sizes are known), whether or not their moves are done.
* Write limit: it follows from the descriptor and the source alone, as in the reference
  model, never from whether a segment is in place (which depends on the lanes' timing).
  Segment 0, and every segment of a job with ``L = 1``, may write up to ``B_{i+1}``
  (capacity ``B_{i+1} - F_i``): such a segment is always in place (segment 0 has no
  predecessor; a one-lane job dispatches a segment only when its predecessor has ended, and
  then waits until it is final, below). Every other segment has the size of its staging slot,
  ``B_{i+1} - B_i``, as capacity, wherever it is written.
* In place: a segment whose predecessors are all final when it is dispatched (segment 0
  always) writes at ``F_i`` with the capacity above; it is final when it ends.
* Held: any other segment's command carries ``B_i`` and ``B_{i+1} - B_i``, and the lane's
  output hold (``rtl/feed/amp_seg_hold.sv``, below) keeps the command and the encoder's stream
  on chip. When every segment before it is final (``fin_idx = i``: their sizes are known and
  every earlier move is done, so no staged byte below ``F_i`` is still unread), the job layer
  releases it: the hold sends the command to the write DMA at ``F_i`` with the capacity of
  its staging slot, ``B_{i+1} - B_i`` (so a segment overflows exactly when it would staged,
  whether or not it fitted its hold, and its writes stay below ``F_i + B_{i+1} - B_i <=
  B_{i+1}``), drains what it holds and passes the rest of the stream on. The segment is then
  final when it ends, as in place.
* Spilled: when the stream needs more room than the hold has before the release, or the job
  stops, or the lane's own feeder ends its input with a read error (the job is stopped by then
  and releases none of its segments), the hold sends
  the command at its own address ``B_i`` (capacity ``B_{i+1} - B_i``)
  and drains to the staging area instead; the segment ends unreleased and is moved as before:
  once segment ``i`` and every segment before it have ended, so that ``F_i`` is known, the
  mover (``rtl/feed/amp_seg_mover.sv``, one read requester and one write requester of its
  own, the last ones of the DMAs' lists) is given the move of ``[B_i, B_i + size_i)`` to
  ``F_i``; it does not wait for the moves of earlier segments. The segment is final when its
  move is done. Since ``F_i <= B_i`` and the copy runs in increasing address order with every
  write beat formed from read data that has already returned, no byte of a move is
  overwritten before it was read. The mover's command is formed without an add behind the
  slot choice: a slot keeps its segment's staging address ``dst + B_i`` and capacity from the
  registered segment command at dispatch, and the final address ``F_i = dst + plc_off`` is a
  register of its own, loaded in the cycle after ``plc_off`` changes (one 48-bit add a stage);
  the move command and the release take these registers through a 4:1 slot choice (2:1 for
  the entry), and a placement step waits for a current ``F_i``, so the placement walk takes
  one segment at most every other cycle.
* Several moves in flight: the mover takes a new move once both DMAs took the previous one's
  read range and write command (up to ``NL`` moves), so the read DMA keeps the mover's
  bursts back to back across moves (up to its per-requester ID limit in flight) and the
  moves run at the read port's rate with no latency between them. Move ``i + 1`` writes
  ``[F_{i+1}, F_{i+2})``, which can lie over the source ``[B_i, B_i + size_i)`` of move ``i``
  (``F_{i+1} = F_i + size_i <= B_i + size_i``). The read DMA returns one requester's ranges in
  request order, so the mover sees move ``i + 1``'s first byte only after the last byte of
  move ``i`` has returned, and every write beat of move ``i + 1`` is formed from its own read
  data: no byte of move ``i`` is overwritten before it was read. The moves write
  ``[F_i, F_{i+1})``, below the staging slot ``[B_{i+1}, ...)`` of any segment still running,
  and read only slots of ended segments, so they never meet a lane's writes. A released
  segment writes ``[F_i, B_{i+1})`` only after every earlier move is done, and a later move
  starts only after the released segment has ended: releases and moves never overlap.
* Bounds: every write of a segment lies in ``[F_i or B_i, B_{i+1})`` (a released one, and
  one in place after segment 0 of a job on two or more lanes, in
  ``[F_i, F_i + B_{i+1} - B_i)``) and every move in
  ``[F_i, B_{i+1})``, so nothing is written outside ``[dst, dst + cap)``. A segment that
  exceeds its limit ends with ErrOutOverflow (the write DMA's capacity clip) and the job with
  it. A job whose output would fit in ``cap`` as a whole can still overflow when one segment
  exceeds its share ``B_{i+1} - B_i`` (about ``cap * len_i / N``, less up to 31 bytes of
  rounding). Incompressible input therefore needs ``cap`` above its stored size by a margin for
  every segment (its block headers, the 5-byte empty stored block and 32 bytes of rounding),
  not only for the stream as a whole; this is listed in ``doc/known_issues.rst``. The limits
  are those of the staging scheme whether a segment is in place, held or spilled, so the
  output bytes, the error and the bytes written do not depend on the cycle a segment found a
  lane or on whether it fitted its hold.

Output hold
-----------

``rtl/feed/amp_seg_hold.sv``, one per compression lane in ``amp_cmp_path``, sits on the
encoder's write requester before the write DMA. The scheduler's ``hold_o[l]`` is high while
lane ``l`` runs a held segment (set when the lane takes the segment, from the job layer's
``seg_hold_o``); the hold samples it when it takes the encoder's command.

========== ================================================================================
State      Behaviour
========== ================================================================================
Idle       next command: with ``hold`` low it passes to the write DMA in the same cycle
           (Pass); with ``hold`` high it is taken and kept (Hold)
Pass       the stream passes through (wires: whole jobs and in-place segments see no added
           cycle); back to Idle after the last beat
Hold       the stream enters the hold FIFO; the release (``rel_valid``, taken only here:
           ``rel_ready = held``) replaces the kept address by ``F_i`` (the capacity stays
           ``B_{i+1} - B_i``); a beat that finds the FIFO full, the lane's abort level
           (the job stopped) or the lane's feeder done with a read error spills instead
           (the kept command is used)
Issue      the command goes to the write DMA; the FIFO keeps taking the stream
Drain      FIFO to write DMA, one beat a cycle when the port is free, the rest of the stream
           through the FIFO; back to Idle after the command's last beat
========== ================================================================================

Storage: the hold FIFO (``rtl/feed/amp_seg_hold_fifo.sv``) is one ``amp_ram_1p`` of
``4096 x 256`` bits a lane in the server configuration (128 KiB: 16 ``fakeram7_256x256``
macros a lane, 64 for the four lanes, about 44,000 square micrometres a lane by the macro
table of the RAM wrapper) and ``1024 x 128`` bits in bring-up (16 KiB, the macros the wrapper
picks for that shape). A write DMA stream has full beats but its last, so the FIFO keeps data
only; the last beat's byte count is a register. The one port writes the input register's beat
when the RAM has room and otherwise reads ahead into a two-entry output buffer: a held stream
is never slowed by the draining (writes first), and the drain takes every cycle without a
write, at least ``1 - 1/4`` of the write channel at the encoder's top rate of stored data
(8 bytes a cycle into 32-byte beats).

Worst case. Incompressible data (stored blocks, about 1.0003 times the input) fills the 128 KiB
hold after about 128 KiB of a segment's input; a held segment longer than that spills, and is
staged and moved as in the scheme without a hold. A segment spills at most once and then
drains the whole of its hold into its staging area; every input completes either way, and the
spill costs only time (the move). The hold cannot deadlock: a held lane waits only for the
segments before it, which never wait for a later one; the table builder never waits for a
held lane (a lane closes no third block before its encoder takes the first, so at most two of
its requests are in the builder, each with a result slot).

Sizes from the table builder's block costs (not built). A held segment is released when
every segment before it is final, and a segment is final only when it has ended (its
encoder's last write response). The size of a dynamic or auto segment is known earlier: when
the table builder has chosen the coding of its last block, the segment's size is the sum of
the chosen costs of its blocks (``doc/compressed_output.rst``, "Block cost and the auto
choice"), plus its zlib or gzip header and trailer, the closing empty stored block and the
padding to the byte boundary, all known from the segment command. With the tail blocks
(``doc/compressed_output.rst``, "Blocks") the last block of a segment is about ``G`` bytes,
so the encoder's write of it after the table build is about ``G / W`` cycles (256 server) plus
the write latency; releasing the next segment at its predecessor's last table build instead
of its end would save about that much per release in the chain. It needs the builder's chosen
cost per lane summed in the job layer (a 32-bit accumulator a lane, from the builder's result
to the lane's slot), the release condition changed from "ended" to "size known and every
earlier segment released or final", and the write ordering kept (the released segment's
writes go to ``[F_i, ...)``, disjoint from its predecessor's, so only the completion record
waits for both). It is not built (``doc/known_issues.rst``).

Storage of the job table: flops only. Per entry: the job (descriptor fields, split, dispatch
and final registers, about 500 flops), ``NL`` slots of about 260 flops (with the staging
address, the capacity and the release flag), the combine unit (about 300 flops); the shared
mover (about 150 flops and a tag FIFO of ``NL`` bits).

Cycle cost of the moves (spilled segments only). A move of ``b`` bytes takes about ``b / (D/8)`` cycles after the
read latency (the read and write channels run together, one beat each a cycle). The moves of
a side-by-side job start once segment 0 and segment 1 have both ended and then run back to
back. Worst case, incompressible data on four lanes (stored output about the size of the
input): the four segments end at about the same time ``T = N / (4 W)`` cycles and ``3/4 N``
bytes are moved at 32 B a cycle: for ``N = 512 KiB`` about 12,300 cycles after
``T = 16,384``, so the job takes about 1.75 times as long as without moves (computed, not
measured).

Cycle budget of the four-lane job
---------------------------------

The specification's figure: 512 KiB of the mix (``mix512k.bin``), ``lanes = 4``, level fast,
``huff = dynamic``, prime 8 KiB, gzip, 200-cycle reads returned out of order across IDs,
200-cycle write responses; cycles from the doorbell write to the completion record's last
beat (``test_top_segments_rate_512k``). The split gives segments of 106,496, 118,784,
139,264 and 159,744 bytes, the last three primed with 8,192 bytes; the model's output is
297,175 bytes (segments 42,194, 88,912, 62,771 and 103,298 bytes: ratios 0.40, 0.75, 0.45
and 0.65; with the equal split of before, 295,079 bytes).

Bound. With nothing staged, every source and priming byte crosses the 32 B a cycle read port
once: ``548,864 / 32 = 17,152`` cycles (30.6 B/cycle). With the hold, a segment's bytes reach
their final address only once the sizes of all segments before it are known, and every byte
still held then must cross the 32 B a cycle write channel. Computed on the model's output of
this job (each segment's output produced evenly over its own input bytes, every lane at 8 B a
cycle from cycle 0, a size known the moment its segment's search ends, the held bytes written
at once at the write channel's rate; no start, table-build, encoding or write-response cost;
a short script over the model's segment statistics, not part of the project):

================================================ =========== ============ ===============
Split (source bytes of segments 0 to 3)          cycles      B/cycle      held at most
================================================ =========== ============ ===============
equal work: 139,264, 131,072, 131,072, 122,880   24,888      21.1         93 KB (segment 1)
this page's rule: 106,496, 118,784, 139,264,     21,660      24.2         90 KB (segment 3)
159,744
best on a 4 KiB grid (coordinate search from     21,504      24.4         87 KB (segment 3)
the rule's split): 106,496, 118,784, 135,168,
163,840
================================================ =========== ============ ===============

With four lanes of 8 B a cycle the specification's 27 B/cycle (19,418 cycles) cannot be met
by any split on this job: the last segment's search alone takes ``(S_3 + 8,192) / 8``
cycles, and the earlier segments must end early enough for its held bytes to be written
behind them, which leaves too little work for them (a split whose searches all end by
19,418 cycles and whose releases keep up with the write channel covers at most about 515,000
of the 548,864 bytes of work). The estimate of about 26 B/cycle for an ideal split assumed
one ratio (0.56) for the whole job; the mix's segments differ (0.40 to 0.75), and the
segment with the most output (segment 1 here) sets the holding and the releases.

Measured (``test_top_segments_rate_512k``, seed 199, server configuration, the figure
report): with the hold and this page's split, 27,780 cycles, 18.87 B/cycle, output 297,175
bytes equal to the model's; before (staging and moves, equal split), the same test and seed
on the tree without the hold, run beside it: 30,537 cycles, 17.17 B/cycle. Against the bound of this split (21,660 cycles) about 6,100 cycles remain: the
start (descriptor fetch, split and the first start and staging base, about 450 cycles, and
about 110 cycles between the segments' dispatches), each lane's last blocks after its search
(the shared table builder and the encoder at 8 tokens a cycle: a last full block of 16,384
tokens alone takes 2,048 cycles), and the release chain (segment ``i`` is released only
after segment ``i - 1``'s last write response). Built since: the tail blocks
(``doc/compressed_output.rst``, "Blocks"; ``doc/units/token_buffer.rst``), which close a
dynamic or auto segment's last blocks at about ``4G``, ``2G``, ``G`` and ``G`` bytes
(``G = 2,048``). Measured with ``test_top_seg4_bench`` (seeds 1709 and 1705, the figure
report), before and after on the same data and seed, on the tree with the tail blocks and the
writer that takes beats on while its block-record FIFO is full: 512 KiB 27,852 to 26,882
cycles (18.82 to 19.50 B/cycle, output 297,175 to 294,670 bytes), lanes=4 prime=32K 30,174 to
28,953; the 256 KiB version 16,909 to 17,135 cycles (15.50 to 15.30 B/cycle), lanes=4
prime=32K 19,445 to 19,493. With the tail blocks alone (the writer stopping at every beat
while the record FIFO is full) the same runs took 26,917, 29,284, 17,893 and 20,260 cycles.
Where the 256 KiB job loses was not measured. The short blocks cost up to four more table
builds a lane at the tail, where the lanes' requests meet in the shared builder (about 345
cycles a full block); a lane's next block cannot close while the builder has not taken the
previous one's histogram (one locked set), nor while its encoder has not started the older
of two closed blocks (the record FIFO), and either holds its search; the 256 KiB job's
segments (57 to 78 KiB, the first two one block each before) have the least to gain from a
shorter last block. Not built: sizes known from the table
builder's block costs before the encoder has written a segment (section "Output hold"), and
moves started for the part of a segment whose write responses have returned.

Timeline of the staging scheme (before the hold: equal split, segments 1 to 3 staged and moved)

============================================ ============= ============= =======================
Phase                                        before        after         Basis
============================================ ============= ============= =======================
Doorbell to the first source read            340           340           descriptor fetch
                                                                         (200-cycle read), split
                                                                         26, first staging limit
                                                                         65, feeder
Segments 1 to 3 dispatched                   +65 each      +65 each      one staging limit each
Search: source reads at the port's rate      340-17,847    341-17,848    17,152 beats (548,864
                                                                         B); the read port
                                                                         carries about 1,000
                                                                         beats every 1,000
                                                                         cycles from 1,500 to
                                                                         17,800
Segment ends (encoder's last write           21,191;       21,192;       3,300 to 4,400 cycles
response), segments 0 to 3                   22,301;       22,302;       after the search: each
                                             22,020;       22,021;       lane's last one or two
                                             21,213        21,214        blocks wait for the
                                                                         shared table builder
                                                                         and encode at 8 tokens
                                                                         a cycle (segment 1:
                                                                         83,675 tokens, its last
                                                                         full block alone 2,048
                                                                         cycles)
Moves, 239,362 bytes (first read to last     22,314-31,452 22,315-30,219 before: one move at a
write beat)                                  (26.2 B/cycle (30.3 B/cycle time, each after the
                                             on average,   with the read previous one's write
                                             three gaps of port busy     responses; after: all
                                             400 to 500    every cycle)  three issued when
                                             cycles)                     segment 1 ends, back to
                                                                         back
Completion record                            31,673        30,439        200 cycles after the
                                                                         last move's
                                                                         write responses
============================================ ============= ============= =======================

Read port over the job (before): busy about 24,600 of 31,673 cycles (78%); idle in the first
1,500 cycles (descriptor, split, the lanes' first reads), for 4,400 cycles between the end of
the search and the first move (the lanes' last blocks), and between the moves. After: the gaps
between the moves are gone (1,234 cycles saved, 16.55 to 17.22 B/cycle); what remains is the
tail of the lanes' last blocks, in which the read port idles because no move can start before
segments 0 and 1 have both ended (``F_1`` and ``F_2`` are not known before), and the moves
themselves (7,904 cycles at the port's rate).

What would come closer to the bound, not built: (1) moves of a segment that is still running:
once its predecessors have ended, the part of its output whose write responses have returned
can be moved while it writes the rest; this needs the write DMA to report, per requester,
the bytes acknowledged so far, and would hide most of segment 1's 1,100 cycles past segment
0's end; (2) a shorter tail in the lanes' last blocks (the table builder and the encoder,
``doc/units/huffman_builder.rst``, ``doc/units/encoder.rst``): with no tail at all the job
would take about 17,900 + 7,500 + 600 = 26,000 cycles (20.2 B/cycle). Reaching 27 B/cycle
needs fewer moved bytes: on-chip staging of the segments' output (about 240 KB for this job)
or a placement that writes most of every segment in place.

What was run
------------

With the two-entry job table, the prepared segments, the placement wait of sequential
segments and the mover's registered command, the existing tests of the scheduler passed
(``AMP_COVERAGE=0``, server and bring-up builds with assertions, ``-n 2``): every test of
``test_top_segments.py``, ``test_top_seg4_order.py``, ``test_top_seg4_stop.py``,
``test_top_seg4_rate.py`` and ``test_top_queues.py`` that ``make test`` runs (not the ``long``
ones), ``test_top_seg4_small_jobs[short]`` and one soak seed (``test_top_soak[cfg0-s503]``),
55 tests. Tests written for the new features (two multi-segment jobs checked for overlap,
sequential segments checked in place, the lane schedule between jobs) are not part of that
run. Figures of the same runs, the first two against the tree just before the job table,
run on the same machine with the same data and seed: two four-lane jobs of 256 KiB back to back (``test_top_seg4_back_to_back``)
35,279 cycles, 14.86 B/cycle, before 36,123 cycles, 14.51 B/cycle (the second job's reads
now start at cycle 11,137, as the first job's first lane frees, instead of 17,368 after its
result; it gains less than the overlap because its segments start one by one as the first
job's lanes free, so its longest segment, the last, starts last); many small jobs
(``test_top_seg4_small_jobs[short]``) 46,060 cycles, 14.23 B/cycle aggregate, unchanged (no
multi-segment job in it: each lane waits for its own job's encoder before it takes the
next); the 512 KiB rate figure (``test_top_segments_rate_512k``) 27,774 cycles, 18.88
B/cycle (27,780 in the hold's run above, not run again on the tree before). Sequential
segments, probed with one job of 614,400 bytes on one lane (two segments one after the
other, fixed, prime 8 KiB, through the same test class with a probe script that is not part
of the project): 82,540 cycles, nothing written past the 317,519 produced bytes, before and
after the change. By the RTL before it (read, not traced), the second segment was
dispatched held and released a few cycles later, before its first write, so the change
shows in no figure here; now it is dispatched in place (``PlacedFirst_A`` held in that
run). ``make lint`` and ``make elab`` pass.

With the hold and the weighted split, by the multi-segment tests written from this page and
the model (``dv/tests/top/test_top_segments.py``, ``doc/testplan.rst``), every output compared
byte for byte with the model and inflated by Python's zlib: lanes 2, 3, 4 and 0 (server), 2
and 0 (bring-up), the split edges, 1 MiB on one lane, the far-match corner case in both
configurations, the abort, the bring-up read error and staging-slot overflow, the jobs
behind a multi-segment job and the 512 KiB rate figure passed (34 of the 36 runs that ended
on the first build; the server runs of jobs behind at several moments had not ended when this
was written). The server read error (the held segment with the error waited for its release
before it ended, so the other lanes read on) and the server staging-slot overflow (a
released segment had the in-place capacity, larger than its slot) failed there; with the
spill on the lane's own read error and the slot capacity on release, the server read error,
abort and staging-slot overflow cases passed on the final build. The model's split tests
(``dv/tests/model``) pass with the new rule. Not run with this change: the other compress
tests (``test_top_compress*.py``), the soak and the coverage, formal and mutant targets; the
bring-up hold was not measured.

The rate figure before the hold was 16.553 B/cycle (31,673 cycles) with one move at a time,
17.224 B/cycle (30,439 cycles) with the moves issued together (17.169 B/cycle, 30,537
cycles, on the tree just before the hold, measured on the same machine as the figure after it),
and is 18.873 B/cycle (27,780 cycles) with the hold and the weighted split, the same test and
seed. The staging timeline
above comes from one run of the same job with a monitor of the host memory's logs that is not
part of the project.

With the job's stop at a feeder's read error (``AMP_COVERAGE=0``, server and bring-up builds
with assertions, ``-n 4``): the five cases of ``test_top_segments_errors`` passed (the server
read error's job read 0.43 of its source ranges, 0.61 with the stop at the failing segment's
end; bring-up 0.21), and the tests of ``test_top_seg4_stop.py``, ``test_top_seg_move_err.py``,
``test_top_seg_wr_err.py``, ``test_top_seg_table_move_err.py``, ``test_top_errors_axi.py`` and
``test_top_err_matrix.py`` that ``make test`` runs gave 64 passed and the 5 marked expected
failures of ``test_top_seg_wr_err``; the ``long`` tests of ``test_top_err_matrix.py`` gave 120
passed, and all 34 abort cases of the matrix, both configurations, passed (the gather cases with
the victim's reads counted over its list and elements). ``RdErrStop_A``
(``amp_seg_sched_chk``) stopped the bring-up read-error case on a copy of the tree whose job
layer left the read error out of its stop. ``make lint`` passed; the other tests of ``make
test`` and the coverage, formal and mutant targets were not run with this change.

With each job-table entry split into ``amp_seg_job``, ``amp_seg_job_prep`` and
``amp_seg_job_place``: eqy, on the entry before the split (the previous tree's
``amp_seg_job.sv``) as gold and after it as gate, each configuration (``-G Config=0`` and
``1``), every register and top port matched by name (the gate's registers of ``u_prep`` and
``u_place`` to the gold's of the same name) and every other net left free, proved the designs
equivalent (strategy ``sat``, 674 partitions in bring-up; a script in a scratch folder, not
part of the project). The tests of ``test_top_seg*.py`` (which include
``test_top_segments.py``) that ``make test`` runs, both configurations (``AMP_COVERAGE=0``,
builds with assertions, ``-n 3``): 80 passed and the 6 then marked expected failures (five
of ``test_top_seg_wr_err``, which pass since their failed job's checksum is left uncompared,
and ``test_top_seg4_table_small_behind``); the scheduler has no unit
test. ``make lint`` and ``make elab`` passed; ``make synth SYNTH_TOP=amp_seg_sched_flat
CONFIG=1`` gave the figures of "Timing". ``run_mutants.py run --only M11,M17`` (``make
mutants`` has no filter; the two mutants of ``amp_seg_job.sv``, whose lines stayed in it, the
unmutated test not run again there since it passed above) killed both by assertions (M11 by
``IndexOrder_A``, as on the tree before the split, at the same cycle; M17 by ``SegInDst_A``).
Two faults planted on copies of the tree, each run with
``test_top_segments_lanes[cfg1-lanes2]``, fired the properties that read the moved
registers through the instances: the final address loaded 32 bytes high
(``PlcAddrCurrent_A``) and the first prepared segment's index 0 (``PrepAhead_A``). Not run
with this change: the ``long`` tests, the other tests of ``make test``, the other mutants, and
the coverage and formal targets.

Scheduler function
------------------

#. Intake: ``job.req_ready`` is high, for a whole job, when a lane is free that no segment
   takes in this cycle and none keeps (``seg_soon``); for a multi-segment job, when an entry
   of the job table is idle. The checks above are one
   compare level on the descriptor and add no cycle.
#. Dispatch: the lowest-numbered free lane takes the job table's segment (the older job's
   first), the next free lane the whole job, in the same cycle. Its command fork presents the
   segment
   command to the lane's feeder, match-search lane, token buffer and encoder, each on its own
   ``amp_seg_if`` (valid held until that unit's ready; a unit that has taken it is not offered
   it again). With ``huff = stored`` the match-search lane gets no command (see the feeder).
   The choice follows the segment the lane takes: a segment of a job-table entry uses that
   entry's job's ``huff``, a whole job its own descriptor's, never the descriptor of a job
   waiting in ``job.req_*`` at the same time. So the match-search lane of a stored segment
   never sees a command, and the match-search lane of every other segment gets exactly one
   (a stored multi-segment job with a dynamic job behind it, or a dynamic multi-segment job
   with a stored job behind it, runs every segment to its end). Asserted by
   ``amp_seg_sched_chk``: the lane's command is offered, at the take, exactly when the taken
   segment's ``huff`` is not stored.
#. Completion: a lane's segment is complete when its encoder reports done (the write DMA's
   done for the segment, after the last write response) and its feeder reports its input ended
   and the checksum final. The lane's result goes to a pending-result register. A whole job's
   result and the two entries' results meet in a round-robin
   arbiter (``amp_arb_rr``) that loads the registered ``job.done_*`` output; a segment of a
   multi-segment job goes to its entry instead (one lane a cycle an entry, lowest first). The
   lane is free again when its result is taken.

Result fields of a whole job: ``err_code`` in priority ErrAborted, the read error (ErrRdSlverr, ErrRdDecerr),
the write error (ErrOutOverflow, ErrWrSlverr, ErrWrDecerr), else ErrNone; ``consumed`` is
``src_len`` (also after a write error or an overflow, which drop output, not input; 0 after an
abort or a read error, whether the feeder's read or the encoder's re-read of a stored block's
source under ``huff = auto`` took it); ``produced`` is the write DMA's ``done_bytes`` (after a
write error, the bytes before the first failed burst);
``checksum`` is the Adler-32 for zlib and the CRC-32 for raw and gzip; ``err_bit_offset`` is 0.

Abort. ``job.abort_valid`` with queue ``q`` marks every lane whose job belongs to ``q`` as
aborted. The mark is a level that the lane's feeder sees: it
pulses its read requester's ``abort``, waits for ``idle`` (no beat of the cancelled ranges
reaches it after the abort) and ends the lane's input with a last beat. The match-search lane,
token buffer and encoder then finish the shortened segment normally, so every unit returns to
idle through its ordinary end-of-segment path and the write command is closed; the job reports
ErrAborted. No unit needs a flush input, and no handshake is left half done.

Feeder function
---------------

The feeder requests the segment's source as two read ranges, back to back: the priming range
``[src_addr, src_addr + P)`` (when ``P > 0``) and the segment range ``[src_addr + P,
src_addr + P + S)`` (when ``S > 0``). The read DMA returns each range packed from byte 0, every
beat full but the range's last.

* Width conversion: a byte accumulator of ``2 * D/8`` bytes takes a read beat when it holds at
  most ``D/8`` bytes after this cycle's output, appending it at its fill level (a ``D/8``-way
  byte multiplexer per position), and emits ``W`` bytes a cycle from its bottom. Because the two
  ranges are appended back to back, lane beats are whole windows of ``W`` positions counted from
  the first priming byte, as the window rule requires, whatever ``P`` is.
* Priming mark: ``user[0]`` of a lane beat is 1 when the beat holds at least one priming byte.
  Only the beat that holds position ``P - 1`` can hold both kinds; it holds ``P mod W`` priming
  bytes (``W`` when ``P mod W = 0``), which the lane finds from its copy of ``prime_len``.
* End: ``last`` is set on the beat that holds position ``P + S - 1``, with its byte count. An
  empty segment (``S = 0``) is one beat with ``bytes = 0`` and ``last = 1``; the same beat ends
  the input after an abort or a read error.
* Checksum: the checksum unit is sized to the lane (``Bytes = W``) and takes the lane beats
  as they leave (lane or literal port), without their priming bytes: a down-counter of the
  priming bytes not yet sent (loaded with ``P``, 0 for a stored segment; a register, so the
  skip is a compare with ``W``) gives the beat that holds position ``P - 1`` to the unit with
  its priming bytes removed and the rest moved down to byte 0 (a ``W``-to-1 byte select). The
  checksums are final 9 cycles after the last lane beat; the feeder's status waits for them.
* Stored segments (``huff = stored``): the feeder reads only the segment range and sends the
  lane-width beats as literal tokens (``count = bytes``, ``in_bytes = bytes``) on its token
  output to the token buffer, which takes them instead of the match-search lane's tokens. The
  encoder thus gets the segment's bytes, not its matches, through the same token path.

Errors. A read beat with ``rsp_err`` ends the range; the feeder records ErrRdSlverr or
ErrRdDecerr, cancels the remaining range with ``abort``, waits for ``idle`` and ends the lane
input as for an abort.

Interfaces
----------

========================= ========================================================== ========
Port                      Meaning                                                    Dir
========================= ========================================================== ========
``job``                   ``amp_job_if.engine``: jobs, results, abort                 sched
``seg_fd/lane/tb/enc[l]`` ``amp_seg_if.src``: segment command to each unit of lane l  sched
``enc_done_*[l]``         encoder's segment result: error, bytes written              in
``fd_done_*[l]``          feeder's input ended, its error, CRC-32, Adler-32, bytes    in
``abort_o[l]``            lane l's job is aborted or stopped (level until free)       out
``trl_*[l]``              trailer level, checksum and ISIZE for lane l's encoder      out
``hold_o[l]``             lane l runs a held segment (level until the lane is free)   sched
``rel_valid/ready[l]``,   release of lane l's held command: final address ``F_i``,     sched
``rel_addr``, ``rel_cap``  capacity ``B_{i+1} - B_i``
``mv_rd``, ``mv_wr``      ``amp_rd_if`` / ``amp_wr_if`` requesters of the mover       sched
``seg``                   ``amp_seg_if.dst``: segment command (``amp_seg_t``)         feeder
``rd``                    ``amp_rd_if.requester``, AXI data width                     feeder
``strm``                  ``amp_strm_if.src #(W)`` to the match-search lane           feeder
                          (``user[0]``: the beat holds a priming byte)
``lit``                   ``amp_tok_if.src #(W)``: literal tokens of a stored         feeder
                          segment, to the token buffer
``abort_i``, ``done_*``   abort level in; segment status out (error, CRC-32,          feeder
                          Adler-32, bytes)
========================= ========================================================== ========

The feeder takes its command, read requester and outputs as interface ports; ``amp_cmp_path``
connects them to the lane's interface instances. ``amp_feeder_flat`` gives each interface flat
ports named after its signals (``seg_valid_i``, ``seg_ready_o``, ``seg_i``; ``rd_req_valid_o``
is ``req_valid`` of ``amp_rd_if``; ``strm_*``, ``lit_*``), wires only, so that the feeder can
be synthesized and timed alone (``make synth SYNTH_TOP=amp_feeder_flat``).

Pipeline, latency and throughput at 2 ns
----------------------------------------

* Scheduler: descriptor to segment command valid 1 cycle (the command is registered in the
  fork); result to ``done_valid`` 2 cycles (pending register, output register). One job is
  accepted per cycle while lanes are free.
* Job layer: descriptor to the first segment offer about 115 cycles (split 6, start of
  segment 1 38, its staging base 65, the prepared-segment FIFO and the command register 4),
  then one segment offer per prepared segment (about 105 cycles each) while lanes are free,
  or 3 cycles after each dispatch once segments are prepared ahead. The segment command is a register (``seg_q``): it is loaded
  in the cycle after any change of the values it is made of and offered from the cycle after
  that, so the address adds of ``src_addr`` and ``dst_addr`` end in a register of their own,
  not in the lane layer's fork register. A staged segment's move is given to the mover 2
  cycles after it and its predecessors have ended (one move every other cycle while the mover
  takes them); a move's result is taken in the cycle its write is done. Each combine takes 33 cycles and runs while the lanes work; the
  last combine (of the last segment) runs after that segment's feeder ends, before its
  encoder's trailer. The job result is ready 1 cycle after the last segment is final.
* Job table, schedule between two jobs on one lane (cycles counted from the cycle ``t`` in
  which a lane's segment end is taken: its encoder's done and its feeder's end are both
  seen, the lane's result register is loaded at ``t``): the lane is free at ``t + 1``; a
  segment already offered (the second job's, whose descriptor, split, first start and
  staging base ran while the first job ran) is taken at ``t + 1``, its command is offered to
  the feeder at ``t + 2`` and the feeder's first read request follows at ``t + 3``; the
  first job's other lanes, placement, releases, moves and result go on meanwhile. A whole
  job waiting in ``job.req_*`` is taken at ``t + 1`` on the same terms. The second job's
  segments are all prepared by then (once it has been in the table about ``105 n`` cycles),
  so its next segment is offered 3 cycles after each dispatch: when several of the first
  job's lanes free together, they take the second job's segments at ``t + 1``, ``t + 4``,
  ``t + 7`` and ``t + 10``; a lane that frees later takes its segment at its own ``t + 1``.
  Not built:
  a lane takes its next segment only once its encoder is done, so its feeder and
  match-search lane idle during its own segment's last table builds and encoding (about
  2,000 cycles for a last full block); starting the next segment's reads while the
  encoder ends the previous one needs two segments per lane in the lane layer (the feeder's
  status kept for the encoder's trailer, and the token buffer taking the next segment
  before its last block is read).
* Each stage of the split, placement, combine and mover logic holds one add, compare or
  subtract of at most 33 bits, or the 16x16 multiply of the Adler-32 combine; the CRC-32
  combine step is one carry-less 32x32 product and its reduction.
* Feeder: segment command to the first read request 1 cycle; read beat to lane beat 1 cycle
  (accumulator register). Sustained ``W`` bytes a cycle to the lane while the read DMA supplies
  ``W`` bytes a cycle on average (one ``D``-bit beat every ``D / (8 W) = 4`` cycles in both
  configurations).
* Each stage holds a compare or an adder of at most 32 bits, or one byte-multiplexer level of
  ``D/8`` inputs (5 levels of 2:1).

Timing
------

Synthesis and pre-placement timing of the unit alone, server configuration, slow corner,
2 ns clock with 20% of the period as input and output delay (``syn/unit.sdc``), measured with

.. code-block:: text

   make synth SYNTH_TOP=amp_feeder CONFIG=0 \
     MACROS="fakeram7_128x64 fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32 fakeram7_256x34 \
     fakeram7_64x21 fakeram7_64x25 fakeram7_64x256 fakeram7_64x28 fakeregfile_128x64 \
     fakeregfile_32x46 fakeregfile_64x64"

gives the feeder (with its checksum unit) a worst setup slack of +465.9 ps, no failing path. The
worst path is the segment range's start address (``src_addr + prime_len``, 48 bits) to
``rd_req_addr_o``. The figure is of the feeder with flat ports, the logic that
``amp_feeder_flat`` wraps; ``make synth`` was not run on ``amp_feeder_flat``. The scheduler with
its job layer has flat ports in ``amp_seg_sched_flat`` (``job_*`` for ``amp_job_if``, engine
side; ``mv_rd_*`` and ``mv_wr_*`` for the output mover's read and write requesters; the other
ports as in ``amp_seg_sched``), wires only. On this release's RTL (two job-layer entries, each
with its split, slots, prepared-segment FIFO and checksum combine; the shared mover, whose
result carries its write's kept bytes; the per-class readiness ``job_req_class_ready_o``;
the job's stop at a feeder's read error),
``make synth SYNTH_TOP=amp_seg_sched_flat CONFIG=0`` (server, same corner and constraints) gives
63,554 cells, 8,369 flops, no macro, worst setup slack +283.1 ps (an entry's ``fin_idx`` through
the older job's dispatch check and the whole-job lane choice to ``job_req_ready_o``, at the
output port's 20% delay), total negative slack 0. On the RTL with each entry split into
``amp_seg_job``, ``amp_seg_job_prep`` and ``amp_seg_job_place`` (the same registers and
logic), ``CONFIG=1`` (bring-up) gives 47,204 cells, 6,212 flops, no macro, +368.5 ps on the
same path (``gen_entry[0].u_job.u_place.fin_idx`` to ``job_req_ready_o``), total 0; before
the split the same target gave 48,377 cells, 6,212 flops and +248.5 ps (path from
``gen_entry[1].u_job.fin_idx_q``), in a run of this release's earlier tree; with the same
registers and logic, where the fewer cells and the larger slack come from was not looked into
(the tree before the split was not synthesized again beside it). The server configuration was
not synthesized again after the split. Most of the second entry's cells are
its split and checksum combine, which a split and combine shared by the entries would save (not
built). The output holds themselves (``amp_seg_hold``, one a lane in ``amp_cmp_path``) are
outside this wrapper and were not synthesized.

Hazards and ordering
--------------------

* The fork offers the command to all units of a lane at once; units take it in any cycle, and
  the lane is not offered a new command until its job's result is taken, so commands of two
  jobs never mix in one lane.
* The feeder's done level is cleared when it takes a new command. The encoder reads the
  checksum only at its trailer, after the last token, and tokens of a segment exist only after
  the feeder took that segment's command, so it never reads the previous segment's checksum.
* The abort mark is a level, so an abort that arrives before the feeder took the command is not
  lost: the feeder then issues no read and ends the lane input at once.
* The job layer takes a lane's checksums only after that lane's feeder took the segment's
  command, because the feeder's done level of its previous segment stays up until then.
* A slot is reused only after its segment is final and combined, and segments retire in order,
  so a slot's values are never overwritten while a combine or a move reads them.
* The two entries' moves interleave in the shared mover in command order; each job's own
  moves keep their order (its placement walk issues them in segment order), so the ordering
  argument of "Several moves in flight" holds per job, and a result goes only to the entry
  whose tag it carries.
* The mover reads ``[B_i, B_i + size_i)`` and writes ``[F_i, F_i + size_i)`` with
  ``F_i <= B_i``; each write beat is the read beat itself, passed on after it returned, so a
  write never reaches a byte that has not been read.

RAMs
----

None: the accumulator (``2 * D/8`` bytes), the command registers, the two job-table entries
with their ``NL`` slots and prepared-segment FIFOs (``amp_fifo_sync``, ``NL - 1`` entries of
128 bits) are flops (see "Output placement" for their size).
