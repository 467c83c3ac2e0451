.. Generated from rtl/regs/amp_cde_regs.rdl by rtl/regs/gen_regs_doc.py (make regs). Do not edit.

Global registers (``GLOBAL``, 0x0000)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Identification, configuration, interrupt and cycle counter registers. Implemented by the register block.

.. list-table::
   :header-rows: 1
   :widths: 10 22 8 8 12 40

   * - Offset
     - Register / field
     - Bits
     - Access
     - Reset
     - Description
   * - 0x0000
     - **ID**
     - 31:0
     - RO
     - 0x414D5043
     - Block identification, the ASCII characters AMPC. Implemented by the register block.
   * -
     - ID
     - 31:0
     - RO
     - 0x414d5043
     - -
   * - 0x0004
     - **VERSION**
     - 31:0
     - RO
     - 0x00010000
     - Register map and feature version. Implemented by the register block.
   * -
     - MINOR
     - 15:0
     - RO
     - 0x0
     - -
   * -
     - MAJOR
     - 31:16
     - RO
     - 0x1
     - -
   * - 0x0008
     - **CAPS0**
     - 31:0
     - RO
     - 0x20400824
     - Configuration, part 0. Implemented by the register block.
   * -
     - CMP_LANES
     - 3:0
     - RO
     - 0x4
     - Match-search lanes (bring-up: 2).
   * -
     - INF_LANES
     - 7:4
     - RO
     - 0x2
     - Inflate lanes (bring-up: 1).
   * -
     - LANE_BYTES
     - 15:8
     - RO
     - 0x8
     - Input bytes per cycle of one match-search lane (bring-up: 4).
   * -
     - QUEUES
     - 23:16
     - RO
     - 0x40
     - Job queues (bring-up: 4).
   * -
     - AXI_BYTES
     - 31:24
     - RO
     - 0x20
     - AXI4 manager data bytes per beat (bring-up: 16).
   * - 0x000C
     - **CAPS1**
     - 31:0
     - RO
     - 0x09300F4C
     - Configuration, part 1. Implemented by the register block.
   * -
     - HASH_ENTRIES_LOG2
     - 3:0
     - RO
     - 0xc
     - log2 of the hash table entries per lane (bring-up: 9).
   * -
     - HASH_BANKS_LOG2
     - 7:4
     - RO
     - 0x4
     - log2 of the hash table banks per lane (bring-up: 2).
   * -
     - WINDOW_LOG2
     - 11:8
     - RO
     - 0xf
     - log2 of the compression window in bytes (bring-up: 12).
   * -
     - PERF_COUNTERS
     - 23:16
     - RO
     - 0x30
     - Performance counters (bring-up: 8).
   * -
     - TRACE_ENTRIES_LOG2
     - 27:24
     - RO
     - 0x9
     - log2 of the on-chip trace entries (bring-up: 8).
   * - 0x0010
     - **CTRL**
     - 31:0
     - RW
     - 0x00000000
     - Block control. Implemented by the register block; the queue manager reads it.
   * -
     - ENABLE
     - 0:0
     - RW
     - 0x0
     - Dispatch enable. While clear the queue manager fetches no descriptor; jobs already dispatched complete.
   * - 0x0014
     - **STATUS**
     - 31:0
     - RO
     - 0x00000000
     - Block status. Implemented by the register block from the queue manager's and the debug unit's status.
   * -
     - BUSY
     - 0:0
     - RO
     - 0x0
     - A job is in flight or a descriptor is being fetched.
   * -
     - HALTED
     - 1:1
     - RO
     - 0x0
     - The debug unit holds the block halted (see DBG_STATUS).
   * - 0x0018
     - **IRQ_STATUS**
     - 31:0
     - W1C
     - 0x00000000
     - Wired interrupt causes, sticky. The interrupt output is high while a cause is set and not masked. Implemented by the register block; the queue manager and the performance unit report the events.
   * -
     - JOB_ERR
     - 0:0
     - W1C
     - 0x0
     - A completion record with status error was written, or a queue's MSI write took an error response (its queue in IRQ_ERR_QUEUE; the queue continues).
   * -
     - DESC_FAULT
     - 1:1
     - W1C
     - 0x0
     - A descriptor fetch or completion write failed and its queue stopped (QSTATUS.FAULT).
   * -
     - CNT_OVF
     - 2:2
     - W1C
     - 0x0
     - A performance counter wrapped (PERF_OVF).
   * -
     - DB_OVF
     - 3:3
     - W1C
     - 0x0
     - A doorbell was ignored because it moved the tail past the ring size (QSTATUS.DB_OVF).
   * - 0x001C
     - **IRQ_MASK**
     - 31:0
     - RW
     - 0x0000000F
     - Wired interrupt mask, one bit per IRQ_STATUS cause: 1 keeps the cause from the interrupt output. Implemented by the register block.
   * -
     - JOB_ERR
     - 0:0
     - RW
     - 0x1
     - -
   * -
     - DESC_FAULT
     - 1:1
     - RW
     - 0x1
     - -
   * -
     - CNT_OVF
     - 2:2
     - RW
     - 0x1
     - -
   * -
     - DB_OVF
     - 3:3
     - RW
     - 0x1
     - -
   * - 0x0020
     - **IRQ_ERR_QUEUE**
     - 31:0
     - RO
     - 0x00000000
     - Queue of the first queue-related interrupt cause (JOB_ERR, DESC_FAULT, DB_OVF). It is captured when such a cause is set while none of the three is set, and held until all three are cleared. Implemented by the register block.
   * -
     - QUEUE
     - 5:0
     - RO
     - 0x0
     - Queue index.
   * -
     - VALID
     - 31:31
     - RO
     - 0x0
     - QUEUE holds a queue: one of the three causes is set.
   * - 0x0024
     - **CYCLE_LO**
     - 31:0
     - RO
     - 0x00000000
     - Free-running core cycle counter, bits 31:0. A read also latches bits 63:32 of the same count into CYCLE_HI. The completion stamps use the same counter. Implemented by the register block.
   * -
     - CNT
     - 31:0
     - RO
     - 0x0
     - -
   * - 0x0028
     - **CYCLE_HI**
     - 31:0
     - RO
     - 0x00000000
     - Bits 63:32 of the cycle count latched by the last CYCLE_LO read. Implemented by the register block.
   * -
     - CNT
     - 31:0
     - RO
     - 0x0
     - -
   * - 0x0040
     - **AXI_ATTR**
     - 31:0
     - RW
     - 0x00000033
     - AXI4 manager attributes: AxCACHE and AxPROT of every read (AR) and write (AW) burst. A new value applies from the next address that is not already waiting for its ready. The reset values are the integration guide's defaults: normal non-cacheable bufferable, unprivileged, secure, data. Implemented by the register block.
   * -
     - ARCACHE
     - 3:0
     - RW
     - 0x3
     - ARCACHE of every read burst.
   * -
     - AWCACHE
     - 7:4
     - RW
     - 0x3
     - AWCACHE of every write burst.
   * -
     - ARPROT
     - 10:8
     - RW
     - 0x0
     - ARPROT of every read burst.
   * -
     - AWPROT
     - 14:12
     - RW
     - 0x0
     - AWPROT of every write burst.

Compression path registers (``CMP``, 0x0100)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Status of the match-search lanes. Implemented by the compression path.

.. list-table::
   :header-rows: 1
   :widths: 10 22 8 8 12 40

   * - Offset
     - Register / field
     - Bits
     - Access
     - Reset
     - Description
   * - 0x0100 + 0x4*n
     - **HASH_BANK_DROP[n]**
     - 31:0
     - RO
     - 0x00000000
     - Hash candidates of lane n dropped because of bank conflicts since reset; wraps at 2**32. Lanes the configuration does not have answer SLVERR. Implemented by the compression path (match-search lane n).
   * -
     - CNT
     - 31:0
     - RO
     - 0x0
     - -

Inflate path registers (``INF``, 0x0200)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Status of the inflate lanes. Implemented by the inflate path.

.. list-table::
   :header-rows: 1
   :widths: 10 22 8 8 12 40

   * - Offset
     - Register / field
     - Bits
     - Access
     - Reset
     - Description
   * - 0x0200 + 0x4*n
     - **INF_STATUS[n]**
     - 31:0
     - RO
     - 0x00000000
     - Status of inflate lane n. Lanes the configuration does not have answer SLVERR. Implemented by the inflate path (inflate lane n).
   * -
     - BUSY
     - 0:0
     - RO
     - 0x0
     - The lane holds a job.
   * -
     - LAST_ERR
     - 15:8
     - RO
     - 0x0
     - Error code of the lane's last job that ended in error.

Queue manager registers (``QM``, 0x1000)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

64 queues of 64 bytes each. Implemented by the queue manager.

.. list-table::
   :header-rows: 1
   :widths: 10 22 8 8 12 40

   * - Offset
     - Register / field
     - Bits
     - Access
     - Reset
     - Description
   * - 0x1000 + 0x40*n
     - **QUEUE[n].RING_BASE_LO**
     - 31:0
     - RW
     - 0x00000000
     - Ring base address, bits 31:0; the ring is 64-byte aligned. Write only while the queue is disabled. Implemented by the queue manager.
   * -
     - ZERO
     - 5:0
     - RO
     - 0x0
     - Reads 0: the ring is 64-byte aligned.
   * -
     - ADDR
     - 31:6
     - RW
     - 0x0
     - -
   * - 0x1004 + 0x40*n
     - **QUEUE[n].RING_BASE_HI**
     - 31:0
     - RW
     - 0x00000000
     - Ring base address, bits 47:32. Implemented by the queue manager.
   * -
     - ADDR
     - 15:0
     - RW
     - 0x0
     - -
   * - 0x1008 + 0x40*n
     - **QUEUE[n].RING_SIZE**
     - 31:0
     - RW
     - 0x00000001
     - Ring size: the ring holds 2**LOG2_ENTRIES descriptors of 64 bytes. Write only while the queue is disabled. Implemented by the queue manager.
   * -
     - LOG2_ENTRIES
     - 3:0
     - RW
     - 0x1
     - log2 of the ring entries, 1 to 15; a write of 0 stores 1.
   * - 0x100C + 0x40*n
     - **QUEUE[n].QHEAD**
     - 31:0
     - RO
     - 0x00000000
     - Head index: the ring entry of the next descriptor the queue manager fetches. Implemented by the queue manager.
   * -
     - IDX
     - 14:0
     - RO
     - 0x0
     - -
   * - 0x1010 + 0x40*n
     - **QUEUE[n].QTAIL**
     - 31:0
     - RW
     - 0x00000000
     - Tail index, the doorbell: software writes the index one past its last posted descriptor. A write with index bits above the ring size, or one that would move the tail past the head, is ignored and sets QSTATUS.DB_OVF; doorbells are ignored while the queue drains or aborts. Implemented by the queue manager.
   * -
     - IDX
     - 14:0
     - RW
     - 0x0
     - -
   * - 0x1014 + 0x40*n
     - **QUEUE[n].QCTRL**
     - 31:0
     - RW/W1P
     - 0x00000000
     - Queue control. Implemented by the queue manager.
   * -
     - ENABLE
     - 0:0
     - RW
     - 0x0
     - The queue takes doorbells and dispatches jobs.
   * -
     - DRAIN
     - 1:1
     - RW
     - 0x0
     - Finish the posted jobs and take no further doorbell (a doorbell written meanwhile is dropped and sets QSTATUS.DB_DROP); QSTATUS.DRAINED is set when the last one has completed.
   * -
     - ABORT
     - 2:2
     - W1P
     - 0x0
     - Write 1: end the queue's jobs in flight with error ABORTED and discard its fetched descriptors; QSTATUS.ABORTED is set when done. ENABLE takes the value of the same write (write it 0 to disable the queue).
   * -
     - PRIO
     - 8:8
     - RW
     - 0x0
     - Priority class. PRIO_LOW = 0: Class 0: served when no queue of class 1 is ready. PRIO_HIGH = 1: Class 1: served before any queue of class 0.
   * -
     - WEIGHT
     - 19:16
     - RW
     - 0x0
     - Weight inside the class, in job dispatches per round (deficit round robin counted in descriptors); 0 counts as 1.
   * - 0x1018 + 0x40*n
     - **QUEUE[n].QSTATUS**
     - 31:0
     - W1C
     - 0x00000002
     - Queue status. Implemented by the queue manager.
   * -
     - BUSY
     - 0:0
     - RO
     - 0x0
     - A fetch of the queue is outstanding, a descriptor of the queue is in the cache, a completion write of the queue waits for its response, or an abort of the queue runs.
   * -
     - IDLE
     - 1:1
     - RO
     - 0x1
     - BUSY is clear and head equals tail.
   * -
     - DRAINED
     - 2:2
     - RO
     - 0x0
     - DRAIN and IDLE are both set.
   * -
     - ABORTED
     - 3:3
     - W1C
     - 0x0
     - An abort has finished. Sticky.
   * -
     - FAULT
     - 4:4
     - W1C
     - 0x0
     - A descriptor fetch failed or a completion record could not be written; the queue has stopped. Sticky.
   * -
     - DB_OVF
     - 5:5
     - W1C
     - 0x0
     - A doorbell was ignored (see QTAIL). Sticky.
   * -
     - DB_DROP
     - 6:6
     - W1C
     - 0x0
     - A doorbell that moved the tail was dropped because the queue was draining or aborting. Sticky.
   * -
     - SLOTS
     - 12:8
     - RO
     - 0x0
     - Descriptor-cache slots the queue holds (reserved for its fetch or occupied), 0 to the per-queue cap of 8.
   * - 0x101C + 0x40*n
     - **QUEUE[n].MSI_ADDR_LO**
     - 31:0
     - RW
     - 0x00000000
     - Message-signaled interrupt address, bits 31:0; 4-byte aligned. Implemented by the queue manager.
   * -
     - ZERO
     - 1:0
     - RO
     - 0x0
     - Reads 0: the address is 4-byte aligned.
   * -
     - ADDR
     - 31:2
     - RW
     - 0x0
     - -
   * - 0x1020 + 0x40*n
     - **QUEUE[n].MSI_ADDR_HI**
     - 31:0
     - RW
     - 0x00000000
     - Message-signaled interrupt address, bits 47:32. Implemented by the queue manager.
   * -
     - ADDR
     - 15:0
     - RW
     - 0x0
     - -
   * - 0x1024 + 0x40*n
     - **QUEUE[n].MSI_DATA**
     - 31:0
     - RW
     - 0x00000000
     - Message-signaled interrupt data: the 32-bit value written to the MSI address. Implemented by the queue manager.
   * -
     - DATA
     - 31:0
     - RW
     - 0x0
     - -
   * - 0x1028 + 0x40*n
     - **QUEUE[n].MSI_CTRL**
     - 31:0
     - RW
     - 0x00000000
     - Message-signaled interrupt control. Implemented by the queue manager.
   * -
     - ENABLE
     - 0:0
     - RW
     - 0x0
     - Write the MSI after each completion record of a descriptor with flags.irq set.
   * - 0x102C + 0x40*n
     - **QUEUE[n].QDONE_COUNT**
     - 31:0
     - RO
     - 0x00000000
     - Completion records written for the queue (write response OKAY) since reset; wraps at 2**32. Implemented by the queue manager.
   * -
     - CNT
     - 31:0
     - RO
     - 0x0
     - -

Performance counters (``PERF``, 0x2000)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

48 64-bit event counters (bring-up: 8) with event select, snapshot and freeze. PERF_SEL and PERF_CNT of counters the configuration does not have answer SLVERR. Implemented by the performance and debug unit.

.. list-table::
   :header-rows: 1
   :widths: 10 22 8 8 12 40

   * - Offset
     - Register / field
     - Bits
     - Access
     - Reset
     - Description
   * - 0x2000
     - **PERF_CTRL**
     - 31:0
     - RW/W1P
     - 0x00000000
     - Counter control. Implemented by the performance and debug unit.
   * -
     - ENABLE
     - 0:0
     - RW
     - 0x0
     - Counters count their events.
   * -
     - SNAPSHOT
     - 1:1
     - W1P
     - 0x0
     - Write 1: copy every counter into its PERF_CNT snapshot in the same cycle.
   * -
     - FREEZE
     - 2:2
     - RW
     - 0x0
     - Counters hold their values.
   * -
     - CLEAR
     - 3:3
     - W1P
     - 0x0
     - Write 1: set every counter to 0.
   * - 0x2004 + 0x4*n
     - **PERF_OVF[n]**
     - 31:0
     - W1C
     - 0x00000000
     - Counter wrapped, one bit per counter: PERF_OVF[0] holds counters 0 to 31, PERF_OVF[1] counters 32 to 47 in bits 15:0. Any bit set raises IRQ_STATUS.CNT_OVF. Implemented by the performance and debug unit.
   * -
     - OVF
     - 31:0
     - W1C
     - 0x0
     - -
   * - 0x2100 + 0x4*n
     - **PERF_SEL[n]**
     - 31:0
     - RW
     - 0x00000000
     - Event select of counter n; a write also sets the counter to 0. Implemented by the performance and debug unit.
   * -
     - EVENT
     - 7:0
     - RW
     - 0x0
     - Event. NONE = 0: Counter off: counts nothing. CYCLES = 1: Core clock cycles. DOORBELLS = 2: Doorbell writes accepted, all queues. JOBS_DONE = 3: Completion records written, all queues. JOB_ERRORS = 4: Completion records with status error, all queues. DESC_CACHE_FULL = 5: Cycles with every descriptor cache slot in use. CMP_BYTES_IN = 16: Source bytes searched by compression lane LANE. CMP_BYTES_OUT = 17: Compressed bytes written by compression lane LANE. TOKENS_LIT = 18: Literal tokens emitted by compression lane LANE. TOKENS_MATCH = 19: Match tokens emitted by compression lane LANE. MATCH_LEN_BIN = 20: Match tokens of lane LANE with a length in bin SUB: 0 length 3, 1 length 4, 2 lengths 5-8, 3 lengths 9-16, 4 lengths 17-32, 5 lengths 33-64, 6 lengths 65-128, 7 lengths 129-258. HASH_BANK_DROP = 21: Hash candidates of lane LANE dropped by bank conflicts. BLOCKS_STORED = 22: Stored blocks emitted by compression lane LANE. BLOCKS_FIXED = 23: Fixed-Huffman blocks emitted by compression lane LANE. BLOCKS_DYNAMIC = 24: Dynamic-Huffman blocks emitted by compression lane LANE. INF_BYTES_IN = 32: Source bytes consumed by inflate lane LANE. INF_BYTES_OUT = 33: Output bytes written by inflate lane LANE. INF_SYMBOLS = 34: Literal/length symbols decoded by inflate lane LANE. INF_BLOCKS = 35: Deflate blocks decoded by inflate lane LANE. STALL = 48: Cycles that stage SUB of lane LANE holds valid data its consumer does not take: SUB 0 feeder, 1 match search, 2 match selector, 3 token buffer, 4 table builder, 5 encoder and bit packer, 6 inflate decode, 7 copy engine. LANE counts compression lanes for SUB 0 to 5 and inflate lanes for SUB 6 and 7. AXI_RD_BEATS = 64: AXI4 read data beats accepted. AXI_WR_BEATS = 65: AXI4 write data beats accepted. AXI_RD_LAT_BIN = 66: AXI4 read bursts whose latency from AR to the first R beat is in bin SUB: bin 0 below 64 cycles, bin k from 1 to 6 from 2**(k+5) to 2**(k+6)-1 cycles, bin 7 4096 cycles or more. AXI_RD_ERRORS = 67: AXI4 read responses SLVERR or DECERR. AXI_WR_ERRORS = 68: AXI4 write responses SLVERR or DECERR.
   * -
     - LANE
     - 11:8
     - RW
     - 0x0
     - Lane of a per-lane event: compression lane or inflate lane as the event says.
   * -
     - SUB
     - 15:12
     - RW
     - 0x0
     - Sub-select of an event: length bin, latency bin or stage.
   * - 0x2200 + 0x8*n
     - **PERF_CNT[n].LO**
     - 31:0
     - RW
     - 0x00000000
     - Read: snapshot of counter n, bits 31:0. Write: loads bits 31:0 of the live counter and of the snapshot. Implemented by the performance and debug unit.
   * -
     - CNT
     - 31:0
     - RW
     - 0x0
     - -
   * - 0x2204 + 0x8*n
     - **PERF_CNT[n].HI**
     - 31:0
     - RW
     - 0x00000000
     - Read: snapshot of counter n, bits 63:32. Write: loads bits 63:32 of the live counter and of the snapshot. Implemented by the performance and debug unit.
   * -
     - CNT
     - 31:0
     - RW
     - 0x0
     - -

Trace (``TRACE``, 0x2800)
~~~~~~~~~~~~~~~~~~~~~~~~~

Per-job trace records written to a ring in host memory, and the on-chip event trace of 512 64-bit entries (bring-up: 256). Implemented by the performance and debug unit.

.. list-table::
   :header-rows: 1
   :widths: 10 22 8 8 12 40

   * - Offset
     - Register / field
     - Bits
     - Access
     - Reset
     - Description
   * - 0x2800
     - **TRACE_CTRL**
     - 31:0
     - RW
     - 0x00000000
     - Trace control. Implemented by the performance and debug unit.
   * -
     - ENABLE
     - 0:0
     - RW
     - 0x0
     - On-chip event trace records events; a write that sets it from 0 restarts the trace.
   * -
     - RING_EN
     - 1:1
     - RW
     - 0x0
     - Write one trace record per completed job to the trace ring in host memory.
   * -
     - POST_DEPTH
     - 25:16
     - RW
     - 0x0
     - Entries the on-chip trace writes after the trigger entry before it stops; the entries before them are the pre-trigger depth. A value above the trace entries less one (511; bring-up: 255) acts as that value (clamped); it reads back as written.
   * - 0x2804
     - **TRACE_TRIG**
     - 31:0
     - RW
     - 0x00000000
     - On-chip event trace trigger. Implemented by the performance and debug unit.
   * -
     - KIND
     - 1:0
     - RW
     - 0x0
     - Trigger kind. TRIG_NONE = 0: No trigger: the trace records continuously and never stops. TRIG_QUEUE = 1: Trigger on the first doorbell of queue VALUE[5:0]. TRIG_JOB_ID = 2: Trigger on the dispatch of the job whose job_id bits 23:0 equal VALUE. TRIG_ERROR = 3: Trigger on the first completion with error code VALUE[7:0], or on any error when VALUE is 0.
   * -
     - VALUE
     - 31:8
     - RW
     - 0x0
     - Queue index (low bits), job_id bits 23:0 (bits 31:24 in TRACE_TRIG_HI) or error code (low byte; 0 any error), as KIND says.
   * - 0x2808
     - **TRACE_RING_BASE_LO**
     - 31:0
     - RW
     - 0x00000000
     - Trace ring base address, bits 31:0; 64-byte aligned. Implemented by the performance and debug unit.
   * -
     - ZERO
     - 5:0
     - RO
     - 0x0
     - Reads 0.
   * -
     - ADDR
     - 31:6
     - RW
     - 0x0
     - -
   * - 0x280C
     - **TRACE_RING_BASE_HI**
     - 31:0
     - RW
     - 0x00000000
     - Trace ring base address, bits 47:32. Implemented by the performance and debug unit.
   * -
     - ADDR
     - 15:0
     - RW
     - 0x0
     - -
   * - 0x2810
     - **TRACE_RING_SIZE**
     - 31:0
     - RW
     - 0x00000000
     - Trace ring size: 2**LOG2_ENTRIES records of 32 bytes. Implemented by the performance and debug unit.
   * -
     - LOG2_ENTRIES
     - 4:0
     - RW
     - 0x0
     - -
   * - 0x2814
     - **TRACE_RING_HEAD**
     - 31:0
     - RO
     - 0x00000000
     - Trace ring head: index of the next record the unit writes; wraps at the ring size. Implemented by the performance and debug unit.
   * -
     - IDX
     - 15:0
     - RO
     - 0x0
     - -
   * -
     - DROPS
     - 31:16
     - RO
     - 0x0
     - Records dropped because the ring's write FIFO was full (saturates).
   * - 0x2818
     - **TRACE_RD_IDX**
     - 31:0
     - RW
     - 0x00000000
     - Index of the on-chip trace entry that TRACE_RD_DATA_LO and _HI read. Implemented by the performance and debug unit.
   * -
     - IDX
     - 9:0
     - RW
     - 0x0
     - -
   * - 0x281C
     - **TRACE_RD_DATA_LO**
     - 31:0
     - RO
     - 0x00000000
     - On-chip trace entry TRACE_RD_IDX, bits 31:0; the read also latches bits 63:32 into TRACE_RD_DATA_HI. Implemented by the performance and debug unit.
   * -
     - DATA
     - 31:0
     - RO
     - 0x0
     - -
   * - 0x2820
     - **TRACE_RD_DATA_HI**
     - 31:0
     - RO
     - 0x00000000
     - Bits 63:32 of the entry latched by the last TRACE_RD_DATA_LO read. Implemented by the performance and debug unit.
   * -
     - DATA
     - 31:0
     - RO
     - 0x0
     - -
   * - 0x2824
     - **TRACE_STATUS**
     - 31:0
     - RO
     - 0x00000000
     - On-chip trace status. Implemented by the performance and debug unit.
   * -
     - WR_IDX
     - 9:0
     - RO
     - 0x0
     - Index of the next entry the trace writes.
   * -
     - WRAPPED
     - 16:16
     - RO
     - 0x0
     - The trace has written every entry at least once.
   * -
     - TRIGGERED
     - 17:17
     - RO
     - 0x0
     - The trigger has fired since ENABLE was set.
   * -
     - STOPPED
     - 18:18
     - RO
     - 0x0
     - POST_DEPTH entries followed the trigger entry: the trace has stopped.
   * -
     - DROPS
     - 31:24
     - RO
     - 0x0
     - Events lost because their holding register was full (saturates).
   * - 0x2828
     - **TRACE_TRIG_HI**
     - 31:0
     - RW
     - 0x00000000
     - On-chip event trace trigger, job ID bits 31:24: with KIND = TRIG_JOB_ID the whole 32-bit job_id {JOB_ID_HI, TRACE_TRIG.VALUE} is compared. Implemented by the performance and debug unit.
   * -
     - JOB_ID_HI
     - 7:0
     - RW
     - 0x0
     - job_id bits 31:24 of the job-ID trigger.

Debug (``DBG``, 0x3000)
~~~~~~~~~~~~~~~~~~~~~~~

Halt at a job or block boundary, single-block step, and reads of internal memories while halted. Implemented by the performance and debug unit.

.. list-table::
   :header-rows: 1
   :widths: 10 22 8 8 12 40

   * - Offset
     - Register / field
     - Bits
     - Access
     - Reset
     - Description
   * - 0x3000
     - **DBG_HALT**
     - 31:0
     - RW
     - 0x00000000
     - Halt request. Implemented by the performance and debug unit.
   * -
     - MODE
     - 1:0
     - RW
     - 0x0
     - Where to halt; HALT_NONE resumes. HALT_NONE = 0: No halt. HALT_JOB = 1: Halt before the next job is dispatched. HALT_BLOCK = 2: Halt every compression and inflate lane at its next Deflate block boundary.
   * - 0x3004
     - **DBG_STEP**
     - 31:0
     - W1P
     - 0x00000000
     - Single step. Implemented by the performance and debug unit.
   * -
     - STEP
     - 0:0
     - W1P
     - 0x0
     - Write 1 while halted: at a job boundary, dispatch one more job, then halt again; at a block boundary, run the next block of exactly one lane (the lowest-numbered lane that stands before a block of its job; with none, dispatch one job and run its first block), then halt again.
   * - 0x3008
     - **DBG_STATUS**
     - 31:0
     - RO
     - 0x00000000
     - Halt status. Implemented by the performance and debug unit.
   * -
     - HALTED
     - 0:0
     - RO
     - 0x0
     - Every unit the halt mode names has stopped.
   * -
     - WHERE
     - 2:1
     - RO
     - 0x0
     - Where the block is halted. WHERE_NONE = 0: Not halted. WHERE_JOB = 1: Halted at a job boundary. WHERE_BLOCK = 2: Halted at a block boundary.
   * - 0x300C
     - **DBG_WIN_SEL**
     - 31:0
     - RW
     - 0x00000000
     - Debug window target. Implemented by the performance and debug unit.
   * -
     - TARGET
     - 2:0
     - RW
     - 0x0
     - Memory the window reads. WIN_HASH = 0: Hash table of compression lane LANE. WIN_HIST = 1: Literal/length and distance histograms of compression lane LANE. WIN_CODES = 2: Code tables of compression lane LANE. WIN_INF_HIST = 3: Inflate history (32 KiB) of inflate lane LANE.
   * -
     - LANE
     - 11:8
     - RW
     - 0x0
     - Lane of the target.
   * - 0x3010
     - **DBG_WIN_ADDR**
     - 31:0
     - RW
     - 0x00000000
     - Debug window word address (32-bit words) inside the target. Implemented by the performance and debug unit.
   * -
     - ADDR
     - 23:0
     - RW
     - 0x0
     - -
   * - 0x3014
     - **DBG_WIN_DATA**
     - 31:0
     - RO
     - 0x00000000
     - Word DBG_WIN_ADDR of the target. A read while not halted, or past the end of the target, answers SLVERR. Implemented by the performance and debug unit.
   * -
     - DATA
     - 31:0
     - RO
     - 0x0
     - -
