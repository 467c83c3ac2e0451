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

For a job of ``N`` source bytes and ``L`` lanes (descriptor ``lanes``; 0 is ``NL``) the number
of segments and their bounds are those of ``doc/compressed_output.rst``:

* ``n = min(L, max(1, ceil(N / 65536)))``; when ``ceil(N / n) > 524288``,
  ``n = ceil(N / 524288)``.
* Segments ``0 .. n-2`` hold ``4096 * ceil(ceil(N / 4096) / n)`` bytes each; segment ``n-1``
  holds the rest. ``start_i`` is the sum of the lengths before segment ``i``.
* Segment ``i`` is primed with ``P_i = min(prime_len, start_i)`` bytes; ``P_0 = 0``.

The divisions are by constants or by ``n`` (1 to 4 lanes and, beyond the lane count, at most
``ceil(2**29 / 524288) = 1024`` segments). The segment length is computed once per job, in a
few cycles, by comparing ``ceil(N / 4096)`` with ``n`` times a candidate (shift and add), not
by a divider.

Each segment command (``amp_pkg::amp_seg_t``) carries the job tag, format, level, huff,
``first`` (segment 0: the zlib or gzip header), ``last`` (segment ``n-1``: BFINAL and the
trailer), ``prime_len = P_i``, ``seg_len``, ``src_addr = src + start_i - P_i`` (the first
priming byte), and the destination of the segment's compressed bytes.

This build
----------

This build gives every job whole to one free lane: ``n = 1``, ``first = last = 1``,
``prime_len = 0``. Jobs run in parallel, one per free lane, and complete out of order (the queue
manager restores per-queue order). A job is completed at once, without reading its source, with
``ErrUnsupported`` (0x0A) when:

* it needs more than one segment: ``L >= 2`` and ``N > 65536``, or ``N > 524288``;
* ``flags.gather`` is set (the feeder does not read gather lists yet).

Multi-segment jobs will use the same interfaces. What follows from here on in this section is
the design for them; it is not built:

* Destinations. Each segment's output size is unknown until it ends, and the output must be one
  contiguous stream. Segment 0 writes at ``dst_addr``; segment ``i > 0`` writes into a staging
  area and is moved behind segment ``i-1`` once that segment's size is known. The staging rule
  is left to the table-builder release; the command already carries ``dst_addr`` and
  ``dst_cap`` per segment.
* Checksum. Each lane's checksum unit covers its own segment. The scheduler combines them in
  segment order: Adler-32 with ``s1 = s1a + s1b - 1`` and
  ``s2 = s2a + s2b + len_b * (s1a - 1)`` modulo 65521 (a few-cycle shift-add multiply and the
  folding reduction of ``doc/units/checksum.rst``), CRC-32 by multiplying the first CRC by
  ``x**(8 * len_b)`` modulo the generator (square-and-multiply over the bits of ``len_b``, one
  32-bit carry-less product a cycle) and adding the second. The result reaches the encoder of
  the last segment on its trailer port before its trailer.
* Segments beyond the lane count run when a lane of the job frees.

Scheduler function
------------------

#. Intake: ``job.req_ready`` is high when a lane is free and its command fork is empty, or when
   the job will complete at once and the immediate-result register is empty. The checks above
   are one compare level on the descriptor and add no cycle.
#. Dispatch: the lowest-numbered free lane takes the job. Its command fork presents the segment
   command to the lane's feeder, match-search lane, token buffer and encoder, each on its own
   ``amp_seg_if`` (valid held until that unit's ready; a unit that has taken it is not offered
   it again). With ``huff = stored`` the match-search lane gets no command (see the feeder).
#. Completion: a lane's job is complete when its encoder reports done (the write DMA's done for
   the segment, after the last write response) and its feeder reports its input ended and the
   checksum final. The lane's result goes to a pending-result register; a round-robin arbiter
   (``amp_arb_rr``) over the lanes and the immediate-result register loads the registered
   ``job.done_*`` output. The lane is free again when its result is taken.

Result fields: ``err_code`` in priority ErrAborted, the read error (ErrRdSlverr, ErrRdDecerr),
the write error (ErrOutOverflow, ErrWrSlverr, ErrWrDecerr), else ErrNone; ``consumed`` is
``src_len`` (also after a write error or an overflow, which drop output, not input; 0 after an
abort or a read error); ``produced`` is the write DMA's ``done_bytes``; ``checksum`` is the
Adler-32 for zlib and the CRC-32 for raw and gzip; ``err_bit_offset`` is 0.

Abort. ``job.abort_valid`` with queue ``q`` marks every lane whose job belongs to ``q`` as
aborted (and an immediate result of ``q``). The mark is a level that the lane's feeder sees: it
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
* Checksum: the segment range's read beats go straight to the checksum unit (``Bytes = D/8``),
  packed from byte 0, so the checksum sees only segment bytes at the read rate.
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
``abort_o[l]``            lane l's job is aborted (level until the lane is free)      out
``seg_*``                 segment command (valid, ready, ``amp_seg_t``)              feeder
``rd_*``                  signals of ``amp_rd_if.requester``, AXI data width          feeder
``strm_*``                signals of ``amp_strm_if.src #(W)`` to the match-search     feeder
                          lane
``lit_*``                 signals of ``amp_tok_if.src #(W)``: literal tokens of a     feeder
                          stored segment
========================= ========================================================== ========

The feeder's ports are flat signals named after the interface they carry (``rd_req_valid_o``
is ``req_valid`` of ``amp_rd_if``), so that the feeder can be synthesized and timed alone;
``amp_cmp_path`` connects them to the interface instances.

Pipeline, latency and throughput at 2 ns
----------------------------------------

* Scheduler: descriptor to segment command valid 1 cycle (the command is registered in the
  fork); result to ``done_valid`` 2 cycles (pending register, output register). One job is
  accepted per cycle while lanes are free.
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

gives the feeder (with its checksum unit) a worst setup slack of +465.9 ps, no failing path.
The worst path is the segment range's start address (``src_addr + prime_len``, 48 bits) to
``rd_req_addr_o``. The scheduler was not synthesized alone (its ``job`` port is an interface).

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

RAMs
----

None: the accumulator (``2 * D/8`` bytes) and the command registers are flops.
