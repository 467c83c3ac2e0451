Source gather
=============

A job with ``flags.gather`` set takes its source from a gather list (``doc/descriptors.rst``,
section "Gather list") instead of one contiguous buffer. The engines do not walk the list
themselves: each source read requester of the compression and inflate paths reads through a
gather translator (``rtl/gather/amp_gather.sv``) that sits between the requester and the read
DMA, on an ``amp_rd_if`` on each side. The requester asks for byte ranges of the *logical*
source, as it would of a contiguous buffer at ``src_addr``; the translator reads the list,
cuts each range into one read per element piece and re-packs the returned data so that the
requester receives exactly the beats it would have received from a contiguous source. Output
is therefore byte-exact with the same job on the same bytes stored contiguously; the
completion record is the same too (``consumed``, ``produced``, ``checksum``, stamps aside).

Notation: ``DB`` bytes a data beat (32 server, 16 bring-up), ``EPB = DB / 16`` list entries a
beat (2, 1), ``N`` list entries (``gather_count``).

Where the translators sit
-------------------------

====================================== ==============================================
Requester                              Translator
====================================== ==============================================
compression feeder of lane ``l``       ``gen_gather[l].u_gather_fd`` in ``amp_cmp_path``
(priming and segment ranges)
encoder of lane ``l``: source re-read  ``gen_gather[l].u_gather_rr`` in ``amp_cmp_path``
of blocks stored under ``huff=auto``
inflate lane ``i``: source range       ``gen_gather[i].u_gather`` in ``amp_inf_path``
output mover, descriptor fetch         none: they never read the source
====================================== ==============================================

A job without the gather flag passes every translator straight through (a multiplexer on the
``amp_rd_if`` signals, no added cycle), so non-gather jobs are unchanged in function and timing.

Logical addresses
-----------------

For a gather job the engines see ``src_addr`` (the list's address) as the base of a logical
source of ``src_len`` bytes: a requester asks for ``[src_addr + o, src_addr + o + n)`` where
``o`` is the logical offset (0 = the first byte of element 0 that is not skipped). The
translator subtracts ``src_addr`` (48 bits) from each range's address. No engine changes its
address arithmetic, and the segment scheduler's split, priming and output placement work on
logical offsets unchanged. The path passes the descriptor on unchanged and its units treat the
job as a contiguous one, but for one decision taken on ``flags.gather``: an inflate lane's
Zstandard history past 32 KiB would be read back from the destination through the lane's
read requester, and so through its translator, which would take the destination range for a
source range. In a gather job far reads are therefore off (the executor's ``far_ok_i`` is
low) and such a match ends the job with ``ZSTD_HISTORY`` (``doc/descriptors.rst``, section
"Zstandard frames"): no far range ever reaches a translator.

An inflate job that reads a context record (a middle or last job of a stateful stream) asks
first for the record at ``ctx_addr``, in as many ranges as the lane cuts it into (its read
chunks, ``doc/units/inflate_lane.rst``): the job's ranges pass through untranslated until they
have asked for the record's 34,880 bytes; every later range of the job is a source range. The
record's ranges all come before the source's (the inflate lane's rule).

Job information
---------------

``amp_gather_jobs`` sits in each path on the job interface from the queue manager. It keeps,
per descriptor-cache slot (16), the gather flag, the list address (48 bits), ``gather_count``
and whether the job's first range passes untranslated (a middle job, or a last job without
first), written when the path accepts the job (``job.req_valid && job.req_ready``).

* Compression path: when a lane's feeder (or encoder) takes a segment command, its translator
  loads the entry of the command's ``tag.slot``.
* Inflate path: a lane's translator loads the entry when the lane takes the job, in the cycle
  of the intake (the descriptor's values are passed on directly in that cycle).

A slot is reused only after its job's completion, so an entry outlives every read of its job.

A translator loads its job information only while it is idle (the requester has received the
end of all its ranges, or has aborted and seen ``idle``); loading resets its walk.

Gather list reads
-----------------

The translator reads the list itself, through the same downstream port as the data: list
beats and data beats come back in request order on the one requester. It keeps an entry
buffer of 8 list beats (16 entries server, 8 bring-up) and, from the job's first source range
on, reads ahead: whenever 4 beats of the buffer are neither used nor promised to a read in
flight, and entries remain, it asks for the next ``min(4 * EPB, entries left)`` entries (a
range of ``16 * k`` bytes at ``src_addr + 16 * fetched``). List reads take priority over data
pieces at the downstream request register. The first element of a job is therefore available
one read latency after its first range arrives.

List reads still in flight when a job ends (read ahead past the last entry used) return after
the next job has loaded. Each list read's order record carries a one-bit walk generation; a
load moves to the other generation when the ending job issued list reads, and list beats of
another generation than the current one are dropped. This is enough because a load happens
only after the requester has received every beat of its ranges, and those came after every
earlier job's records, so only the ending job's list reads can be in flight at a load; a job
that reads nothing issues no list read. A job without the gather flag whose translator still
holds such records waits (``req_ready`` low) until they have returned, and then passes
through. The read DMA returns each list range packed from byte 0, so entry ``j`` of a
range is bytes ``16 j .. 16 j + 15`` of its stream whatever the list's alignment: the list
needs no alignment.

Since space for every list beat in flight is reserved when its read is issued, a list beat at
the head of the response stream is always taken at once, and the data beats behind it are never
blocked by it.

Walk
----

The walker holds the current element (physical address, logical start and end) and works on
one requester range at a time, in these steps (one cycle each, 2 ns: each holds one add or
subtract of at most 48 bits, or a compare and a 33-bit multiplexer):

======== ===========================================================================
Step     Work
======== ===========================================================================
I        range intake: logical offset ``o = addr - src_addr`` (48-bit subtract), length
E        range end ``o + len`` (33 bits); a range that starts before the current
         element's logical start re-walks (below)
LOAD     (no current element) take the next entry from the entry buffer: logical start
         = end of the previous element, end = start + length (33 bits); address bits
         63..48 checked
CMP      an element that ends at or before the position (zero-length elements included)
         is passed over: back to LOAD. Otherwise: offset in the element, bytes left in the
         element, bytes left in the range (three 33-bit subtracts in parallel)
ADDR     piece address = element address + offset in the element (48 bits); piece
         length = the smaller of the two remainders
ISSUE    the piece enters the downstream request register (when free) and its record
         (data piece, last piece of the range) the order FIFO; the position advances by
         the piece length; the range is done, or the element is: back to LOAD
======== ===========================================================================

So a range inside one element costs I, E, CMP, ADDR, ISSUE: from the cycle the range is taken to
the downstream ``req_valid`` 5 cycles (ISSUE loads the request register), after which the read
DMA's own 4 cycles follow. Each further element of a range costs LOAD, CMP, ADDR, ISSUE (4
cycles), and each element passed over LOAD and CMP (2 cycles). The walker runs ahead of the
data: it issues pieces as long as the read DMA takes requests, without waiting for their data.

Sequential ranges continue from the current element without walking again (the feeder's
priming range and segment range, the encoder's block re-reads in increasing order, the
inflate lane's single source range). A range that starts before the current element's
logical start re-walks from entry 0: the walker waits until no list read is in flight, empties
the entry buffer and reads the list again from its start, at the cost of one read latency and
2 cycles per element passed over. No requester of this release asks for such a range within a
job; every new segment command or inflate job starts a walk from entry 0 (a segment of a
multi-segment job therefore reads the list entries before its first priming byte, about one
list beat per ``EPB`` entries, and passes over them at 2 cycles each).

Order FIFO and response side
----------------------------

Every downstream range (a list read or a data piece) and every error marker puts one record
into the order FIFO (16 entries) when it is issued: its kind (list, data, error), whether it is
the last piece of its requester range, and for an error marker the response code. Issue stops
while the FIFO is full. The response side takes the records in order:

* list: the range's beats go into the entry buffer (their entry count from ``rsp_bytes``); an
  error beat of a list read records the list error (below) and the range ends there;
* data: the beats enter the re-packer;
* error marker: one beat ``rsp_err`` set, ``rsp_last`` set, ``rsp_bytes = 0`` goes to the
  requester; no downstream beat is taken.

Re-packer: it holds up to ``DB - 1`` bytes of the current requester range. An input beat of
``b`` bytes is rotated by the held count ``f`` (a byte rotation of ``log2 DB`` levels) and
merged with the held bytes; when ``f + b >= DB`` one full beat goes out and ``f + b - DB``
bytes stay held. At the last beat of the last piece of the range the rest goes out with
``rsp_last``: in the same cycle when ``f + b <= DB``, otherwise in one more cycle, in which no
input beat is taken. Beats of one range are thus full (``DB`` bytes) but the last, as from a
contiguous source. Output: a response register, one beat a cycle while ``rsp_ready`` is high;
a downstream beat reaches ``rsp_valid`` one cycle after it is taken.

Throughput: one data beat a cycle, less one cycle per requester range whose last beat spills,
less the list beats (4 beats per ``4 EPB`` entries) that share the response stream; the walker
keeps up with this when elements are at least about ``4 DB`` bytes long (4 cycles an element).
Many short elements lower the rate to about one element per 4 cycles; zero-length elements cost
2 cycles each.

Errors
------

* Read error on a data piece: the error beat (``rsp_err`` = RRESP) goes to the requester with
  ``rsp_last``, the held bytes are dropped, and the beats of the range's remaining pieces are
  dropped. The requester ends the job with ``RD_SLVERR`` or ``RD_DECERR``, as for a contiguous
  source.
* Read error on the list (SLVERR or DECERR): the entries received before it stay usable; when
  the walker needs an entry past them, it issues an error marker with that RRESP. The job ends
  with ``RD_SLVERR`` or ``RD_DECERR``. No further list read is issued, and list beats still in
  flight are dropped.
* Bad list: the walker needs an entry and all ``gather_count`` entries have been used (the
  lengths sum to less than the bytes the requester reads), an entry's address has bits 63..48
  set, or a range starts before ``src_addr`` or at a logical offset of 2**32 or more. The
  walker issues an error marker (``rsp_err`` = SLVERR) and raises its gather-error level. The
  path replaces the job's error code with ``GATHER_LIST`` (0x14) unless the job was aborted;
  the other result fields are those of a read error (``consumed`` 0 for compress).
* After an error the translator answers every further requester range with one error marker,
  until its next job load or an abort.
* ``gather_count`` 0 with the gather flag set is a descriptor check (``BAD_LENGTH``, queue
  manager); such a job reaches no translator.

A list longer than needed is not an error: entries past the last byte read are not used (they
may be read ahead). The bad-list check is made on the bytes the requesters read: an inflate
job whose stream ends before a missing part of its source completes as it would with a
contiguous source.

Abort
-----

``abort`` from the requester passes to the read DMA in the same cycle. The translator empties
its order FIFO, entry buffer, walker, re-packer and response register in the next cycle (the
read DMA delivers no beat of a cancelled range after the abort) and holds ``req_ready`` low
until the read DMA's ``idle``. ``idle`` to the requester is the read DMA's ``idle`` while the
translator holds nothing (no range in the walker, no order record, no beat held or in the
response register). The next range after an abort walks from entry 0.

Interfaces
----------

``amp_gather``:

===================== ================================================================
Port                  Meaning
===================== ================================================================
``clk_i``, ``rst_ni`` core clock, synchronous active-low reset
``cfg_load_i``        load the job's gather information (one cycle, while idle)
``cfg_i``             ``amp_gather_pkg::amp_gather_cfg_t``: gather flag, list address,
                      entry count, whether the job's first range passes untranslated
``up``                ``amp_rd_if.dma``: the requester's ranges (logical addresses)
``dn``                ``amp_rd_if.requester``: to the read DMA (physical addresses)
``gather_err_o``      level: a bad list was found in this job (cleared by the next load)
===================== ================================================================

``amp_gather_jobs`` (compression path): ``job_in`` (``amp_job_if.engine``, from the queue
manager), ``job_out`` (``amp_job_if.manager``, to the segment scheduler: the descriptor
unchanged, and the results with ``GATHER_LIST`` put in), per lane the feeder's and
encoder's command handshakes and slots in, their translators' ``cfg_i`` and gather-error levels.

Modules: ``amp_gather`` (bypass, request register, order FIFO, abort and idle),
``amp_gather_walk`` (list reads, entry buffer, walker), ``amp_gather_pack`` (re-packer and
response register), ``amp_gather_jobs``, and ``amp_gather_pkg`` (configuration record).

Storage
-------

All flops, no RAM (each array is below the 4,096-bit macro threshold): per translator the entry
buffer (8 x ``EPB x 81 + 2`` bits: address, address check, length), order FIFO (16 x 6),
request register (80 bits), re-packer hold and response register (``D`` each, plus 11 bits)
and the walker (about 450 bits); about 2,400 flops a translator in the server configuration,
1,500 in bring-up. ``amp_gather_jobs``: 16 x 66 bits and a bad-list bit a slot. The server
configuration has 10 translators (4 feeders, 4 encoder re-reads, 2 inflate lanes), bring-up
5.

Checks
------

Bound checker ``amp_gather_chk`` (``dv/assertions``, bound to every ``amp_gather``): on the
requester side, a response held until taken with a stable beat (an abort may clear it), full
beats but the last, an error beat last and empty, no beat in the cycle after an abort or while
``idle``; on the DMA side, a request held until taken with a stable payload (an abort may clear
it), no request of length 0, no response beat without an order record for it; the order FIFO
pushed only with room and popped only when it holds a record; the entry buffer written only
with room, its reserved beats within its depth, and the list beats in flight within the
reserved ones.

Multi-segment jobs and stateful streams
---------------------------------------

Both work with gather lists: each lane's translator walks the list of its segment's job from
entry 0; each job of a stateful stream has its own list (a gather job's logical offsets count
from its own first byte), and its context-record range passes untranslated.

What was run
------------

No committed test covers gather yet: its tests are written from this page and
``doc/descriptors.rst`` by others. Run so far, on a bench that is not part
of the project (top level, bring-up configuration, checkers bound, every output compared byte
for byte with the reference model on the same bytes and inflated by Python's zlib): compress
raw/fixed (7 elements, one of length 0, every element and the list at odd addresses), zlib
dynamic (a zero-length element, then one element), gzip ``huff=auto`` on random data (stored
blocks re-read through the encoder's translator), a 1-byte source; decompress of a zlib
stream in 8 elements; a first and a last job of one stateful stream, each with its own list
(the record's range passing untranslated); a list 10 and 5 bytes short (compress and
decompress: ``GATHER_LIST``), an entry with address bit 50 set (``GATHER_LIST``), DECERR on
list entry 25 of 30 and on entry 0 (``RD_DECERR``), SLVERR on an element (``RD_SLVERR``), and a
job without gather after them: all passed. The same cases in the server configuration, and
there a multi-segment compress job (150,000 bytes of text in 40 elements, zlib, fixed codes,
four lanes, 4 KiB priming): all passed. No throughput figure was measured. Synthesis: see
below.

Flat wrappers and synthesis
---------------------------

The translator and the job table take interface ports (``amp_rd_if``, ``amp_job_if``). For
unit synthesis and for integrations without SystemVerilog interfaces, ``amp_gather_flat``
(one translator at the AXI data width of ``Config``: ports ``up_*`` towards the requester,
``dn_*`` towards the read DMA) and ``amp_gather_jobs_flat`` (the compression path's table of
``2 x num_cmp_lanes`` requesters: ports ``in_*`` from the queue manager, ``out_*`` to the
engines) give each interface flat ports named after its signals; wires only.

Synthesis and pre-placement timing, bring-up configuration, slow corner, 2 ns clock with 20%
of the period as input and output delay (``syn/unit.sdc``):

* ``make synth SYNTH_TOP=amp_gather_jobs_flat CONFIG=1``: 12,468 cells, 1,092 flops, no
  macro; worst setup slack +906.6 ps, total negative slack 0.
* ``make synth SYNTH_TOP=amp_gather_flat CONFIG=1``: 12,571 cells, 1,753 flops, no macro;
  worst setup slack +844.8 ps, total negative slack 0.
* ``make synth SYNTH_TOP=amp_gather_jobs_flat CONFIG=0`` (server configuration): 19,692
  cells, 1,112 flops, no macro; worst setup slack +877.5 ps, total negative slack 0.
* ``make synth SYNTH_TOP=amp_gather_flat CONFIG=0``: 20,073 cells, 2,676 flops, no macro;
  worst setup slack +873.9 ps, total negative slack 0.

