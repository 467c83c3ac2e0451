Debug and performance unit
==========================

``rtl/dbg/amp_dbg.sv`` answers the ``PERF``, ``TRACE`` and ``DBG`` register regions
(``doc/registers.rst``). It holds the event counters, writes one trace record per completed job
to a ring in host memory, keeps the on-chip event trace, and halts and steps the queue
manager's dispatch. It observes the other units through event structures that they register
next to their source (``amp_pkg::amp_qm_evt_t``, ``amp_cmp_evt_t``, ``amp_inf_evt_t``) and
through the AXI4 channels at the top level; it never stalls any of them.

Notation: ``C`` counters (``num_perf_counters``: 48 server, 8 bring-up), ``T`` on-chip trace
entries (``trace_entries``: 512, 256), ``L`` compression lanes (4, 2), ``I`` inflate lanes
(2, 1), ``D`` AXI data bits (256, 128).

Modules
-------

==================== ======================================================================
Module               Function
==================== ======================================================================
``amp_dbg``          top: register decode and answers, control registers, halt and step
                     control; instantiates the modules below
``amp_dbg_events``   event fan-in: registers the unit event structures and the AXI4 taps,
                     measures read latency per ID, flattens everything into one vector of
                     per-cycle increments (the *source* list below)
``amp_dbg_cnt``      C counters: per-counter source select, 64-bit count in two 32-bit
                     stages, snapshot, freeze, clear, preload, overflow flags
``amp_dbg_trace``    on-chip event trace: event capture, trigger, T x 64-bit RAM, read-back
``amp_dbg_ring``     job trace ring: per-slot dispatch table, record FIFO, write requester
``amp_dbg_halt``     halt and step: the dispatch halt, the lanes' block holds and steps,
                     DBG_STATUS (HALTED, WHERE)
``amp_dbg_win``      debug window: target select, one read at a time through the selected
                     target's read port, the answer for DBG_WIN_DATA
==================== ======================================================================

Interfaces
----------

======================== ======================================================================
Port                     Meaning
======================== ======================================================================
``clk_i``, ``rst_ni``    core clock (500 MHz), synchronous reset, active low
``csr``                  ``amp_csr_if.unit``: the PERF, TRACE and DBG regions (the router sends
                         every address of the three regions here)
``cycle_i``              free-running cycle counter of the register block
``qm_evt_i``             ``amp_qm_evt_t`` from ``amp_qm``: doorbells, dispatches (one per path),
                         completions taken for their record, descriptor-cache full, dispatch
                         idle (nothing between the descriptor cache and the engines)
``cmp_evt_i``            ``amp_cmp_evt_t`` from ``amp_cmp_path``: per lane bytes, tokens, match
                         length bins, bank drops, blocks by coding, stalls
``inf_evt_i``            ``amp_inf_evt_t`` from ``amp_inf_path``: per lane bytes in and out,
                         stalls
``axi_rd``, ``axi_wr``   ``amp_axi_rd_if.monitor``, ``amp_axi_wr_if.monitor``: the manager port
``ring_wr``              ``amp_wr_if.requester``: the trace ring's write requester, the last index
                         of the write DMA (``num_wr_requesters``)
``halt_o``               to ``amp_qm``: dispatch no new job
``step_o``               to ``amp_qm``: one-cycle pulse, let one job be dispatched while halted
``engines_idle_i``       no job in the compression path or an inflate lane
``win_cmp_hash[L]``,     ``amp_dbg_win_if.req``: window read ports into compression lane l's
``win_cmp_hist[L]``,     hash table (WIN_HASH), histograms (WIN_HIST) and code tables
``win_cmp_codes[L]``     (WIN_CODES)
``win_inf_hist[I]``      ``amp_dbg_win_if.req``: window read port into inflate lane i's history
                         (WIN_INF_HIST)
``blk_cmp[L]``,          ``amp_dbg_blk_if.ctrl``: block-boundary hold and step of each
``blk_inf[I]``           compression lane (at its token buffer, held once its encoder has
                         finished every block it has taken) and each inflate lane
``halted_o``             DBG_STATUS.HALTED, also STATUS.HALTED of the global registers
``cnt_ovf_o``            level: some PERF_OVF bit is set (IRQ_STATUS.CNT_OVF cause)
======================== ======================================================================

Performance counters
--------------------

Each counter ``n < C`` has its event select PERF_SEL[n] (EVENT, LANE, SUB). A write of
PERF_SEL[n] converts (EVENT, LANE, SUB) once into a source index and sets the counter to 0;
a selection that names a lane, stage or bin the configuration lacks, or an undefined EVENT,
selects source 0 (counts nothing) and reads back as written.

Sources, their increment per cycle and where they are tapped (all taps are registered in the
unit that owns the signal, then again in ``amp_dbg_events``):

====================== ================================================================ ====
EVENT (LANE, SUB)      Counts, per cycle                                                Tap
====================== ================================================================ ====
NONE                   0                                                                --
CYCLES                 1                                                                --
DOORBELLS              1 per doorbell the queue manager accepts (QTAIL write that       qm
                       moves a tail; ignored doorbells are not counted)
JOBS_DONE              1 per completion the queue manager takes for its record          qm
                       (nop and locally ended jobs included)
JOB_ERRORS             1 per such completion with an error code                         qm
DESC_CACHE_FULL        1 while every descriptor-cache slot holds a descriptor           qm
CMP_BYTES_IN (l)       source bytes on the feeder-to-search stream of lane l            cmp
                       (segment bytes, priming bytes excluded)
CMP_BYTES_OUT (l)      bytes on lane l's write requester data handshake                 cmp
TOKENS_LIT (l)         literal tokens on lane l's token stream (selector output)        cmp
TOKENS_MATCH (l)       match tokens on that stream                                      cmp
MATCH_LEN_BIN (l, b)   match tokens on that stream with a length in bin b (the          cmp
                       bins of the register map)
HASH_BANK_DROP (l)     candidates lane l dropped to bank conflicts (the same count      cmp
                       as HASH_BANK_DROP[l] of the CMP region)
BLOCKS_STORED (l)      code-table answers (HtabInfo beat) for lane l choosing           cmp
BLOCKS_FIXED (l)       stored, fixed or dynamic coding; one per token block that
BLOCKS_DYNAMIC (l)     goes through the table builder (huff auto or dynamic; blocks
                       of huff stored or fixed segments are not counted)
INF_BYTES_IN (i)       bytes on inflate lane i's read data handshake                    inf
INF_BYTES_OUT (i)      bytes on inflate lane i's write data handshake                   inf
INF_SYMBOLS (i)        literal/length symbols inflate lane i decodes (0 to 2 a cycle,   inf
                       the end-of-block code included; stored bytes are not symbols)
INF_BLOCKS (i)         blocks inflate lane i ends (end-of-block code, or the end of a   inf
                       stored block's bytes)
STALL (l, 0) feeder    lane l's feeder-to-search stream valid and not ready             cmp
STALL (l, 1) search    lane l's match search has a window and the selector no room      cmp
STALL (l, 2) selector  lane l's token stream valid and not ready                        cmp
STALL (l, 3) tok. buf. lane l's token-row stream (buffer to encoder) valid, not ready   cmp
STALL (l, 4) builder   lane l's code-table stream valid and not ready                   cmp
STALL (l, 5) encoder   lane l's write data valid and not ready                          cmp
STALL (i, 6) decode    inflate lane i's decoder has a symbol and the copy engine no     inf
                       room
STALL (i, 7) copy      inflate lane i's write data valid and not ready                  inf
AXI_RD_BEATS           R beats taken (RVALID and RREADY)                                top
AXI_WR_BEATS           W beats taken (WVALID and WREADY)                                top
AXI_RD_LAT_BIN (b)     read bursts whose first R beat came in latency bin b             top
AXI_RD_ERRORS          R beats with RRESP SLVERR or DECERR                              top
AXI_WR_ERRORS          B responses SLVERR or DECERR                                     top
====================== ================================================================ ====

Read latency: the AR handshake writes the low 16 bits of the cycle counter into a 64 x 16 RAM
at ARID; the first R beat of a burst (the first beat of its ID after the previous RLAST of that
ID) reads the stamp, and the difference picks the bin one cycle later. The read DMA never has
two bursts of one ID outstanding, so one stamp per ID suffices. A latency of 65,536 cycles or
more, which the 16-bit difference cannot hold, saturates into the last bin (4,096 cycles or
more): each ID keeps a 2-bit age, cleared at its AR and raised (up to 2) at every cycle whose
counter bits 14:0 are 0; at the first R beat an age of 2 (at least 32,768 cycles since the AR)
selects the last bin, an age below 2 (less than 65,536 cycles) leaves the 16-bit difference
exact. So every read burst counts in exactly one bin, and one slower than 4,095 cycles always
in the last.

Counting. A counter counts its source while PERF_CTRL.ENABLE is 1 and FREEZE is 0; the
increments of each cycle are summed without back-pressure (nothing is sampled, nothing waits).
Pipeline from the event to the count: the source unit's register, the fan-in register, the
select register (one per counter, a multiplexer over the source vector by the stored index,
split by increment bit below),
the low-half add (32 bits plus the increment, carry registered) and the high-half add of the
carry in the next cycle. An event is therefore in the counter 5 cycles after its handshake;
ENABLE, FREEZE and CLEAR act on the select stage, so an event within 3 cycles of a change of
ENABLE or FREEZE can fall on either side of it.

Select by increment bit. Most sources carry one bit a cycle; only the token counts (4 bits),
the inflate symbols (2 bits) and the byte counts (6 bits) carry more. ``amp_dbg_cnt`` takes
the bits each source can carry from ``amp_dbg_pkg::src_mask`` (by the source map and the
configuration's lanes) and builds at elaboration two compact lists: the sources that carry
bit 1 (58 in the server configuration) and those that carry bit 4 (the 12 byte counts). A
counter selects bit 0 of its increment over all 128 sources, bits 1 to 3 over the first list
and bits 4 and 5 over the second; a PERF_SEL write stores the source index and its places in
the two lists (looked up once, for all counters, from constant tables), so each counter's
select over the upper bits spans only the sources that have them. The counts are the same
as with a full 6-bit select of every source (a source's bits outside its width are 0).

Lane events. Each compression lane's token counts (TOKENS_LIT, TOKENS_MATCH and the eight
MATCH_LEN_BIN bins, ``rtl/cmp/amp_cmp_path.sv``) are popcounts of one-hot vectors over the
beat's tokens (taken, a match, the match's bin), each a balanced adder tree of ``log2(W)``
levels, not a chain of ``W`` conditional increments per bin.

Snapshot. PERF_CTRL.SNAPSHOT copies every counter (both halves and the pending carry) in the
same cycle into its snapshot; PERF_CNT[n].LO and HI read the snapshot (HI adds the copied
carry). The snapshot is taken after the pending increments of the cycle of the write, so two
reads of one snapshot always agree, and a snapshot never mixes halves of different cycles.

Preload. A write of PERF_CNT[n].LO or PERF_CNT[n].HI loads that half of the live counter and
of its snapshot (so the register reads back as written until the next snapshot); this lets
software and tests place a counter next to its wrap. A snapshot in the same cycle wins over
the snapshot's load. CLEAR sets every live counter to 0; a PERF_SEL write sets its own counter to 0.

Overflow. When a counter passes from 2**64 - 1 to 0, its PERF_OVF bit is set (W1C). While any
PERF_OVF bit is set the unit raises the CNT_OVF cause of IRQ_STATUS (a level: software clears
PERF_OVF, then IRQ_STATUS.CNT_OVF).

Storage: counters and snapshots are flops (C x 64 bits each, 3,072 bits in the server
configuration, below the macro threshold); the per-counter source indices are 7 bits each.

Job trace ring
--------------

With TRACE_CTRL.RING_EN set, the unit writes one 32-byte record for each completion that the
queue manager takes for its completion record, to ``TRACE_RING_BASE + 32 * head``, and then
advances TRACE_RING_HEAD.IDX, wrapping at ``2**LOG2_ENTRIES`` (LOG2_ENTRIES 0 to 16). The
ring is written in completion-record order (per queue the descriptor order). Record layout
(little-endian, byte offsets):

======= ======== ===========================================================================
Bytes   Field    Meaning
======= ======== ===========================================================================
0       queue    queue index
1       opcode   0 nop, 1 compress, 2 decompress as dispatched; 0xFF: the job never
                 reached an engine (ended by the descriptor checks or an abort)
2       status   0 OK, 1 error (as the completion record)
3       err      error code (as the completion record)
4..7    job_id   the descriptor's job_id
8..11   start    cycle the doorbell was seen (the completion record's start stamp)
12..15  disp     cycle the engine took the job (0 when opcode is 0 or 0xFF)
16..19  end      cycle the queue manager took the completion for its record (a few cycles
                 before the completion record's end stamp)
20..23  consumed source bytes consumed (as the completion record)
24..27  produced bytes written (as the completion record)
28..31  seq      records offered since RING_EN was set, this one included, dropped ones too
======= ======== ===========================================================================

Write path: records wait in a 4-entry FIFO; each goes out as one write command of 32 bytes
(one beat of 256 bits, or two of 128) on the ring's requester. Completions never wait for the
ring: a record is written into the FIFO (valid/ready) only in a cycle in which the FIFO can
take it (not full, or its oldest record leaving); when the FIFO is full the record is
dropped, TRACE_RING_HEAD.DROPS counts it (saturating at 65,535) and ``seq`` shows the gap. A ring write that ends in a write error is not retried.
The head advances at each write command; TRACE_RING_BASE and SIZE are sampled when a command
is issued and should be written while RING_EN is 0. A TRACE_CTRL write that sets RING_EN from 0
restarts the ring: head, ``seq`` and DROPS return to 0.

On-chip event trace
-------------------

A T x 64-bit RAM (``amp_ram_2p``; 4 KiB in the server configuration) records events while
TRACE_CTRL.ENABLE is 1. Events: doorbells, dispatches (each path), completions taken for their
record, AXI4 error responses, halts and steps. Each event is captured into a holding register
of its kind; one entry is written a cycle, the kinds in fixed priority (AXI error, completion,
dispatch to compression, dispatch to inflate, doorbell, debug). An event that finds its holding
register still full is lost and counted in TRACE_STATUS.DROPS (every lost event counts, several
in one cycle add up; saturating at 255).

Entry format (bit ranges of the 64-bit entry):

======== ======= ======================================================================
Bits     Field   Meaning
======== ======= ======================================================================
63:60    kind    1 doorbell, 2 dispatch, 3 completion, 4 AXI error, 5 halted, 6 step
59       trig    this entry is the event that fired the trigger
58       path    dispatch: 0 compression path, 1 inflate path; AXI error: 0 read, 1 write
57:52    queue   queue index (doorbell, dispatch, completion); 0 otherwise
51:44    code    dispatch: opcode; completion: error code; AXI error: the response (2 or 3);
                 halted and step: DBG_HALT.MODE (1 job, 2 block)
43:20    value   doorbell: new tail bits 23:0; dispatch and completion: job_id bits 23:0;
                 AXI error: the ID
19:0     stamp   cycle counter bits 19:0 when the event was seen by the unit
======== ======= ======================================================================

Trigger (TRACE_TRIG, TRACE_TRIG_HI): TRIG_NONE records continuously, overwriting the oldest
entries, and never stops. The other kinds match every entry that carries the field they compare:

* TRIG_QUEUE: the queue index equals VALUE[5:0] (bring-up: VALUE[1:0]), on doorbell, dispatch
  (either path) and completion entries;
* TRIG_JOB_ID: the whole 32-bit job_id of the event equals ``{TRACE_TRIG_HI.JOB_ID_HI,
  TRACE_TRIG.VALUE}``, on dispatch (either path) and completion entries (the entry's value
  field keeps job_id bits 23:0; the compare uses the event's full job_id);
* TRIG_ERROR: with VALUE[7:0] = 0 any error, else that error code: a completion whose error
  code is not NONE and matches; an AXI4 error entry, whose response gives the code RD_SLVERR,
  RD_DECERR (read, RRESP 2 or 3), WR_SLVERR or WR_DECERR (write, BRESP 2 or 3).

Before the trigger the trace records continuously; the first matching event after ENABLE is
set fires the trigger: its entry is marked, TRACE_STATUS.TRIGGERED is set, and after
POST_DEPTH more entries the trace stops (TRACE_STATUS.STOPPED). When two matching events arrive
in one cycle the one of the lowest holding-register index (the priority order above) is
marked. A matching event that is lost because its holding register is full still fires the
trigger: it is counted in DROPS, TRIGGERED is set in the cycle it is lost, no entry is marked,
and the POST_DEPTH entries are the next ones written (with POST_DEPTH 0 the trace stops at
once). POST_DEPTH is clamped to ``T - 1`` (511 server, 255 bring-up): a larger value acts as
``T - 1`` and TRACE_CTRL reads back the value written. The RAM then holds the trigger entry,
POST_DEPTH entries after it and up to ``T - 1 - POST_DEPTH`` entries before it (the pre-trigger
depth); a POST_DEPTH of ``T - 1`` or more leaves no pre-trigger entry, and the trigger entry is
never overwritten. Writing TRACE_CTRL with ENABLE going from 0 to 1 restarts the trace: WR_IDX,
WRAPPED, TRIGGERED, STOPPED and DROPS return to 0.

Read-back: a read of TRACE_RD_DATA_LO reads entry TRACE_RD_IDX (modulo T) from the RAM and
latches bits 63:32 for TRACE_RD_DATA_HI. An entry not written since reset or the last restart
reads 0. Read the trace while it is stopped or disabled; a read of the entry being written in
the same cycle returns either entry. The oldest entry is at
WR_IDX once WRAPPED is set, else at 0.

Halt and step
-------------

``amp_dbg_halt`` drives the queue manager's dispatch halt (``halt_o``, ``step_o``) and every
lane's ``amp_dbg_blk_if.ctrl`` (``hold``, ``step``; ``held`` back), and computes DBG_STATUS.

DBG_HALT.MODE = HALT_JOB: the queue manager's dispatch loads no new job into its request
registers (``halt_o``); jobs already in the engines or waiting in a request register run to
their end and their completions are written. DBG_STATUS.HALTED (WHERE = WHERE_JOB) and
STATUS.HALTED are 1 once nothing is between the descriptor cache and the engines and the
engines are idle. Doorbells, descriptor fetches and completion records go on while halted.

DBG_STEP (written 1 while MODE is HALT_JOB) lets exactly one job be picked for dispatch (a
credit in ``amp_qm_dispatch`` that the next pick consumes); HALTED drops while that job runs and
returns when it has ended. A step while no job is ready waits for the next one.

DBG_HALT.MODE = HALT_BLOCK: ``hold`` is 1 on every compression lane (held at its token buffer:
no token of the next block is taken) and every inflate lane (no next block header is parsed),
and the queue manager's dispatch is halted as under HALT_JOB (``halt_o``): no job is loaded
into a request register. Each lane finishes the Deflate block it is in and stands before its
next block; a lane with no job is held. A job already between the descriptor cache and an
engine when HALT_BLOCK is written still reaches its lane and stands before its first block.
DBG_STATUS.HALTED (WHERE = WHERE_BLOCK) and STATUS.HALTED are 1 once every lane's ``held`` is
1, the dispatch holds no job in hand-over (nothing between the descriptor cache and the
engines, the ``disp_idle`` event of ``amp_qm``) and no step is kept (below). So while HALTED
reads 1 under HALT_BLOCK no lane moves and no job is dispatched; doorbells, descriptor fetches
and completion records go on.

Each lane reports ``busy`` on its ``amp_dbg_blk_if``: it has a job, running or standing before
one of its blocks (a compression lane from the segment command offered to its token buffer
until the token buffer is idle again; an inflate lane from its intake to its result). A lane
*stands* when ``held`` and ``busy`` are both 1. DBG_STEP (written 1 while MODE is HALT_BLOCK)
is taken by exactly one lane's next block:

* when some lane stands, the step goes, as a one-cycle ``step`` in the cycle after the write,
  to the lowest-numbered standing lane (compression lanes 0 .. L-1 first, then the inflate
  lanes); that lane runs its next block and holds again at its end; no other lane moves and
  no job is dispatched;
* when no lane stands, the step dispatches one job (a job step to ``amp_qm_dispatch``, as
  under HALT_JOB) and is kept; the first cycle in which a lane stands (the job has reached it
  and stands before its first block), the kept step goes to the lowest-numbered standing
  lane, which runs that block. A job that reaches no lane (one the engine ends at once) leaves
  the step kept for the next job that does. A step while no job is ready waits for the next
  one, and HALTED reads 0 while a step is kept. A DBG_STEP written while a step is kept adds
  nothing.

A lane that is running its block when the step comes is not a target. Dropping ``hold``
(writing HALT_NONE or HALT_JOB) drops a kept step. A step written while MODE is HALT_NONE does
nothing. Asserted by ``amp_dbg_halt_chk``: a block step goes to one lane at most, and only to a
lane that stood in the cycle before; the block hold always comes with the dispatch halt; HALTED
only while the dispatch is halted.

A lane itself still keeps a step that reaches it while it has no job (its ``held`` is 1
whether or not it keeps one); since the debug unit steps only standing lanes, that happens only
when a job leaves a lane in the cycle its step arrives, and such a step is dropped with
``hold``. A compression lane has no job once its token buffer is idle (the encoder has taken
the job's last row); an inflate lane once its controller is idle (the job's result handed
on).

A compression lane's ``held`` is the AND of two conditions, combined in ``amp_cmp_path``: its
token buffer stands at the boundary (or is idle) with the closed block handed on, and its
encoder has finished every block it has taken (``amp_enc_seq``'s ``blk_wait_o``: idle with no
segment command, waiting for the next block's record, or a stored segment waiting for its first
row). The token buffer alone stands as soon as the encoder has taken the block's last row and
its record, while the encoder still codes and writes that block; the encoder condition keeps
HALTED at 0 until then. A lane held mid-job still reads held, since its encoder waits for the
next block's record there, so HALTED is reached at every boundary. After the step that runs a
job's last block, HALTED returns once the encoder is idle again: the block, the trailer and the
flush are written (the write DMA has reported the segment's writes done) and the segment's
result is handed to the scheduler; the completion record follows through the queue manager.
The groups of the last block before a mid-job boundary are issued when the encoder waits; they
may still be in the encoder's code and packing pipeline (8 + log2(W) cycles while the write
port takes beats) when ``held`` rises, and the packer keeps the bits short of a whole beat until
the next block's bits come. The token buffer keeps its own ``held`` for its step gate, its
histogram window and its checker; ``busy`` is the token buffer's. Asserted by
``amp_tok_row_chk``: while ``blk_wait_o`` is 1 the encoder takes no block record and no token
row.

A multi-segment compression job stands on each of its lanes in turn: each step runs one block
of the lowest-numbered lane that stands.

HALTED is computed from the condition above for its mode, required in 4 cycles in a row, and
restarts its count at every step, so that a lane's ``held`` has up to 3 cycles to fall after a
step and a job in its hand-over between the dispatch and an engine never shows as a halt.
Writing HALT_NONE resumes: ``halt_o`` and every ``hold`` fall in the cycle after the write.
Halting does not change what a job computes: the output of a halted and resumed run equals
that of an unhalted run; only the stamps move.

Trace entries: kind 5 when HALTED rises, kind 6 for each DBG_STEP written while MODE is
HALT_JOB or HALT_BLOCK (one entry per step, whether it went to a lane, dispatched a job or was
kept); the ``code`` field holds the mode (1 job, 2 block).

Debug window
------------

``amp_dbg_win`` reads one 32-bit word of a unit's storage through that unit's
``amp_dbg_win_if`` port. DBG_WIN_SEL (TARGET, LANE) selects the port and DBG_WIN_ADDR the word
address inside it; both read back as written. Targets:

============= ================================= =============================================
TARGET        Port                              Word layout
============= ================================= =============================================
WIN_HASH      ``win_cmp_hash[LANE]``            ``doc/units/match_search_lane.rst``
WIN_HIST      ``win_cmp_hist[LANE]``            ``doc/units/token_buffer.rst``
WIN_CODES     ``win_cmp_codes[LANE]``           ``doc/units/encoder.rst``, "Code-table window"
WIN_INF_HIST  ``win_inf_hist[LANE]``            ``doc/units/inflate_lane.rst``
============= ================================= =============================================

A read of DBG_WIN_DATA:

- answers SLVERR at once (2 cycles, like any register) while DBG_STATUS.HALTED is 0, for a
  TARGET above 3, and for a LANE at or past the target's lane count (``L`` or ``I``);
- otherwise raises ``req_valid`` with ``req_addr`` = DBG_WIN_ADDR.ADDR on the selected port
  until ``req_ready``, waits for the port's one ``rsp_valid`` and answers: SLVERR for
  ``rsp_err`` (an address past the end of the target), else OKAY with ``rsp_data``.

One read is outstanding at a time (the register port carries one access at a time, and the
next access is not taken before the window's answer). The answer time is the target's: the
register router's time-out (256 core cycles) answers SLVERR for a target that takes longer,
and the unit still takes the late answer before it takes another access, so a late answer is
never given to a later read. A target serves reads only while its owner is idle or held; it may
hold ``req_ready`` low while its own traffic needs the storage.
Every target of the register map has its read port: the hash table in the match-search lane,
the histograms in the token buffer, the code tables in the encoder and the history in the copy
engine (their word layouts are in those units' pages).

Register answers
----------------

The unit answers each access 2 cycles after the router's request (the counter snapshot and
trace RAM reads take the first of them), except a DBG_WIN_DATA read that goes to a target (its
answer waits for the target's, see "Debug window"); writes act in the cycle after the
request. Counter
registers of counters ``n >= C`` and addresses of the regions that hold no register answer
SLVERR.

Storage
-------

=============================== ===================================== =======================
Array                           Size (server; bring-up)               Kind
=============================== ===================================== =======================
counters, snapshots             48 x 64 and 48 x 65 bits; 8 x 64,     flops (each array below
                                8 x 65                                the macro threshold)
source indices, PERF_SEL words  48 x (7 + 6 + 4), 48 x 16 bits        flops
source vector                   128 x 6 bits                          flops (fan-in register)
on-chip trace                   512 x 64 bits (4 KiB); 256 x 64       ``amp_ram_2p`` (macro)
read-latency stamps             64 x 16 bits, 64 x 2 bits of age      ``amp_ram_2p`` (flops); flops
ring FIFO                       4 x 256 bits                          ``amp_fifo_sync`` flops
per-slot dispatch table         16 x 40 bits                          flops
=============================== ===================================== =======================

Latency and throughput
----------------------

- Event to counter: 5 cycles; every event of every cycle is counted.
- Completion taken by the queue manager to the ring's write command: 5 cycles when the FIFO
  is empty.
- Event to trace entry: 3 cycles when its holding register wins; one entry a cycle.
- Halt: dispatch stops at the next pick (the request already in D1 still loads);
  ``halt_o`` is registered. HALT_BLOCK: ``hold`` rises in the cycle after the DBG_HALT write;
  HALTED 5 cycles after the last lane's ``held`` and the dispatch's idle both hold.
- Step: ``step`` is a one-cycle pulse in the cycle after the DBG_STEP write.
- Window read: 3 cycles plus the target's answer time (request to ``rsp_valid``).
- The unit adds no back-pressure to any unit; its only traffic is the ring's 32-byte writes
  (one per job), which share the write DMA with the other requesters. Target (specification):
  counters and trace enabled, under 1% throughput loss.

What was run: ``make lint``, ``make elab``, and the existing register and job-path tests
(``test_top_regs.py``, ``test_top_jobpath_*.py``). The unit's own tests and the throughput
loss figure are in the test plan, written apart from the RTL. With the window requester, the
block hold control and the inflate taps: ``make lint`` (Verilator with and without the checkers, slang,
Verible) and ``make elab`` on both configurations, and ``test_top_dbg.py`` and
``test_top_regs.py`` in the bring-up configuration (11 passed; the HALT_BLOCK and inflate
counter tests xfail, the lanes' side being tied off), and the halt-at-job test case
(``tc_dbg_halt``, compress and inflate) in the bring-up configuration, which the suite runs
in the server configuration only: halt, step and resume passed with outputs equal to the
unhalted run's, the window answering SLVERR for the tied-off targets. In the server
configuration the same two files: 15 passed, 3 xfail (the inflate counter test, and the two
halt-at-job tests, whose window reads of WIN_HASH and WIN_INF_HIST answer SLVERR). The window's behaviour with a real target
of a lane (hash table, histograms, history) and HALT_BLOCK with lanes that hold have not been
simulated: those units' ports are tied off on this side.
With the lanes' block holds connected: ``test_top_dbg_halt_block_window`` passes in both configurations, and
``test_top_dbg_halt_block[compress]`` and ``[inflate]`` there halt, take 3 steps for their 3
blocks and give the unhalted output, then fail on the poll after the last step
(``doc/known_issues.rst``).

Flat wrapper and synthesis
--------------------------

``amp_dbg_flat`` gives each interface port of ``amp_dbg`` flat ports named after its signals:
``csr_*`` (``amp_csr_if``, unit side), ``axi_*`` (the AXI4 channel signals it observes; the
address, attribute and data fields are passed to the interface and not read), ``ring_*``
(``amp_wr_if``), ``blk_cmp_*`` and ``blk_inf_*`` (one bit a lane), ``win_cmp_hash_*``,
``win_cmp_hist_*``, ``win_cmp_codes_*`` and ``win_inf_hist_*`` (one element a lane); wires
only. On this release's RTL (the counters' selects by increment bit with compact lists,
above), ``make synth SYNTH_TOP=amp_dbg_flat CONFIG=1`` (bring-up configuration, slow corner,
2 ns clock with 20% of the period as port delay, ``syn/unit.sdc``) gives 33,883 cells, 5,698
flops, 2 ``fakeregfile_128x64``; worst setup slack +935.9 ps, total negative slack 0.
``make synth SYNTH_TOP=amp_dbg_flat CONFIG=0`` (server) gives 104,354 cells, 12,659 flops, 4
``fakeregfile_128x64``; worst setup slack +868.1 ps, total negative slack 0. The worst path in
both is the trace ring's size register (``ring_log2_q``) through the ring's write address to
``ring_cmd_addr_o``, at the output port's 20% delay.

Tests of the debug window's hash table, the counters' wrap, the cost and the rules under
review (written from this page, ``doc/registers.rst`` and the lane pages, apart from the RTL):

- ``test_top_dbg_win_hash`` (both configurations): at a job boundary after a level-fast and a
  level-default one-lane job, WIN_HASH rows against the reference model's hash table of the
  job's input (``ampmodel.tokenizer.hash_table``): every written row current with the
  model's slot positions and bytes, sampled empty rows and the previous job's rows not
  current, one table epoch; passes in both configurations.
- ``test_dbg_cnt_wrap`` (unit bench of ``amp_dbg_cnt``, both configurations' counter
  counts): a snapshot in every cycle around the wrap of the low half and of the whole
  counter reads a whole number of counted cycles (the carry pending between the halves is
  copied), the overflow flag is set exactly when the counter wraps; passes, and fails with
  the snapshot's copy of the pending carry removed (tried on a copy of the RTL).
- ``test_top_dbg_cost_bench_inflate`` (make test) and ``test_top_dbg_cost_bench_compress``
  (pytest marker ``long``, ``make test-long``): counters and trace on against off on the
  specification's benchmarks, in one run.
- Rules that this page does not state yet, each tested by an expected failure of this tree:
  the queue trigger fires on every entry carrying a queue, the job-id trigger compares 24
  bits on every entry carrying a job id, the error trigger fires on AXI error entries, a
  POST_DEPTH of ``T - 1`` or more stops the trace with the trigger entry kept as the oldest
  and ``T - 1`` entries after it (``test_top_dbg_trig``); a read latency of 65,536 cycles
  or more counts in the last AXI_RD_LAT_BIN bin (``test_top_dbg_lat_wrap``); one DBG_STEP
  runs one block on one lane, and HALT_BLOCK dispatches no job while HALTED means no lane
  moves (``test_top_dbg_step_one``). Not tested: a matching event dropped by a full holding
  register (no stimulus found that fills a holding register on demand: an inflate job whose
  every source beat answered SLVERR, with two doorbells written at twelve offsets around its
  first error beat, gave 16 to 24 trace entries and no drop in bring-up).
