Queue manager
=============

The queue manager (``rtl/qm/``, top module ``amp_qm``) runs the descriptor rings of the job
queues: it takes doorbells, schedules the queues, fetches descriptors into a shared 16-entry
descriptor cache, checks them, dispatches them to the compression path and the inflate path,
and writes one completion record per descriptor, in descriptor order per queue, followed by the
queue's message-signaled interrupt (MSI) where requested. Ring, descriptor and completion-record
layouts are in ``doc/descriptors.rst``.

Parameters
----------

========== =================================================================================
Name       Meaning
========== =================================================================================
Config     configuration number (``amp_cfg_pkg``): ``NumQueues = num_queues(Config)`` (64
           server, 4 bring-up), lane count and window for the descriptor checks, AXI data
           width (checked against the width of ``desc_rd`` and ``cmpl_wr``)
========== =================================================================================

``amp_qm_flat`` instantiates ``amp_qm`` with flat ports (one group of ports per interface,
named after its signals) for unit synthesis and timing and for integrations without
SystemVerilog interfaces; it adds no logic.

Fixed sizes: 16 cache slots (``amp_cfg_pkg::DescCacheEntries``), at most 8 of them held by one
queue (``QueueSlotCap``), 4 that only class 1 may take (``HiReservedSlots``), 4 doorbell records
per queue, 8 descriptor fetches outstanding, 4 completion-path writes outstanding (the write
DMA's commands in flight per requester, ``amp_wdma_resp``; the queue manager's own done FIFO
has 8 entries).

Interfaces
----------

================ ========================= =======================================================
Port             Type                      Use
================ ========================= =======================================================
clk_i, rst_ni    clock, synchronous reset  core clock (500 MHz), active low
csr              ``amp_csr_if.unit``       queue registers, ``RegQueueBase`` + 64 B per queue
cycle_i[63:0]    input                     free-running core cycle counter; bits 31..0 stamp
desc_rd          ``amp_rd_if.requester``   descriptor fetch (read DMA requester 0)
cmpl_wr          ``amp_wr_if.requester``   completion records and MSI writes (write DMA
                                           requester 0)
cmp_job          ``amp_job_if.manager``    compression path: compress jobs
inf_job          ``amp_job_if.manager``    inflate path: decompress jobs
irq_job_err_o    output, one-cycle pulse   a completion record with status error was written:
                                           pulsed at the record's done report (its write
                                           response, OKAY), never at its command
irq_fault_o      output, one-cycle pulse   a queue took a fault (see QSTATUS.fault)
irq_db_ovf_o     output, one-cycle pulse   a doorbell was ignored as an overflow
irq_queue_o[5:0] output                    queue of this cycle's ``irq_*`` pulse (for
                                           ``IRQ_ERR_QUEUE``); with pulses of several causes in
                                           one cycle, the queue of the first of job error, fetch
                                           fault, completion fault, doorbell overflow
ctrl_enable_i    input                     ``CTRL.ENABLE``: while low no fetch is issued and no
                                           job is dispatched; an unconnected port reads 1
busy_o           output, registered        a fetch, a descriptor in the cache (waiting, at an
                                           engine or completing), a completion write or an
                                           abort is in flight (for ``STATUS.BUSY``)
================ ========================= =======================================================

Registers (per queue q, at ``RegQueueBase + 64 * q``)
-----------------------------------------------------

====== ============= ====== =============================================================
Offset Name          Access Fields
====== ============= ====== =============================================================
0x00   RING_BASE_LO  RW     31..6 ring base bits 31..6 (bits 5..0 read zero)
0x04   RING_BASE_HI  RW     15..0 ring base bits 47..32
0x08   RING_SIZE     RW     3..0 log2 of the ring entries, 1 to 15; a write of 0 stores 1
0x0C   QHEAD         RO     14..0 index of the next descriptor to fetch
0x10   QTAIL         RW     14..0 tail index; a write is the doorbell
0x14   QCTRL         RW     0 enable, 1 drain, 2 abort (write 1, reads 0), 8 priority class,
                            19..16 weight in dispatches per round (0 counts as 1)
0x18   QSTATUS       RO/W1C 0 busy, 1 idle, 2 drained (read only); 3 aborted, 4 fault,
                            5 doorbell overflow, 6 doorbell dropped (sticky, write 1 to
                            clear); 12..8 cache slots held (read only)
0x1C   MSI_ADDR_LO   RW     31..2 MSI address bits 31..2
0x20   MSI_ADDR_HI   RW     15..0 MSI address bits 47..32
0x24   MSI_DATA      RW     31..0 value written by the MSI
0x28   MSI_CTRL      RW     0 enable
0x2C   QDONE_COUNT   RO     completion records written (write response OKAY), modulo 2**32
====== ============= ====== =============================================================

Offsets 0x30 to 0x3C, queue numbers at or above ``NumQueues`` and addresses outside the queue
region answer with ``rsp.error``. Writes honour ``wstrb`` per byte. Writes to read-only
registers are ignored. After reset every queue is disabled, ``RING_SIZE`` is 1, ``QSTATUS``
reads 0x2 (idle) and the other registers are zero; the RAM-held registers are cleared by a
sweep of ``NumQueues`` cycles after reset, during which register accesses wait.

Status definitions: *busy* is set while a fetch of the queue is outstanding, a descriptor of the
queue is in the cache, a completion write of the queue waits for its response, or an abort of
the queue runs. *idle* is ``!busy`` with head equal to tail. *drained* is ``drain && idle``.

Function
--------

Doorbells
  A write of ``QTAIL`` with new tail T, old tail T0, head H and ring mask M is ignored, and
  flagged in ``QSTATUS`` with an ``irq_db_ovf_o`` pulse, when T has bits above the ring size or
  ``(T - H) & M < (T0 - H) & M`` (the tail would pass the head). A doorbell equal to T0 does
  nothing. Doorbells are ignored while the queue drains or aborts. An accepted doorbell moves
  the tail and appends a doorbell record {T, cycle} to the queue's record FIFO (4 records,
  in RAM). Each descriptor's start stamp is the cycle of the record that covers it: the cycle
  the register access reached the queue manager. With the record FIFO full, the newest record's
  tail is extended and its stamp kept, so descriptors posted by that doorbell carry the earlier
  doorbell's stamp (their latency reads longer, never shorter); the doorbell's register access
  reads the newest record with the ring word, so that the extension rewrites the record with
  its own stamp. The check and the tail write happen in the access's S2, on the ring word read
  in S1 (*Ring-word port*): register accesses are taken one at a time and in order, so
  doorbells reach the ring word in the order of their register writes, and none is lost (a
  doorbell waits in S1, holding the register bus, until the ring port takes it).

Ring-word port
  The ring base, ``RING_SIZE``, head and tail of a queue are one RAM word (``amp_qm_ring``).
  Every use goes through one read-modify-write port: an op is granted in O0, where the RAM is
  read, and sees the word in O1, where it writes it back changed (the word read in O0 misses at
  most the write made in that same cycle, which is forwarded). One op is granted a cycle, in
  fixed priority:

  1. set-back of the head after a fetch error (from arrival stage A2, which cannot wait:
     always granted in its cycle);
  2. head advance of a fetch issue (held in a one-entry register from the request handshake
     until granted; no new fetch is taken while it is held);
  3. fetch issue read (stage G waits for the grant; it is not granted in the cycle after a
     register op, so that the doorbell record read with it sees that op's doorbell or abort);
  4. register access (S1 waits for the grant): ``RING_BASE_LO/HI``, ``RING_SIZE``, ``QHEAD``,
     ``QTAIL`` reads and writes (the doorbell), and ``QCTRL`` writes (an abort start sets
     head = tail in the word).

  A register access never starves: set-backs come at most one per fetch end (at most 8
  fetches outstanding), an advance and a fetch read at most once per fetch issue (at least 5
  cycles apart), so a waiting register access is granted within a bounded number of cycles
  (the checker ``amp_qm_ring_chk`` asserts 24). Without competing ops it is granted at once and
  the register response keeps its 3 cycles. Head writes of an aborting queue are ignored
  (an advance or set-back granted after the abort start cannot undo head = tail).

Scheduler
  A queue is ready when it and the block (``ctrl_enable_i``) are enabled, without fault or
  abort, head differs from tail (its non-empty flag, *Per-queue state*), no fetch of the queue
  is in progress and it holds fewer than ``QueueSlotCap`` (8) cache slots. A queue is *short*
  when it holds fewer waiting descriptors (reserved for its fetch or in the cache, not yet
  dispatched) than its weight ``w_q``. Two ``amp_arb_rr`` arbiters, one per priority class, take
  the ready queues of their class, only the short ones when any ready queue of the class is
  short; class 1 is granted strictly before class 0. A grant is taken only when the fetch issue
  stage is empty and the fetch FIFO has room, a class-1 grant when a cache slot is unreserved, a
  class-0 grant when more than ``HiReservedSlots`` (4) are. So the fetch follows the weights: a
  queue that the dispatch drains by ``w_q`` a round gets the freed slots before queues that
  already hold a round's worth, and a queue of weight 1 cannot keep most of its class's slots
  while a queue of weight 4 runs dry. A granted queue is not ready again until its fetch has
  returned.

Fetch
  One read through ``desc_rd`` fetches k contiguous descriptors, k the least of: descriptors
  posted, descriptors up to the ring's wrap, descriptors up to the end of the oldest doorbell
  record, the queue's room under its cap (8 less the slots it holds), for a short queue's
  grant its room under ``2 * w_q`` waiting descriptors (two rounds' worth, so that one short
  queue does not take the slots of the others), and the unreserved cache slots of its class
  (all of them for class 1, those beyond the 4 reserved for class 0). The slots a queue holds
  are counted per queue: plus k at issue, minus the unused reservations at the end of the
  fetch, minus one for each of its slots freed by a completion. The waiting descriptors are
  counted the same way, except that a slot leaves the count at its dispatch (or at its free
  when it was never dispatched: nop, failed check, abort). The k slots are reserved at issue (credit
  counter) and taken from the free list as the descriptors arrive, so the return stream never
  stalls (``rsp_ready`` is constant 1). The head moves by k at issue. A fetch whose queue has
  lost enable, taken a fault or started an abort while in the issue stage is dropped.

Descriptor checks
  Performed on each arriving descriptor, in the order of ``doc/descriptors.rst``:
  BAD_OPCODE; for compress and decompress BAD_FORMAT; for compress BAD_LEVEL, BAD_HUFF,
  BAD_LANES (above ``num_cmp_lanes``), BAD_PRIME (above 32768 or the configuration's window);
  BAD_LENGTH (decompress with src_len 0, src_len of 2**29 or more, a gather job with
  gather_count 0); BAD_ADDR (bits 63..48 of src_addr, dst_addr, cmpl_addr; cmpl_addr not
  32-byte aligned; ctx_addr's bits 63..48 or ctx_addr not 64-byte aligned for a job with
  exactly one of first, last and middle, so middle with first or last, and all three, go on
  to BAD_FLAGS whatever ctx_addr holds); BAD_FLAGS (undefined flag bits, the middle bit with
  first or last or on a compress job or a nop, reserved bytes not zero); UNSUPPORTED (first
  or last alone on a compress job, format 3 or 4 on a compress job or on a decompress job
  with exactly one of first, last and middle; ``doc/descriptors.rst``). A nop is checked only for
  its flags, reserved bytes and cmpl_addr. A failing descriptor is marked done in the cache
  with its code and is not dispatched.

Unusable completion address
  A descriptor with cmpl_addr bits 63..48 set or cmpl_addr not 32-byte aligned cannot report.
  It and the rest of its fetch are dropped, the head is set back to it, and the queue takes a
  fault (``QSTATUS.fault``, ``irq_fault_o``). Descriptors before it complete normally.

Fetch read error
  An error response (``rsp_err``) ends the fetch: the descriptors delivered before it are kept,
  the head is set back to the first descriptor not delivered, the unused slot reservations
  return, and the queue takes a fault. Clearing the fault (write 1) lets the queue fetch again
  from its head; an abort skips the descriptors.

Descriptor cache
  16 slots shared by all queues. A slot holds the descriptor (RAM, 512 bits), its completion
  information (RAM: cmpl_addr, job_id, irq flag, start stamp), its engine result (RAM) and
  flops: valid, done, dispatched, local result and code, queue, path, priority class, the link
  to the queue's next slot and the list-head bit. Each queue keeps an ordered list of its slots
  (tail slot pointer per queue, next pointer per slot); appends happen in descriptor order
  because a queue has at most one fetch outstanding and the read DMA returns in order. An age
  matrix orders the slots by arrival.

Dispatch
  For each path, a slot is picked among the undispatched, unfenced slots of that path (for the
  compression path, among those whose job class the path could take now, below): class 1 before
  class 0; inside the class, the slots of queues that have dispatches left in the current round
  before the others (*Fairness*); among those, the oldest. It is read from the descriptor RAM and
  loaded into the path's request register (``req_*``). The two paths share the RAM read port and
  alternate; one slot is picked every other cycle, because the cycle after a pick charges it to
  its queue's round and the next pick must see the charge. A slot is picked for a path only when
  its request register is empty and the path's readiness for the job's class was high in the
  previous cycle without a handshake: the choice is made when the engine can take the job, not
  ahead of it, so a class-1 job that arrives while the engines are busy is the next one started,
  rather than waiting behind a class-0 job already held in the request register. The readiness is
  ``req_class_ready`` of ``amp_job_if``, one level per job class (``amp_pkg::amp_job_class_e``,
  not the queues' priority classes) that does not look at ``req_desc`` (with the request register
  empty that is the previous job's): compression path, ``JobWhole`` a free lane for a job of one
  segment and ``JobMulti`` a free job-table entry for a job of more than one
  (``doc/units/segment_scheduler.rst``); inflate path, a free lane for every job. The cache keeps
  each compress slot's class (``amp_pkg::cmp_job_class`` of its ``lanes`` and ``src_len``, set at
  allocation) and offers a compress slot only while its class is ready, so a job of one segment is
  never held behind a multi-segment job that waits for a job-table entry, even an earlier one of
  its own queue: the job of one segment is then dispatched first, and the records still come in
  queue order (``doc/descriptors.rst``). A job that the engine still cannot take when it is
  presented (a whole job whose lane went to a segment in the meantime, a stateful decompress job
  behind the lane that runs its stream) waits in the request register. The cost is 3 cycles from
  a free lane to ``req_valid``. No slot is picked while ``ctrl_enable_i`` is low; a request
  already in a request register stays there until its handshake.

  A faulted queue dispatches nothing: no slot of a queue whose ``QSTATUS.fault`` is set is picked,
  whatever raised the fault (descriptor-fetch error, unusable ``cmpl_addr``, a completion-record
  write error; an MSI write error does not fault the queue, *Completion*). The pick reads the fault
  flag as it is in the pick's cycle, so the first cycle in which the flag reads 1 is also the first
  in which no slot of the queue is picked; a slot picked before that (in the descriptor read stage
  or a request register, at most 3 cycles ahead of the engine) still goes to its engine. The queue's
  slots stay in the cache, undispatched, until software clears the fault (``QSTATUS``, write 1 to
  ``fault``: dispatch resumes in queue order) or aborts the queue (every undispatched slot completes
  with ABORTED). Completion is not held by the fault: records of slots already done are still
  written in queue order. Asserted by ``amp_qm_cache_chk`` (no dispatch pick of a slot whose queue's
  fault flag is set).

Nop fence
  Nops are marked done at arrival and never dispatched; their place in the queue's list makes
  them complete after every earlier descriptor of the queue. A nop is complete when its
  record is written: each queue counts its nops whose record has not yet been written (up at
  the nop's arrival, down at the ``done`` report of its record, with or without error). Each
  slot keeps its fence depth, that count for its queue at its allocation; the ``done`` of a
  nop's record, which comes in queue order, lowers the depth of every slot of its queue by
  one. A slot with a depth above 0 is not dispatched. So a job behind a nop starts only after
  every job before the nop has completed and the nop's record has been written (its write
  response). Observable at the top: the first source read of a job posted behind a nop comes
  after the write of the nop's completion record (after its B response, so after the AW to
  its ``cmpl_addr``), and after the records of all earlier jobs of the queue.

  A nop whose record write fails (SLVERR or DECERR on its B response) does not release the
  jobs behind it. Its ``done`` report faults the queue as any record write error does
  (``QSTATUS.fault``, ``IRQ_STATUS.DESC_FAULT``, ``irq_fault_o``; no MSI; ``QDONE_COUNT``
  unchanged), and in the same cycle lowers the fence depths (so that the counts stay those of
  the nops still unwritten); the fault flag, set in that cycle, keeps every slot of the queue
  from dispatch (*Dispatch*). Observable at the top: after the failed B response of the nop's
  record no source read of a job posted behind the nop on that queue is issued while
  ``QSTATUS.fault`` reads 1. Clearing the fault (write 1) is the release: the jobs behind then
  run in order. An abort instead completes them with ABORTED. Jobs of other queues are not
  affected.

Done
  ``done_*`` of both paths are taken one per cycle (the two alternate when both are valid) and
  written into the slot's result RAM and done bit.

Completion
  A slot may complete when it is valid, done and the head of its queue's list. A round-robin
  arbiter (``amp_arb_rr``, 16 inputs) picks one; its slot is freed and its list advances in the
  same cycle, so one slow job holds back only its own queue. The record (``amp_cmpl_t``) is
  written as one command (``cmd_cap`` 32) and one 256-bit or two 128-bit data beats;
  ``end_stamp`` is the cycle the command handshake completes. When the descriptor's irq flag
  and ``MSI_CTRL.enable`` are set, after the record's ``done`` returns without error a second
  command writes the 4 bytes of ``MSI_DATA`` to ``MSI_ADDR``. A record whose ``done`` reports an
  error sets the queue's fault (no MSI); ``QDONE_COUNT`` counts records written without error.
  An MSI whose write fails (SLVERR or DECERR on its B response) neither faults nor stops the
  queue: its job's record is already in memory with its status and counted in
  ``QDONE_COUNT``, so the queue goes on with its next job and its next MSI. Only the
  notification is lost, and it is reported on the wired interrupt: ``irq_job_err_o`` pulses in
  the cycle of the MSI's ``done`` handshake with ``irq_queue_o`` naming the queue
  (``IRQ_STATUS.JOB_ERR``, ``IRQ_ERR_QUEUE``). Software that takes that interrupt polls the
  queue's records (flags byte, bit 7) instead of waiting for the MSI. The failed MSI is not
  written again.
  ``irq_job_err_o`` for a record with status error pulses in the cycle of that record's
  ``done`` handshake, when ``done_err`` is OKAY: software that takes the interrupt finds the
  record in memory. A record whose own write fails raises the fault (``irq_fault_o``) instead.
  Observable at the top: ``irq_o`` (with ``IRQ_MASK.JOB_ERR`` 0) rises no earlier than the
  B response of the record's write; with the B channel held, ``IRQ_STATUS.JOB_ERR`` stays 0.

Enable, drain and abort
  Clearing a queue's enable stops its fetching; fetched descriptors run to completion. Clearing
  ``CTRL.ENABLE`` (``ctrl_enable_i``) stops fetching for every queue and stops dispatch; jobs at
  the engines run to completion, and descriptors already fetched (nops, failed checks and
  aborted descriptors included) complete as usual, except that jobs not yet dispatched wait.
  Drain drops further doorbells: a ``QTAIL`` write that would move the tail while the queue
  drains (or aborts) changes nothing and sets ``QSTATUS.DB_DROP`` (sticky, write 1 to clear; no
  interrupt), so software learns that those descriptors were not taken. The queue completes
  what was posted and then reads drained. Abort (one queue at a
  time per cycle, any number pending): the head is set to the tail and the doorbell records are
  dropped; every undispatched slot of the queue is marked done with ABORTED, as is every
  descriptor of the queue that still arrives from an outstanding fetch; both paths receive
  ``abort_valid`` with the queue at once (an engine may hold ``req_ready`` low until its running
  jobs end, so the pulse does not wait for a held request), and once more after the handshake of
  a job of the queue that sat in the descriptor read stage or a request register at the first
  pulse, so that the engine also ends the job it took late;
  jobs at an engine complete when the engine reports them (as ABORTED). When the queue has no
  fetch, slot or completion write left, busy clears and ``QSTATUS.aborted`` is set.

Fairness
--------

The descriptor cache and the engines are shared by all queues; three mechanisms keep one queue
or one class from holding them.

Per-queue cap
  A queue holds at most ``QueueSlotCap`` = 8 of the 16 slots (reserved for its fetch or in the
  cache until its record is popped). A long job, or a queue whose jobs wait behind it, holds
  at most half of the cache; the other queues keep at least 8 slots. ``QSTATUS.SLOTS`` reads a
  queue's count.

Reserved slots
  ``HiReservedSlots`` = 4 slots are taken only by class-1 fetches: a class-0 fetch takes a
  grant only while more than 4 slots are unreserved, and never more than the unreserved slots
  above 4. A flood of class-0 jobs therefore leaves 4 slots for class 1, and dispatch takes
  class 1 first, so a class-1 job waits for at most the engine it needs to finish its current
  job (jobs are not preempted), never for the class-0 backlog.

Weights (deficit round robin, counted in descriptors)
  The fetch gives cache slots to the short queues of a class first (*Scheduler*), so each
  backlogged queue keeps about a round's worth (``w_q``) of waiting descriptors. Each queue q
  has a count of dispatches left in the current round of its class. A pick of a
  slot of q charges one (one descriptor) to q. When no offered slot of a class belongs to a
  queue with dispatches left, the pick starts a new round: every queue of the class gets its
  weight ``w_q`` (``QCTRL.WEIGHT``, 0 counting as 1) and then the pick is charged. Queues with
  nothing to dispatch do not hold a round open.

Bound. Take queues of one class whose jobs go to one path and which stay backlogged at that path (at
each pick each has an undispatched, unfenced descriptor in the cache). Every round then gives each
of them exactly ``w_q`` dispatches, so over any stretch of ``D`` dispatches of the class, queue q
has ``D_q`` with ``|D_q - D * w_q / W| <= 2 * w_q`` (``W`` the sum of their weights; at most 30),
that is ``w_q / W`` of the class's dispatches to within two rounds' share. A queue stays backlogged
only if its cap leaves it a waiting descriptor (with 8 slots a queue can keep up to 7 jobs at the
engines or completing and one waiting) and the class's slots hold a round's worth for every queue:
the sum of the weights, plus the jobs at the engines and completing, within the class's slots (12
for class 0, 16 for class 1). A queue whose jobs also go to the other path may see its round
restarted by picks of that path, which only adds to its dispatches. A weight or class written while
a round runs applies from the next round; a class change applies to descriptors fetched after it.

Observable: with weights 1, 2 and 4 on three backlogged queues of one class and equal jobs,
their completion counts over a window stand as 1 : 2 : 4 within the bound above (the engines
start jobs in dispatch order); a class-1 job posted under a class-0 flood completes within one
class-0 job time plus its own; ``QSTATUS.SLOTS`` never exceeds 8, and class-0 queues together
never hold more than 12.

Pipeline at 2 ns
----------------

Fetch issue (one fetch in the issue stage at a time):

* F0: short-first selects and arbiters grant; the grant (queue number, short flag) is
  registered.
* G: the ring word (ring port, when granted) and the oldest doorbell record read at the
  registered queue; G holds the grant until the ring port takes the read.
* F1: the word's mask ``M`` decoded from the size; ``(T - H) & M``, ``2**size - H``,
  ``(record tail - H) & M`` (16-bit subtracts) and the fetch address ``base + 64 * H`` (42-bit
  add) registered.
* F2: each count saturated to 16, the least of them, the room under the cap (or under the
  short queue's ``2 * w_q``, chosen in G) and the free credits; enable, fault and abort
  checked again.
* F3: request register (``req_valid``); on the handshake the fetch is pushed into the fetch
  FIFO and the head advance is handed to the ring port (written one or more cycles later; F0
  takes no grant until it is).

Ring word: O0 grants one op and reads the RAM; O1 forwards the previous cycle's write, runs
the op's change (for a doorbell: mask decode, two 15-bit subtracts and a compare, then the tail
select) and writes the word back. The doorbell's overflow report is registered. The non-empty
flag of the queue is written from the word, with an accepted doorbell setting it without the
compare chain.

Arrival: A0 collects the beats of a descriptor (2 at 256 bits, 4 at 128 bits); A1 runs the
checks on the registered descriptor and registers one flag per code; A2 picks the first code,
allocates the lowest free slot, writes the RAMs and links the slot into its queue's list. The
end of a fetch (last beat) is handled in A2 behind its last descriptor.

Dispatch: D0 picks a slot (age matrix, 16x16, over the slots eligible in the round) and reads
the descriptor RAM; D1 loads the request register, and the cache charges the pick to its queue
(refill of the class's counts when the pick starts a round, one 64-way select of the queue's
count). No pick in D1. Done: one register stage into the result RAM and done bit.

Completion: C0 picks and frees a slot and reads its RAMs; C1 forms the record; the output stage
sends command and data. MSI: M0 reads the MSI word, M1 forms the command and has priority over
records at the output stage. MSI word (``amp_qm_msi``): the QDONE_COUNT increment of a record
done reads the word in O0 and writes it back with the count plus one in O1; M0 and the register
access use the same port (the write DMA's ``done_ready`` is low in an M0 cycle, so an increment
and M0 never meet; a register access takes a cycle with neither).

No stage holds more than a 42-bit add, a 64-input arbiter with its muxes, or a RAM read and a
small mux.

Latency
-------

Counted in core cycles at the queue manager's ports, with no back-pressure:

* doorbell register write to fetch ``req_valid``: 7 cycles from the access's S0 (S0, S1 with
  the ring port granted, S2 writing the tail and the non-empty flag, then F0, G, F1, F2 and
  ``req_valid`` from F3), more while the ring port serves higher-priority ops;
* last beat of a descriptor to the cache: 3 cycles; to a path's ``req_valid``: 5 cycles (the
  path's engine ready);
* a path's ``req_ready`` rising with its request register empty (a lane freed) to
  ``req_valid`` of the next job: 3 cycles (registered ready, D0, D1);
* a nop record's ``done`` to the fence release of the jobs behind it: 1 cycle (they are
  dispatchable in the next cycle);
* ``done_valid`` to the completion ``cmd_valid``: 5 cycles (done register, C0, C1, output);
* record ``done`` to ``irq_job_err_o``: 0 cycles (same cycle); the write DMA's ``done`` follows
  the record's B response by 3 cycles, and ``IRQ_STATUS`` and ``irq_o`` are registered once more
  in the register block;
* record ``done`` to the MSI ``cmd_valid``: 3 cycles.

Throughput
----------

One fetch issue every 5 cycles, each of up to 16 descriptors (8 for one queue); descriptor
arrival at the read DMA's rate (one beat per cycle); one dispatch every 2 cycles over both
paths; one engine result per
cycle; one completion every 3 cycles, limited further by the write DMA (4 commands
outstanding). Jobs run for hundreds of cycles or more, so none of these limits the engines.

Handshakes
----------

All valid/ready pairs are AXI-style: a valid once raised stays until its handshake and its
payload does not change meanwhile; no ready depends combinationally on the valid of the same
channel, except ``done_ready`` of the two paths, which alternate when both are valid, and the
engines' ``req_ready``, which is high only with ``req_valid`` (an engine decodes ``req_desc``
only while it is presented). The request register is loaded on the registered
``req_class_ready``, never on ``req_ready``, so the pair cannot lock. The
register bus takes one access at a time; the response follows the request by 3 cycles, more
while the RAM port the access needs is in use by the datapath (datapath users have priority;
each takes one cycle and none repeats every cycle, *Ring-word port*): the ring word's port for
the ring registers, ``QTAIL`` and ``QCTRL`` writes, the MSI word's port for ``MSI_ADDR_LO/HI``,
``MSI_DATA`` and ``QDONE_COUNT``.

Hazards
-------

* List append and completion of the same queue in one cycle: when the completing slot is the
  queue's only slot, the appended slot becomes the list head directly.
* Head writes: fetch advance, fetch rewind (error) and abort are ops of the ring port, one a
  cycle; a head op of an aborting queue is ignored, so an abort wins whatever the order (a
  queue has one fetch at a time, so advance and rewind of one queue never both wait).
* Ring word read during its write: every ring op writes in the cycle after its read, so the
  word read in O0 can miss only the write of that cycle, which O1 forwards. The checker keeps
  a copy of every word and compares the word each op sees.
* Fetch read against a doorbell: the fetch read is not granted in the cycle after a register
  op, so the tail in its word and the record FIFO state read with it agree (a doorbell's tail
  and its record are written in the same cycle).
* Doorbell records are popped when a fetch ends without error, not at issue, so a rewind finds
  its record; the fetch reading the oldest record never races a doorbell that extends a
  record, because a record is extended only when the FIFO is full (the newest record is then
  not the oldest).
* RAM read during write is undefined: the MSI word's read-modify-write (count increments,
  register writes of the MSI fields) forwards the word written in the previous cycle.
* A slot freed in C0 may be re-allocated in the next cycle: C0 has read its RAMs, and the RAM
  output holds until the next read.
* An abort never cancels a raised ``req_valid`` (fetch or job): a fetch in F3 completes and its
  descriptors complete as ABORTED; a job in a request register is at the engine, so the abort
  pulse waits for its handshake.

Checks
------

``amp_job_if_chk`` (``dv/assertions``), bound to ``amp_qm`` by ``amp_qm_bind.sv`` once on
``cmp_job`` and once on ``inf_job``, checks the job interface (``rtl/if/amp_job_if.sv``) and
the handshake rules above in every top-level build with assertions: ``req`` and ``done``
valid held until ready with a stable payload; ``req_ready`` only with ``req_valid``; a job
taken only while ``req_class_ready`` shows its class (``amp_pkg::cmp_job_class`` for compress
jobs, ``JobWhole`` otherwise); no job taken with the slot of a job still at that engine; a
done only for a slot at the engine, with the queue it was dispatched with (so one done a job);
queue numbers below ``NumQueues``. Cover properties: a job presented and not taken
(``ReqWait_C``), a job reported ABORTED (``DoneAborted_C``). It does not assert that every
dispatched job is reported (a missing done stalls its queue's completions, which every test
waits for), nor which jobs an abort must end. ``amp_wr_if_chk`` checks ``cmpl_wr``
(``doc/units/write_dma.rst``, "Checks"). Planted faults, each on a
copy of the tree and run in ``test_top_inflate[cfg1-copies-static]`` with the checkers bound,
fired: the inflate path's done queue with bit 0 flipped, and its done slot with bit 0 flipped
(``DoneQueue_A`` both); the path taking a job while its ``req_class_ready`` is low
(``ReqClassReady_A``); with the path's ``req_ready`` held low in a job's first presented
cycle, the request's ``job_id`` changed while it waits (``ReqStable_A``) and ``req_valid``
withdrawn while it waits (``ReqValidHeld_A``); that stall alone, which let a lane take the job
without the handshake, gave a done for a job not taken at the interface (``DoneQueue_A``). The
same payload and valid faults on the compression path's request register, and a whole job
taking the lane kept for a segment, were not exercised by ``test_top_seg_whole_free[cfg1]``
(it passed with them). The top-level tests run with the checker bound (the write DMA's page,
"Checks") passed.

RAMs
----

All through ``amp_ram_2p`` (one read, one write port; one-cycle read):

================== ============================ =========== ============ ==========================
RAM                Contents                     Words       Width (bits) Server configuration
================== ============================ =========== ============ ==========================
ring word          ring base bits 47..6,        NumQueues   76           4 ``fakeregfile_32x46``
                   RING_SIZE, head, tail
MSI word           MSI address 47..2, MSI data, NumQueues   110          2 ``fakeregfile_64x64``
                   QDONE_COUNT
doorbell record    record tail index, cycle     NumQueues*4 47           2 ``fakeregfile_128x64``
                   stamp
descriptor         descriptor                   16          512          12 ``fakeregfile_32x46``
completion info    cmpl_addr 47..5, job_id,     16          108          flops (1,728 bits)
                   irq flag, start stamp
result             ``amp_job_result_t``         16          136          flops (2,176 bits)
================== ============================ =========== ============ ==========================

The macro column is the choice of ``amp_ram_2p`` (least macro area) with ``AMP_ASAP7_MACROS``;
arrays of 4,096 bits or less are flops. In the bring-up configuration (4 queues) every
per-queue RAM is below the threshold and is flops; only the descriptor RAM is a macro.

Per-queue state
---------------

The per-queue fields that are read for one queue at a time (by a register access, a doorbell,
a fetch issue or a completion) are in the RAM words above. What stays in flops is what some
stage must see for all queues in the same cycle, or what several events of different queues
change in one cycle:

=========================== ====== ===============================================================
Flops per queue             Bits   Why not in RAM
=========================== ====== ===============================================================
enable, class, fault,       5      the scheduler forms the ready vector of all queues every cycle
abort running, non-empty           (``amp_qm_sched``); non-empty is written with each ring word
fetch in progress           1      scheduler, every cycle; set at a grant and cleared at the end of
                                   a fetch of another queue in the same cycle
slots held, waiting, short  11     cap (``q_full``) and short flags for the scheduler every cycle;
(5, 5 and 1)                       changed by an issue, a fetch end, a dispatch and a free of up to
                                   four queues in one cycle
weight                      4      a new round loads every queue's count from its weight at once
round count                 4      the dispatch pick sees every queue's count every cycle
pending nops                5      every slot's fence depth follows its queue's count
list tail slot, list flags  5      a list append and a completion of different queues in one cycle
drain, MSI enable           2      read at S2 and at a record pop; 64 bits, below any macro
sticky status (aborted,     4      set by events of different queues in one cycle
doorbell overflow and
drop), abort pulse pending
record FIFO pointers and    7      the fetch grant indexes the record RAM with the read pointer in
count                              the cycle of the grant; pushes and pops of different queues in
                                   one cycle
=========================== ====== ===============================================================

About 55 flops per queue, 3,500 with 64 queues. Elaborated in Yosys (``read_slang``, ``proc``,
``memory_collect``; flop bits plus the bits of the memories of 4,096 bits or less, which the
flow turns into flops), ``amp_qm_flat`` in the server configuration holds 25,031 flop bits
before this change and 14,344 after (the ring base, size, head and tail, the doorbell record
tails and QDONE_COUNT left the flops; 2,688 + 1,920 + 256 + 3,840 + 2,048 bits). This is an
elaboration count, not synthesis: the synthesized figures are below.

Synthesis
---------

``make synth SYNTH_TOP=amp_qm_flat CONFIG=0 MACROS="<the RAM macros>"`` (the list of
``doc/units/checksum.rst``), pre-placement, slow corner, 2 ns clock with 20% of the period as
input and output delay (``syn/unit.sdc``):

================================= ============ ========== ======================================
Release                           Cells        Flops      Macros; worst setup slack
================================= ============ ========== ======================================
before the fairness rework        136,475      23,179     2 ``fakeregfile_128x64``, 16
                                                          ``fakeregfile_32x46``; +576.3 ps
with caps, reserve, rounds, fence 148,039      23,930     the same macros; +465.8 ps
================================= ============ ========== ======================================

The worst path (caps, reserve, rounds, fence) runs from a slot's fence depth through the
dispatch pick (class, round and age-matrix select), the picked slot's index and its queue
select into the register that charges the pick to the queue's round.

The per-queue RAM words (ring word, MSI word, one doorbell-record RAM) have not been
synthesized in the server configuration yet. Their effect there, counted at elaboration
(Yosys ``read_slang``, ``proc``, ``memory_collect`` on ``amp_qm_flat``: flop bits plus the bits
of memories of 4,096 bits or less, which the flow makes flops), is 25,031 flop bits before and
14,344 after, with the macro bits from 21,376 to 32,128 (16 ``fakeregfile_32x46``, 2
``fakeregfile_64x64`` and 2 ``fakeregfile_128x64`` by the wrapper's choice). In the bring-up
configuration (4 queues) every per-queue array stays below the macro threshold, so the change
is neutral there: 12,300 flop bits before and 12,297 after at elaboration, and

================================= ============ ========== ======================================
Bring-up (``CONFIG=1``)           Cells        Flops      Macros; worst setup slack
================================= ============ ========== ======================================
with the per-queue RAM words      56,694       12,181     12 ``fakeregfile_32x46`` (descriptor
                                                          RAM); +270.1 ps
================================= ============ ========== ======================================

from ``make synth SYNTH_TOP=amp_qm_flat CONFIG=1`` (the bring-up configuration was not
synthesized alone before the change, so it has no row before it). Its worst path runs in the
cache, from a slot's fence depth to a slot's local result code; the ring-word and MSI-word
pipelines are not among the worst paths there (4 queues).
