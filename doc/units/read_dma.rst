Read DMA
========

``rtl/rdma/amp_rdma.sv`` serves the byte-range reads of every read requester (descriptor fetch,
one feeder per compression lane, one inflate lane each, one encoder re-read per compression
lane, the segment scheduler's output mover) over the AXI4 read channels. It cuts each
range into INCR bursts, keeps up to ``MO`` bursts in flight under IDs from a free list, puts the
returning beats into a reorder buffer keyed by ID, and returns each requester's ranges in
request order as byte streams that start at bit 0 (``amp_rd_if``).

The read DMA itself reads physical byte ranges only. Source gather (``flags.gather``) is done
in front of it: each source requester of the compression and inflate paths reaches its
``rd[r]`` port through a gather translator (``doc/units/gather.rst``) that reads the gather
list through the same port and cuts the requester's logical ranges into one range per element
piece; for a job without the flag the translator passes the port through unchanged.

Notation: ``D`` data bits (256 server, 128 bring-up), ``DB = D / 8`` bytes a beat (32, 16),
``N`` requesters (``num_rd_requesters``: 12, 7), ``MO`` bursts in flight
(``max_rd_outstanding``: 64, 8), ``BB = 8`` beats a burst at most (``AxiMaxBurstBeats``).

Interfaces
----------

=================== ====================================================================
Port                Meaning
=================== ====================================================================
``clk_i``           core clock, 500 MHz
``rst_ni``          synchronous reset, active low
``rd[N]``           ``amp_rd_if.dma`` array, ``DataW = D``; index 0 queue manager, then the
                    compression feeders, then the inflate lanes, then the encoders' source
                    re-read (blocks stored under ``huff = auto``), one a compression lane,
                    then the segment scheduler's output mover (``ReqMoveRd``, the last)
``axi``             ``amp_axi_rd_if.manager``: AR and R channels, 6-bit IDs, 48-bit address
=================== ====================================================================

Parameters: ``Config`` (``amp_cfg_pkg``), ``NumReq`` (must equal
``num_rd_requesters(Config)``; checked at elaboration).

AR fields: ``arsize = log2(DB)``, ``arburst = INCR``, ``arcache = 0011`` (normal, non-cacheable,
bufferable), ``arprot = 000``. ``arvalid`` is the AR slice's valid ANDed with the unit's reset
(asynchronous assertion), so no AR is taken from the moment reset is asserted. ``rready`` is always
high: every beat in flight has its place in the reorder buffer from the moment its burst is issued.

Modules
-------

================== =====================================================================
Module             Function
================== =====================================================================
``amp_rdma``       top: requester slices, abort registers, AR arbiter and register slice,
                   reorder-buffer read arbiter, read-grant register, shared byte rotation, idle
``amp_rdma_split`` per requester: request FIFO, length stage, burst splitter, range FIFO
``amp_rdma_list``  shared: the issue order of every requester's bursts, one linked list a
                   requester through the IDs (per-ID record and next ID)
``amp_rdma_rob``   R input register, reorder-buffer RAM, per-ID state, ID free list,
                   ID release, per-requester ID counts, the ID cap and the guaranteed IDs
``amp_rdma_order`` per requester: reorder-buffer read requests in order from the head of its
                   list, error and abort drop
``amp_rdma_align`` per requester: replay ring of the beats granted and not yet taken, merge
                   of rotated beats, response register
``amp_rdma_flat``  ``amp_rdma`` with flat ports (requester signals as vectors indexed by
                   requester, AXI channels ``m_axi_*``), for unit synthesis and timing and
                   for integrations without SystemVerilog interfaces; wires only
================== =====================================================================

Bursts
------

A range ``(addr, len)`` covers beat addresses ``addr / DB .. (addr + len - 1) / DB``. Bursts are
cut at every ``BB``-beat aligned block (``BB * DB`` bytes: 256 B server, 128 B bring-up); 4 KiB
is a multiple of that block, so no burst crosses a 4 KiB boundary. A burst is the part of the
range inside one block: the first and last bursts of a range may be shorter than ``BB`` beats.
``araddr`` is aligned to ``DB``; the unaligned start and end are handled by the realigner.

Request path and issue, per requester (``amp_rdma_split``):

======= ==================================================================================
Stage   Work (2 ns each)
======= ==================================================================================
Q       request FIFO (``amp_fifo_sync``, 1 entry) takes ``req_addr, req_len``;
        ``req_ready`` is the FIFO empty and no abort state, from registers only, so a
        requester posts at most one range every other cycle (the length register and the
        splitter hold two more)
L       length register: ``len - 1`` (32-bit decrement), offset ``addr mod DB``, tail bytes
        ``((len - 1) mod DB) + 1``, spill flag (carry of ``offset + (len - 1) mod DB``)
S       splitter load: last beat address ``(addr + len - 1) / DB`` (48-bit add, upper 16 bits
        as a carry-select increment); the range record (offset, tail, spill, sequence number)
        enters the range FIFO (8 entries). Each following cycle the splitter offers one burst:
        beat address ``cur``, length ``last - cur`` inside the block or ``BB - 1 - cur mod BB``,
        and whether it is the last burst of the range (block index equality, 40 bits); a
        granted burst advances ``cur`` to the next block (40-bit increment). The next range
        loads in the cycle the last burst is granted, so bursts of consecutive ranges issue
        back to back
A       AR arbitration (``amp_arb_rr``, shared): one grant a cycle among the requesters whose
        splitter offers a burst and that may take an ID under the ID rule; the lowest free ID
        is taken; the AR (the granted burst selected by the one-hot grant) enters an
        ``amp_reg_slice``; the burst (beats, sequence number, last of range) is written at
        its ID in ``amp_rdma_list`` and the ID linked behind the requester's last burst. The
        splitter's next state is computed for both outcomes from registers and the grant
        selects it
======= ==================================================================================

From ``req_valid`` to ``arvalid``: 4 cycles (Q, L, S, A). One AR a cycle is sustained, from one
requester (ranges of two bursts or more) or several.

IDs, the ID cap and the guaranteed IDs
--------------------------------------

IDs ``0 .. MO - 1`` are kept as a busy vector; the free list is its complement and the lowest
free ID is taken at each grant (a parallel-prefix priority pick over ``MO`` bits). An ID is busy
from its AR grant until both its RLAST has been received and the requester's order logic has
finished with the burst (its last beat taken by the realigner, or the burst dropped); then it
is released, one ID a
cycle (lowest first), which is not slower than one grant a cycle.

The reorder buffer is addressed by ID, ``BB`` beats an ID whatever the burst's length, so a
requester's share of the buffer is the IDs it holds. Two limits apply per requester, and no ID
is held back for a requester that has no burst waiting:

* Cap: a requester holds at most ``IdCap = MO / 2`` IDs (32 server, 4 bring-up); its issue
  order is a list through the IDs it holds (``amp_rdma_list``), so it never runs out of room
  before the cap. The cap is the per-requester credit: a requester that stops draining
  (``rsp_ready`` low) keeps at most ``IdCap`` IDs, and the other ``MO - IdCap`` keep being
  released and taken by the other requesters, so one stalled requester cannot block another's
  returns.
* Guaranteed minimum: ``IdMin = MO / (2 N)`` IDs, bounded to 1 .. 4 (2 server with 12
  requesters; 1 bring-up with 7), checked at elaboration (``N * IdMin <= MO``). A requester is
  *short* when its splitter offers a burst (``wait_i`` of ``amp_rdma_rob``) and it holds fewer
  than ``IdMin`` IDs. While any requester is short, only short requesters may take an ID; while
  none is, every requester below ``IdCap`` may take any free ID. A short requester may take
  any free ID.

So the free IDs go to the requesters with a burst waiting, up to ``MO`` in flight: ``k``
requesters with bursts to issue together reach ``min(MO, k * IdCap)`` IDs, so any two reach
``MO`` (64, 8), and one requester alone reaches ``IdCap``. The guarantee to a requester that
starts to wait is a priority, not a reserve: from the cycle it is short, every ID taken, free
or released later, goes to a short requester, and the AR arbiter's round robin, in which a
short requester is a candidate whenever an ID is free and the AR slice is ready, grants it
within ``N - 1`` grants to other requesters. Its wait is therefore bounded by ``N`` ID
releases (fewer when IDs are free when it starts), one for each grant up to its own. With at
most one requester stalled, at least ``MO - IdCap`` IDs (32, 4) are free or held by requesters
that drain, and each is released within one round trip of its burst (the memory's read
latency, about 10 cycles in the unit, and the time its requester takes to drain the burst's
beats), so those releases come within a bounded time. Two or more requesters that stop
draining may hold every ID between them (``IdCap`` each); the others then wait until one of
them drains again. The rule depends only on ``MO`` and ``N`` (``NumReq``), so it follows a
change of the requester count.

The decision is made from registers: per requester a flag of fewer than ``IdMin`` IDs held and a
flag of fewer than ``IdCap``, and a flag of an ID free, are registered from the counts' next values
(selected by the grant and the release of the cycle); ``alloc_ok`` is these flags ANDed with the
splitters' offers and an OR over the requesters (is any short): an AND-OR ahead of the AR arbiter,
with no adder or comparator. Asserted by ``amp_rdma_rob_chk``: no requester above ``IdCap``; the
flags equal the counts' comparisons; no take at or above ``IdMin`` while a requester is short; a
short requester has ``alloc_ok`` whenever an ID is free; held and free IDs add up to ``MO``.

The ID cap is the share of the reorder buffer; there are no per-requester beat credits.
Observable: ``arid`` values in flight per requester (each requester's bursts can be told by
address) never exceed ``IdCap``; with one requester back-pressured (``rsp_ready`` low) the
others still complete their ranges; a requester alone reaches ``IdCap`` IDs, and requesters
that together have ``MO`` bursts to issue reach ``MO`` reads in flight.

Throughput check, server, one active requester, memory returning a beat every cycle after 200
cycles: a burst holds its ID for about 200 + 10 cycles (AR slice, R register, reorder buffer
write and read, the realigner taking its last beat), so one beat a cycle needs about 210 beats,
27 full bursts in flight; the requester may hold 32 IDs, so the cap is enough. The bring-up
configuration, with 8 IDs, is not sized for throughput: there the two cycles an ID is now held
after its last read (until the realigner takes the beat) cost about 1%. ``test_rdma_rate`` on
this RTL: server 31.26 B/cycle for one requester alone and 28.28 for four requesters together
(all 64 IDs in flight among them); bring-up 2.38 (one requester at its cap of 4 IDs) and 4.12
(four requesters sharing the 8 IDs).

Reorder buffer (``amp_rdma_rob``)
---------------------------------

The buffer is one ``amp_ram_2p`` of ``MO * BB`` words of ``D`` bits (512 x 256 server, 64 x 128
bring-up), addressed ``{ID, beat}``. Per-ID state is in flops: beats received (4 bits), RLAST
seen, order logic done, owner requester, and the first error of the burst (RRESP and its beat
index, 5 bits); the error state replaces a RRESP column in the RAM.

======= ==================================================================================
Stage   Work
======= ==================================================================================
R0      R input register (``rid``, ``rdata``, ``rresp``, ``rlast``); ``rready`` = 1
R1      RAM write at ``{rid, received[rid]}``; received count, RLAST seen and error state
        update (the first non-OKAY beat of a burst is recorded)
======= ==================================================================================

Read side, shared by all requesters:

======= ==================================================================================
Stage   Work
======= ==================================================================================
D0      each requester's order logic (``amp_rdma_order``) offers its next beat when the
        head burst's beat has been received (``received[id] > beat``), its replay ring has a
        free slot and no slot to replay, and it is not dropping; a requester with slots to
        replay offers those instead (below). ``amp_arb_rr`` picks one requester; the grant,
        the beat's RAM address ``{id, beat}``, its ring slot and its record (first and last
        of the range, error, offset, tail, spill, last of the burst), selected by the one-hot
        grant, are registered
D1      RAM read at the registered address (one register drives the address pins of all the
        reorder-buffer macros); the record moves on with the read
D2      RAM data out, rotated right by the beat's offset (a 5-level byte rotation network,
        one for all requesters), lands at the granted requester's realigner
        (``amp_rdma_align``). The beat is taken when it is in the ring's head slot and the
        realigner can take it: it is merged with the held previous rotated beat (one level)
        and the response register loads ``rsp_data``, ``rsp_bytes``, ``rsp_last``,
        ``rsp_err``. Otherwise it is dropped (below)
======= ==================================================================================

Issue order (``amp_rdma_list``): per ID the burst's record (beats - 1, range sequence number,
last burst of the range: 8 bits) and the next ID of the same requester (6 bits); per requester a
valid flag and the first and last ID. The AR grant writes the record at the new ID and links it
behind the requester's last ID (one push a cycle, so one write of the next pointers; the link is
registered and written in the next cycle, off the grant's path, and a pop in that cycle takes the
new ID from the link register); the order logic reads its head's ID and record (a 64:1 select)
and pops it at the grant of its last beat or when it drops it. A burst is in the list only while
its ID is held, so the lists never hold more than ``MO`` entries together and no requester more
than ``IdCap``.

Replay ring: the beats stay in the reorder buffer until the realigner takes them (the ID is
released only after the burst's last beat is taken), so a requester keeps no landing buffer.
Every new beat granted gets a slot of a 4-entry ring of beat records (26 bits), written at the
grant. A beat landing in the head slot that the realigner takes frees the slot; at the last
beat of a burst it releases the ID. A head beat the realigner cannot take (``rsp_ready`` low,
or a tail beat still due) is dropped and the ring's replay pointer goes back to the head: the
requester then offers its slots again, in order, before any new beat, the head only once its
response register is empty (so the replayed head is always taken). Beats landing in other
slots than the head (those granted behind a dropped one) are dropped as well and replayed in
their turn. A slot is free 3 cycles after its grant (grant D0, taken in D2, pointer visible in
the next cycle), so 4 slots let one requester take the RAM read port every cycle while its
``rsp_ready`` stays high; a requester that stops draining stops after 4 beats and never holds
the read port (it offers nothing while its response register is full), so the others' returns
continue. After a stall the requester's first beat follows 3 cycles after its response
register empties. The grant of the last beat of an unaligned range without spill is followed
by one cycle without an offer, the cycle of the tail beat (Realigner, below).

The requester's ID release port is shared by its realigner (a burst's last beat taken, or a
slot freed by an abort) and its order logic (a burst dropped unread); the drop waits for a
cycle in which the realigner may not release (a registered condition).

A beat written in R1 is visible to D0 in the next cycle (the received count is a register) and
read in D1 a cycle later, so the RAM is never read at the address written in the same cycle.
An ID is released at the earliest in the cycle after its last beat was taken in D2 (or after
its slot was freed by an abort, at least a cycle after the slot's read in D1); the ID's next
burst can be granted only after that and its first beat written cycles later (AR slice, the
memory, R0), so every read that is used precedes the next write at its address. A dropped
beat's read is never used.

From ``rvalid`` of a beat to ``rsp_valid``: 5 cycles when the range is aligned (R0, R1, D0, D1,
D2), one beat more for the first beat of an unaligned range (the realigner needs its next beat).
A requester takes one beat a cycle while its ``rsp_ready`` stays high.

Realigner
---------

With offset ``o = addr mod DB``, input beat ``I_j`` rotated right by ``o`` bytes is ``R_j``; output
beat ``k`` is ``R_k`` in bytes ``0 .. DB - o - 1`` and ``R_{k+1}`` in bytes ``DB - o .. DB - 1``.
With ``o = 0`` the beats pass through. The rotation is done once, on the shared read path (D2),
before the beat lands; each requester keeps only the held rotated beat and the merge. Otherwise the
first beat of the range is only held, and every later beat emits one output. A range has ``n`` input
beats and ``m = ceil(len / DB)`` outputs; ``n = m + 1`` exactly when ``o + tail > DB`` (spill): the
last input then emits the last output. Without spill (and ``n > 1``) the last output comes from the
held beat alone in one more cycle, in which the realigner takes no input: one idle input cycle per
such range (the read grant leaves that cycle free, so no beat lands in it). ``rsp_bytes`` is ``DB``
on every beat but the last, and the tail on the last.

Errors and abort
----------------

An error beat (RRESP SLVERR or DECERR, the first such beat of its burst) is delivered in order
as one beat with ``rsp_err`` = RRESP, ``rsp_last`` = 1 and ``rsp_bytes`` = 0; the realigner's
held beat is discarded. The order logic then drops, without reading, every burst of the same
range (same sequence number) and tells the splitter, which stops issuing the range if it is
still issuing it; bursts of the range already issued are drained and their IDs released after
RLAST. Issue stops when the error beat reaches the head of the requester's order, not when it
arrives; the splitter registers the stop, so it may issue one more burst of the range, which
the order logic drops.

``abort`` (one cycle) is registered where it enters; from the next cycle the requester's abort
state lasts until it is idle: ``req_ready`` and ``rsp_valid`` are low, the request FIFO, length
register, splitter and range FIFO are emptied, every burst in its list is dropped (its ID is
released once its RLAST has arrived), the replay ring is freed one slot a cycle (releasing the
IDs of the bursts whose last beat it holds), beats landing are dropped, and the response
register is cleared. Nothing depends on the pulse in its own cycle: a request taken
(``req_valid && req_ready``) in the cycle of the pulse is dropped with the queued ones, and a
beat accepted (``rsp_valid && rsp_ready``) then counts as delivered before the abort; no beat
is offered after it. ``idle`` is a register: high when the requester has no queued request, no
range in the splitter, no burst in its list, no ID held, no slot in use, no beat being read
and no beat in the response register; it is low from the cycle after the pulse, and high out
of reset.

Hazards and ordering
--------------------

* R beats of one ID arrive in order (AXI); beats of different IDs may interleave. The beat
  index of a write is the ID's received count, so interleaving needs no other state.
* An ID is allocated only when free and released only when busy, so allocation, R writes and
  release never address the same ID in one cycle.
* A range's record is pushed before its first burst, so the order logic always finds the
  record of the burst at its head.
* The error drop compares 4-bit range sequence numbers; at most 8 ranges are open per
  requester, so two open ranges never share a number. A burst granted in the cycle the splitter
  is told to stop, or in the next (the stop is registered), carries the errored number and is
  dropped by the order logic.
* A slot's beat is in flight (granted, not landed) for 2 cycles. After a head beat is dropped
  at cycle ``t`` the head stays until its replay lands (``t + 3`` at the earliest), so every
  beat granted before the drop lands in another slot than the head and is dropped; a slot
  index comes back to the head only after 4 takes, later than any beat in flight of it. The
  abort state ends only when no beat of the requester is in flight, so a beat of an aborted
  range never lands in a new range's slot.

RAMs and ASAP7 mapping
----------------------

================= ===================== =================================================
Array             Size                  Mapping (``amp_ram_2p``, ``AMP_ASAP7_MACROS``)
================= ===================== =================================================
reorder buffer    512 x 256 (131072 b)  16 x ``fakeregfile_128x64`` (4 rows, 4 columns)
(bring-up)        64 x 128 (8192 b)     2 x ``fakeregfile_64x64`` (shape picked by area)
================= ===================== =================================================

All other storage is in flops, each array under 4,096 bits. Per requester (server figures):
request FIFO (1 x 80 bits), length stage (80), splitter (about 100), range FIFO (8 x 12),
replay ring (4 x 26 and three 3-bit pointers), held beat (``D`` + 6), response register
(``D`` + 9), order state (about 10), abort and idle (3). Per ID (64): reorder-buffer state
(about 16 bits) and the issue-order list's record and next ID (14 bits: 896 in all, in place
of 12 burst order FIFOs of 32 x 14 = 5,376). Shared: the R input register (``D`` + 10), the
read path's grant, address and record registers (about 60), the AR slice (2 x 57). Beats wait
for their requester in the reorder buffer (the replay ring holds only their records), in place
of a landing FIFO of 3 x (``D`` + 12) per requester.

Checks
------

The bound checker (``dv/assertions``) is to cover: ``amp_rd_if`` and AXI handshake stability;
one-hot grants; no AR with an ID already busy; no R beat for an ID that is not busy. Bound
now:
``amp_rdma_rob_chk`` (``dv/assertions/amp_rdma_bind.sv``): IDs held per requester within
``IdCap``, the rule's registered flags equal to the comparisons of the counts (an ID free,
fewer than ``IdMin``, fewer than ``IdCap``), no take at or above ``IdMin`` while a requester
is short, a short requester allowed an ID whenever one is free, allocation only when allowed,
held and free IDs adding up to ``MO`` (covers: a requester at ``IdCap``, every ID in use while
a requester with no burst waiting holds none, a requester above its minimum refused with IDs
free while one is short).

``amp_rdma_ring_chk`` (bound to each ``amp_rdma_align``): the slots in use never exceed the
ring, the replay pointer lies between the head and the tail, a read grant only meets an offer,
a new beat is offered only while allowed, nothing is offered in the abort state, every ID
release of the realigner is announced by the registered hold of the order logic's drops, and a
replayed head is granted only with the response register empty and is taken when it lands
(covers: ring full, a head replayed, a landing beat dropped). A fault planted in a copy of
``amp_rdma_align`` (the head replayed without waiting for an empty response register) was seen
to fire ``HeadReplayEmpty_A`` in ``test_rdma[1-rd_test_credit]``; no planted-fault harness is
committed for this checker or the list checker.

``amp_rdma_list_chk`` (bound to ``amp_rdma_list``): with a reference of the IDs in some list,
a push takes an ID in no list, every head shown is in a list, and a pop only meets a valid
head.

``amp_rdma_id_chk`` (bound to ``amp_rdma``) checks the ID rule from the AR issue: a
requester is *waiting* when its splitter offers a burst (``bst_valid``; its list always has
room). From the grants (``ar_gnt_valid``, ``ar_gnt_idx``,
``alloc_id``), the R channel and the order logic's pops it keeps a reference of the IDs in use,
as stated above (busy from the grant until RLAST has been received through the R input
register and the burst is finished, then released one a cycle, lowest first), and checks:

* every grant takes an ID that is not in use, so at most ``MO`` IDs are in use, each once;
* no requester holds more than ``IdCap`` IDs;
* no requester at or above ``IdMin`` is granted while a requester is short (waiting, fewer
  than ``IdMin`` IDs held): from the cycle a requester is short, the IDs go to the short
  requesters first;
* a short requester is granted within ``N - 1`` grants to other requesters, that is within
  ``N`` cycles in which the AR slice takes a burst. It counts grants, not cycles: with no ID
  free no requester is granted, so a short requester that finds every ID held waits for
  releases, at most ``N`` of them (the bound in time stated above).

Covers: the most IDs one requester can hold (``IdCap``), every ID in use, the wait of
``N - 1`` grants reached, a requester at its minimum refused by the rule while IDs are free,
an ID reused after its release.

Proof (``make formal``, ``dv/formal/amp_rdma_ids.sby``): the harness ``amp_rdma_ids_fv``
instances ``amp_rdma_rob`` on its ports (``rvalid_i``, ``rid_i``, ``rdata_i``, ``rresp_i``,
``rlast_i``, ``alloc_i``, ``alloc_req_i``, ``wait_i``, ``alloc_id_o``, ``alloc_ok_o``, ``pop_i``,
``pop_id_i``; the RAM read port tied off) and the AR arbiter as ``amp_rdma`` wires it (a
requester is arbitrated when its splitter offers a burst, its ``alloc_ok_o`` is high and the AR
slice is ready; ``alloc_i`` is the grant; ``wait_i`` is the offer alone), with the R channel, the
pops, the offers and the slice's ready free, and instances ``amp_rdma_id_chk`` and
``amp_arb_rr_chk`` on them. Lemmas tie the allocator's registers (busy, RLAST-seen and finished
flags, owners, held and free counts) and the arbiter's mask to the checkers' references, with
proof-only counts per group of 8 IDs, so that k-induction closes; they are proved with the
properties. Further lemmas state the ID rule: the registered flags equal the comparisons of the
counts (an ID free, fewer than ``IdMin``, fewer than ``IdCap``); no take at or above ``IdMin``
while a requester is short; every grant has ``alloc_ok_o``; a short requester has
``alloc_ok_o`` whenever an ID is free; held and free IDs add up to ``MO``. The properties
proved are thus: never more than ``MO`` IDs in use and an ID never allocated twice
(``AllocFree_A``, ``IdsAddUp_L``), the cap (``IdCap_A``), and the waiting requester's
guarantee as two one-expression properties, no grant at or above ``IdMin`` while a requester
is short (``ShortFirst_A``) and a short requester granted within ``N - 1`` grants to others
(``MinGranted_A``, with a lemma that its count of grants to others plus the arbiter pointer's
distance to it stays within ``N - 1``). ``make formal`` runs the bring-up configuration (7
requesters, 8 IDs): the proof (``prove_cfg1``) and the cover task (``cover_cfg1``), which reaches
every cover of both checkers and three of the harness: every ID in use while a requester with
no burst waiting holds none, a short requester with no ID free, and a grant to a short
requester while a requester at or above ``IdMin`` waits with IDs free. The ``.sby`` script ends
with Yosys's ``check -assert``, so an input of the allocator left unconnected in the harness
fails the task. In the last run of ``make formal`` restricted to this file (``make formal
FORMAL_SBY=$PWD/dv/formal/amp_rdma_ids.sby``; load average about 17 on 8 cores)
``prove_cfg1`` took 264 s and ``cover_cfg1`` 187 s, against the time-out of 300 s each (137 s
and 142 s in a run beside fewer jobs), so on a loaded machine the proof is near its time-out.
Two faults planted in copies of the sources were each seen to fail ``prove_cfg1`` in its
induction step and, in a bounded run of 8 steps, with a trace: ``alloc_ok`` without the
short-requester term (``ShortFirst_L``, step 3) and the below-cap flag left set when a count
reaches ``IdCap`` (``Flags_L``, step 5). The server configuration (12 requesters, 64 IDs;
``-G Config=0``) elaborates in the same harness, but its induction step was not decided within
15 minutes by bitwuzla (nor, with the rule before, within 4 to 8 minutes by bitwuzla, yices,
boolector or ``abc pdr``: the per-requester counts over 64 IDs), so it is not a task of ``make
formal``; there the properties are checked in simulation only, by ``amp_rdma_id_chk`` bound in
every test of the read DMA and the top level. A planted-fault harness
(``dv/tests/unit/chk/tb_rdma_id_chk_fault.sv``, run by ``test_chk_faults.py``) shows each of the
four assertions fire in Verilator: an ID granted while in use, a fifth ID held by one requester
in the bring-up sizes, a grant to a requester at its minimum while another waits with none, a
waiting requester with no ID passed over by 7 grants to others.

Timing
------

Pre-placement timing at the slow corner, 500 MHz, with 400 ps of delay on every port
(``syn/unit.sdc``):

* Server configuration, this RTL (the ID rule from registered flags, short requesters
  first): ``make synth SYNTH_TOP=amp_rdma_flat CONFIG=0 BUILD=$PWD/build`` (run under ``nice
  -n 10``): 112,414 cells, 15,239 flops, 16 ``fakeregfile_128x64``, area 18,937.8 um2;
  worst setup slack +719.3 ps, total negative slack 0. The five worst paths run from an
  issue-order list head (``u_list.head_q[1]``) to the same head register (+719.3 to +720.1
  ps) and from the busy vector through the release pick to a held-ID count
  (``u_rob.held_q``, +721.0 ps); no port path is among them.
* Bring-up configuration, on earlier RTL (before the present ID rule; not synthesized on this
  RTL): ``make synth SYNTH_TOP=amp_rdma_flat CONFIG=1 NPROC=2``: 32,716 cells, 5,868 flops, 2
  ``fakeregfile_64x64``, area 5,135.2 um2; worst setup slack +696.7 ps, total negative slack 0
  (the five worst paths from a requester's held-ID count through the ID rule and the AR
  arbiter into a length register, ``gen_req[5].u_split.l_addr_q``).
* The write DMA (``amp_wdma_flat``) was not synthesized for this release.

Under the 40,000 cells of a unit to be laid out on this machine; ``make pnr`` was not run.
