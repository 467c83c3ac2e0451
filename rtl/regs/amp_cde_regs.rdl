// Amphora-CDE register map: the AXI4-Lite subordinate's 64 KiB address space, 32-bit registers.
//
// Regions and their bases are those of amp_pkg (RegGlobalBase ... RegDebugBase). Each register's
// description names the unit that implements it. The map is the same in both configurations:
// registers of lanes, queues or counters that a configuration does not have answer SLVERR.
// Reset values of CAPS0 and CAPS1 are those of the server configuration; the
// field descriptions give the bring-up values. Addresses that no register occupies answer
// SLVERR.

// ---------------------------------------------------------------------------------------------
// Encodings
// ---------------------------------------------------------------------------------------------
enum amp_perf_event_e {
  NONE = 8'h00 {desc = "Counter off: counts nothing.";};
  CYCLES = 8'h01 {desc = "Core clock cycles.";};
  DOORBELLS = 8'h02 {desc = "Doorbell writes accepted, all queues.";};
  JOBS_DONE = 8'h03 {desc = "Completion records written, all queues.";};
  JOB_ERRORS = 8'h04 {desc = "Completion records with status error, all queues.";};
  DESC_CACHE_FULL = 8'h05 {desc = "Cycles with every descriptor cache slot in use.";};
  CMP_BYTES_IN = 8'h10 {desc = "Source bytes searched by compression lane LANE.";};
  CMP_BYTES_OUT = 8'h11 {desc = "Compressed bytes written by compression lane LANE.";};
  TOKENS_LIT = 8'h12 {desc = "Literal tokens emitted by compression lane LANE.";};
  TOKENS_MATCH = 8'h13 {desc = "Match tokens emitted by compression lane LANE.";};
  MATCH_LEN_BIN = 8'h14 {desc = "Match tokens of lane LANE with a length in bin SUB: 0 length 3,
    1 length 4, 2 lengths 5-8, 3 lengths 9-16, 4 lengths 17-32, 5 lengths 33-64,
    6 lengths 65-128, 7 lengths 129-258.";};
  HASH_BANK_DROP = 8'h15 {desc = "Hash candidates of lane LANE dropped by bank conflicts.";};
  BLOCKS_STORED = 8'h16 {desc = "Stored blocks emitted by compression lane LANE.";};
  BLOCKS_FIXED = 8'h17 {desc = "Fixed-Huffman blocks emitted by compression lane LANE.";};
  BLOCKS_DYNAMIC = 8'h18 {desc = "Dynamic-Huffman blocks emitted by compression lane LANE.";};
  INF_BYTES_IN = 8'h20 {desc = "Source bytes consumed by inflate lane LANE.";};
  INF_BYTES_OUT = 8'h21 {desc = "Output bytes written by inflate lane LANE.";};
  INF_SYMBOLS = 8'h22 {desc = "Literal/length symbols decoded by inflate lane LANE.";};
  INF_BLOCKS = 8'h23 {desc = "Deflate blocks decoded by inflate lane LANE.";};
  STALL = 8'h30 {desc = "Cycles that stage SUB of lane LANE holds valid data its consumer does
    not take: SUB 0 feeder, 1 match search, 2 match selector, 3 token buffer, 4 table builder,
    5 encoder and bit packer, 6 inflate decode, 7 copy engine. LANE counts compression lanes
    for SUB 0 to 5 and inflate lanes for SUB 6 and 7.";};
  AXI_RD_BEATS = 8'h40 {desc = "AXI4 read data beats accepted.";};
  AXI_WR_BEATS = 8'h41 {desc = "AXI4 write data beats accepted.";};
  AXI_RD_LAT_BIN = 8'h42 {desc = "AXI4 read bursts whose latency from AR to the first R beat is
    in bin SUB: bin 0 below 64 cycles, bin k from 1 to 6 from 2**(k+5) to 2**(k+6)-1 cycles,
    bin 7 4096 cycles or more.";};
  AXI_RD_ERRORS = 8'h43 {desc = "AXI4 read responses SLVERR or DECERR.";};
  AXI_WR_ERRORS = 8'h44 {desc = "AXI4 write responses SLVERR or DECERR.";};
};

enum amp_prio_class_e {
  PRIO_LOW = 1'b0 {desc = "Class 0: served when no queue of class 1 is ready.";};
  PRIO_HIGH = 1'b1 {desc = "Class 1: served before any queue of class 0.";};
};

enum amp_trig_kind_e {
  TRIG_NONE = 2'd0 {desc = "No trigger: the trace records continuously and never stops.";};
  TRIG_QUEUE = 2'd1 {desc = "Trigger on the first doorbell of queue VALUE[5:0].";};
  TRIG_JOB_ID = 2'd2 {desc = "Trigger on the dispatch of the job whose job_id bits 23:0 equal
    VALUE.";};
  TRIG_ERROR = 2'd3 {desc = "Trigger on the first completion with error code VALUE[7:0], or on
    any error when VALUE is 0.";};
};

enum amp_halt_mode_e {
  HALT_NONE = 2'd0 {desc = "No halt.";};
  HALT_JOB = 2'd1 {desc = "Halt before the next job is dispatched.";};
  HALT_BLOCK = 2'd2 {desc = "Halt every compression and inflate lane at its next Deflate block
    boundary.";};
};

enum amp_halt_where_e {
  WHERE_NONE = 2'd0 {desc = "Not halted.";};
  WHERE_JOB = 2'd1 {desc = "Halted at a job boundary.";};
  WHERE_BLOCK = 2'd2 {desc = "Halted at a block boundary.";};
};

enum amp_win_target_e {
  WIN_HASH = 3'd0 {desc = "Hash table of compression lane LANE.";};
  WIN_HIST = 3'd1 {desc = "Literal/length and distance histograms of compression lane LANE.";};
  WIN_CODES = 3'd2 {desc = "Code tables of compression lane LANE.";};
  WIN_INF_HIST = 3'd3 {desc = "Inflate history (32 KiB) of inflate lane LANE.";};
};

// ---------------------------------------------------------------------------------------------
// Field types
// ---------------------------------------------------------------------------------------------
// Software control, read back as written.
field ctl_f {sw = rw; hw = r;};
// Hardware status, read only.
field sts_f {sw = r; hw = w;};
// Sticky event bit: hardware sets it, software clears it by writing 1.
field w1c_f {sw = rw; hw = w; onwrite = woclr; hwset = true;};
// Command bit: a write of 1 starts an action for one cycle; reads return 0.
field cmd_f {sw = rw; hw = r; singlepulse = true;};

// ---------------------------------------------------------------------------------------------
// Global registers (register block)
// ---------------------------------------------------------------------------------------------
addrmap amp_global_regs {
  name = "Global registers";
  desc = "Identification, configuration, interrupt and cycle counter registers. Implemented by
    the register block.";
  default regwidth = 32;

  reg {
    desc = "Block identification, the ASCII characters AMPC. Implemented by the register block.";
    sts_f ID[31:0] = 32'h414d_5043;
  } ID @ 0x00;

  reg {
    desc = "Register map and feature version. Implemented by the register block.";
    sts_f MINOR[15:0] = 16'h0000;
    sts_f MAJOR[31:16] = 16'h0001;
  } VERSION @ 0x04;

  reg {
    desc = "Configuration, part 0. Implemented by the register block.";
    sts_f CMP_LANES[3:0] = 4;
    CMP_LANES->desc = "Match-search lanes (bring-up: 2).";
    sts_f INF_LANES[7:4] = 2;
    INF_LANES->desc = "Inflate lanes (bring-up: 1).";
    sts_f LANE_BYTES[15:8] = 8;
    LANE_BYTES->desc = "Input bytes per cycle of one match-search lane
      (bring-up: 4).";
    sts_f QUEUES[23:16] = 64;
    QUEUES->desc = "Job queues (bring-up: 4).";
    sts_f AXI_BYTES[31:24] = 32;
    AXI_BYTES->desc = "AXI4 manager data bytes per beat (bring-up: 16).";
  } CAPS0 @ 0x08;

  reg {
    desc = "Configuration, part 1. Implemented by the register block.";
    sts_f HASH_ENTRIES_LOG2[3:0] = 12;
    HASH_ENTRIES_LOG2->desc = "log2 of the hash table entries per lane
      (bring-up: 9).";
    sts_f HASH_BANKS_LOG2[7:4] = 4;
    HASH_BANKS_LOG2->desc = "log2 of the hash table banks per lane
      (bring-up: 2).";
    sts_f WINDOW_LOG2[11:8] = 15;
    WINDOW_LOG2->desc = "log2 of the compression window in bytes
      (bring-up: 12).";
    sts_f PERF_COUNTERS[23:16] = 48;
    PERF_COUNTERS->desc = "Performance counters (bring-up: 8).";
    sts_f TRACE_ENTRIES_LOG2[27:24] = 9;
    TRACE_ENTRIES_LOG2->desc = "log2 of the on-chip trace entries
      (bring-up: 8).";
  } CAPS1 @ 0x0C;

  reg {
    desc = "Block control. Implemented by the register block; the queue manager reads it.";
    ctl_f ENABLE[0:0] = 0;
    ENABLE->desc = "Dispatch enable. While clear the queue manager fetches no
      descriptor; jobs already dispatched complete.";
  } CTRL @ 0x10;

  reg {
    desc = "Block status. Implemented by the register block from the queue manager's and the
      debug unit's status.";
    sts_f BUSY[0:0] = 0;
    BUSY->desc = "A job is in flight or a descriptor is being fetched.";
    sts_f HALTED[1:1] = 0;
    HALTED->desc = "The debug unit holds the block halted (see DBG_STATUS).";
  } STATUS @ 0x14;

  reg {
    desc = "Wired interrupt causes, sticky. The interrupt output is high while a cause is set
      and not masked. Implemented by the register block; the queue manager and the
      performance unit report the events.";
    w1c_f JOB_ERR[0:0] = 0;
    JOB_ERR->desc = "A completion record with status error was written, or a queue's MSI write
      took an error response (its queue in IRQ_ERR_QUEUE; the queue continues).";
    w1c_f DESC_FAULT[1:1] = 0;
    DESC_FAULT->desc = "A descriptor fetch or completion write failed and its
      queue stopped (QSTATUS.FAULT).";
    w1c_f CNT_OVF[2:2] = 0;
    CNT_OVF->desc = "A performance counter wrapped (PERF_OVF).";
    w1c_f DB_OVF[3:3] = 0;
    DB_OVF->desc = "A doorbell was ignored because it moved the tail past the
      ring size (QSTATUS.DB_OVF).";
  } IRQ_STATUS @ 0x18;

  reg {
    desc = "Wired interrupt mask, one bit per IRQ_STATUS cause: 1 keeps the cause from the
      interrupt output. Implemented by the register block.";
    ctl_f JOB_ERR[0:0] = 1;
    ctl_f DESC_FAULT[1:1] = 1;
    ctl_f CNT_OVF[2:2] = 1;
    ctl_f DB_OVF[3:3] = 1;
  } IRQ_MASK @ 0x1C;

  reg {
    desc = "Queue of the first queue-related interrupt cause (JOB_ERR, DESC_FAULT, DB_OVF). It
      is captured when such a cause is set while none of the three is set, and held until all
      three are cleared. Implemented by the register block.";
    sts_f QUEUE[5:0] = 0;
    QUEUE->desc = "Queue index.";
    sts_f VALID[31:31] = 0;
    VALID->desc = "QUEUE holds a queue: one of the three causes is set.";
  } IRQ_ERR_QUEUE @ 0x20;

  reg {
    desc = "Free-running core cycle counter, bits 31:0. A read also latches bits 63:32 of the
      same count into CYCLE_HI. The completion stamps use the same counter. Implemented by the
      register block.";
    sts_f CNT[31:0] = 0;
    CNT->swacc = true;
  } CYCLE_LO @ 0x24;

  reg {
    desc = "Bits 63:32 of the cycle count latched by the last CYCLE_LO read. Implemented by the
      register block.";
    sts_f CNT[31:0] = 0;
  } CYCLE_HI @ 0x28;

  reg {
    desc = "AXI4 manager attributes: AxCACHE and AxPROT of every read (AR) and write (AW)
      burst. A new value applies from the next address that is not already waiting for its
      ready. The reset values are the integration guide's defaults: normal non-cacheable
      bufferable, unprivileged, secure, data. Implemented by the register block.";
    ctl_f ARCACHE[3:0] = 3;
    ARCACHE->desc = "ARCACHE of every read burst.";
    ctl_f AWCACHE[7:4] = 3;
    AWCACHE->desc = "AWCACHE of every write burst.";
    ctl_f ARPROT[10:8] = 0;
    ARPROT->desc = "ARPROT of every read burst.";
    ctl_f AWPROT[14:12] = 0;
    AWPROT->desc = "AWPROT of every write burst.";
  } AXI_ATTR @ 0x40;
};

// ---------------------------------------------------------------------------------------------
// Compression path
// ---------------------------------------------------------------------------------------------
addrmap amp_cmp_regs {
  name = "Compression path registers";
  desc = "Status of the match-search lanes. Implemented by the compression path.";
  default regwidth = 32;

  reg {
    desc = "Hash candidates of lane n dropped because of bank conflicts since reset; wraps at
      2**32. Lanes the configuration does not have answer SLVERR. Implemented by the
      compression path (match-search lane n).";
    sts_f CNT[31:0] = 0;
  } HASH_BANK_DROP[4] @ 0x00 += 0x4;
};

// ---------------------------------------------------------------------------------------------
// Inflate path
// ---------------------------------------------------------------------------------------------
addrmap amp_inf_regs {
  name = "Inflate path registers";
  desc = "Status of the inflate lanes. Implemented by the inflate path.";
  default regwidth = 32;

  reg {
    desc = "Status of inflate lane n. Lanes the configuration does not have answer SLVERR.
      Implemented by the inflate path (inflate lane n).";
    sts_f BUSY[0:0] = 0;
    BUSY->desc = "The lane holds a job.";
    sts_f LAST_ERR[15:8] = 0;
    LAST_ERR->desc = "Error code of the lane's last job that ended in error.";
  } INF_STATUS[2] @ 0x00 += 0x4;
};

// ---------------------------------------------------------------------------------------------
// Queue manager: 64 bytes per queue
// ---------------------------------------------------------------------------------------------
regfile amp_queue_regs {
  name = "Queue registers";
  desc = "Registers of one queue. Registers of queues the configuration does not have, and
    offsets 0x30 to 0x3C, answer SLVERR. Writes honour WSTRB per byte. Implemented by the queue
    manager.";
  default regwidth = 32;

  reg {
    desc = "Ring base address, bits 31:0; the ring is 64-byte aligned. Write only while the
      queue is disabled. Implemented by the queue manager.";
    field {sw = r; hw = na;} ZERO[5:0] = 0;
    ZERO->desc = "Reads 0: the ring is 64-byte aligned.";
    ctl_f ADDR[31:6] = 0;
  } RING_BASE_LO @ 0x00;

  reg {
    desc = "Ring base address, bits 47:32. Implemented by the queue manager.";
    ctl_f ADDR[15:0] = 0;
  } RING_BASE_HI @ 0x04;

  reg {
    desc = "Ring size: the ring holds 2**LOG2_ENTRIES descriptors of 64 bytes. Write only while
      the queue is disabled. Implemented by the queue manager.";
    ctl_f LOG2_ENTRIES[3:0] = 1;
    LOG2_ENTRIES->desc = "log2 of the ring entries, 1 to 15; a write of 0 stores 1.";
  } RING_SIZE @ 0x08;

  reg {
    desc = "Head index: the ring entry of the next descriptor the queue manager fetches.
      Implemented by the queue manager.";
    sts_f IDX[14:0] = 0;
  } QHEAD @ 0x0C;

  reg {
    desc = "Tail index, the doorbell: software writes the index one past its last posted
      descriptor. A write with index bits above the ring size, or one that would move the tail
      past the head, is ignored and sets QSTATUS.DB_OVF; doorbells are ignored while the queue
      drains or aborts. Implemented by the queue manager.";
    field {sw = rw; hw = r; swmod = true;} IDX[14:0] = 0;
  } QTAIL @ 0x10;

  reg {
    desc = "Queue control. Implemented by the queue manager.";
    ctl_f ENABLE[0:0] = 0;
    ENABLE->desc = "The queue takes doorbells and dispatches jobs.";
    ctl_f DRAIN[1:1] = 0;
    DRAIN->desc = "Finish the posted jobs and take no further doorbell (a doorbell written
      meanwhile is dropped and sets QSTATUS.DB_DROP); QSTATUS.DRAINED is set when the last one
      has completed.";
    cmd_f ABORT[2:2] = 0;
    ABORT->desc = "Write 1: end the queue's jobs in flight with error ABORTED and
      discard its fetched descriptors; QSTATUS.ABORTED is set when done. ENABLE takes the value
      of the same write (write it 0 to disable the queue).";
    field {sw = rw; hw = r; encode = amp_prio_class_e;} PRIO[8:8] = 0;
    PRIO->desc = "Priority class.";
    ctl_f WEIGHT[19:16] = 0;
    WEIGHT->desc = "Weight inside the class, in job dispatches per round (deficit round robin
      counted in descriptors); 0 counts as 1.";
  } QCTRL @ 0x14;

  reg {
    desc = "Queue status. Implemented by the queue manager.";
    sts_f BUSY[0:0] = 0;
    BUSY->desc = "A fetch of the queue is outstanding, a descriptor of the queue is in the
      cache, a completion write of the queue waits for its response, or an abort of the queue
      runs.";
    sts_f IDLE[1:1] = 1;
    IDLE->desc = "BUSY is clear and head equals tail.";
    sts_f DRAINED[2:2] = 0;
    DRAINED->desc = "DRAIN and IDLE are both set.";
    w1c_f ABORTED[3:3] = 0;
    ABORTED->desc = "An abort has finished. Sticky.";
    w1c_f FAULT[4:4] = 0;
    FAULT->desc = "A descriptor fetch failed or a completion record could not be written; the
      queue has stopped. Sticky.";
    w1c_f DB_OVF[5:5] = 0;
    DB_OVF->desc = "A doorbell was ignored (see QTAIL). Sticky.";
    w1c_f DB_DROP[6:6] = 0;
    DB_DROP->desc = "A doorbell that moved the tail was dropped because the queue was
      draining or aborting. Sticky.";
    sts_f SLOTS[12:8] = 0;
    SLOTS->desc = "Descriptor-cache slots the queue holds (reserved for its fetch or occupied),
      0 to the per-queue cap of 8.";
  } QSTATUS @ 0x18;

  reg {
    desc = "Message-signaled interrupt address, bits 31:0; 4-byte aligned. Implemented by the
      queue manager.";
    field {sw = r; hw = na;} ZERO[1:0] = 0;
    ZERO->desc = "Reads 0: the address is 4-byte aligned.";
    ctl_f ADDR[31:2] = 0;
  } MSI_ADDR_LO @ 0x1C;

  reg {
    desc = "Message-signaled interrupt address, bits 47:32. Implemented by the queue manager.";
    ctl_f ADDR[15:0] = 0;
  } MSI_ADDR_HI @ 0x20;

  reg {
    desc = "Message-signaled interrupt data: the 32-bit value written to the MSI address.
      Implemented by the queue manager.";
    ctl_f DATA[31:0] = 0;
  } MSI_DATA @ 0x24;

  reg {
    desc = "Message-signaled interrupt control. Implemented by the queue manager.";
    ctl_f ENABLE[0:0] = 0;
    ENABLE->desc = "Write the MSI after each completion record of a descriptor
      with flags.irq set.";
  } MSI_CTRL @ 0x28;

  reg {
    desc = "Completion records written for the queue (write response OKAY) since reset; wraps
      at 2**32. Implemented by the queue manager.";
    sts_f CNT[31:0] = 0;
  } QDONE_COUNT @ 0x2C;
};

addrmap amp_qm_regs {
  name = "Queue manager registers";
  desc = "64 queues of 64 bytes each. Implemented by the queue manager.";
  amp_queue_regs QUEUE[64] @ 0x000 += 0x40;
};

// ---------------------------------------------------------------------------------------------
// Performance counters (performance and debug unit)
// ---------------------------------------------------------------------------------------------
regfile amp_perf_cnt_regs {
  name = "Counter snapshot";
  desc = "Snapshot of one 64-bit counter. Implemented by the performance and debug unit.";
  default regwidth = 32;
  reg {
    desc = "Read: snapshot of counter n, bits 31:0. Write: loads bits 31:0 of the live counter
      and of the snapshot. Implemented by the performance and debug unit.";
    field {sw = rw; hw = rw;} CNT[31:0] = 0;
  } LO @ 0x0;
  reg {
    desc = "Read: snapshot of counter n, bits 63:32. Write: loads bits 63:32 of the live counter
      and of the snapshot. Implemented by the performance and debug unit.";
    field {sw = rw; hw = rw;} CNT[31:0] = 0;
  } HI @ 0x4;
};

addrmap amp_perf_regs {
  name = "Performance counters";
  desc = "48 64-bit event counters (bring-up: 8) with event select, snapshot and freeze.
    PERF_SEL and PERF_CNT of counters the configuration does not have answer SLVERR.
    Implemented by the performance and debug unit.";
  default regwidth = 32;

  reg {
    desc = "Counter control. Implemented by the performance and debug unit.";
    ctl_f ENABLE[0:0] = 0;
    ENABLE->desc = "Counters count their events.";
    cmd_f SNAPSHOT[1:1] = 0;
    SNAPSHOT->desc = "Write 1: copy every counter into its PERF_CNT
      snapshot in the same cycle.";
    ctl_f FREEZE[2:2] = 0;
    FREEZE->desc = "Counters hold their values.";
    cmd_f CLEAR[3:3] = 0;
    CLEAR->desc = "Write 1: set every counter to 0.";
  } PERF_CTRL @ 0x000;

  reg {
    desc = "Counter wrapped, one bit per counter: PERF_OVF[0] holds counters 0 to 31, PERF_OVF[1]
      counters 32 to 47 in bits 15:0. Any bit set raises IRQ_STATUS.CNT_OVF. Implemented by
      the performance and debug unit.";
    w1c_f OVF[31:0] = 0;
  } PERF_OVF[2] @ 0x004 += 0x4;

  reg {
    desc = "Event select of counter n; a write also sets the counter to 0. Implemented by the
      performance and debug unit.";
    field {sw = rw; hw = r; encode = amp_perf_event_e;} EVENT[7:0] = 0;
    EVENT->desc = "Event.";
    ctl_f LANE[11:8] = 0;
    LANE->desc = "Lane of a per-lane event: compression lane or inflate lane
      as the event says.";
    ctl_f SUB[15:12] = 0;
    SUB->desc = "Sub-select of an event: length bin, latency bin or stage.";
  } PERF_SEL[48] @ 0x100 += 0x4;

  amp_perf_cnt_regs PERF_CNT[48] @ 0x200 += 0x8;
};

// ---------------------------------------------------------------------------------------------
// Trace (performance and debug unit)
// ---------------------------------------------------------------------------------------------
addrmap amp_trace_regs {
  name = "Trace";
  desc = "Per-job trace records written to a ring in host memory, and the on-chip event trace
    of 512 64-bit entries (bring-up: 256). Implemented by the performance and debug unit.";
  default regwidth = 32;

  reg {
    desc = "Trace control. Implemented by the performance and debug unit.";
    ctl_f ENABLE[0:0] = 0;
    ENABLE->desc = "On-chip event trace records events; a write that sets it
      from 0 restarts the trace.";
    ctl_f RING_EN[1:1] = 0;
    RING_EN->desc = "Write one trace record per completed job to the trace
      ring in host memory.";
    ctl_f POST_DEPTH[25:16] = 0;
    POST_DEPTH->desc = "Entries the on-chip trace writes after the trigger
      entry before it stops; the entries before them are the pre-trigger depth. A value above
      the trace entries less one (511; bring-up: 255) acts as that value (clamped); it reads
      back as written.";
  } TRACE_CTRL @ 0x00;

  reg {
    desc = "On-chip event trace trigger. Implemented by the performance and debug unit.";
    field {sw = rw; hw = r; encode = amp_trig_kind_e;} KIND[1:0] = 0;
    KIND->desc = "Trigger
      kind.";
    ctl_f VALUE[31:8] = 0;
    VALUE->desc = "Queue index (low bits), job_id bits 23:0 (bits 31:24 in
      TRACE_TRIG_HI) or error code (low byte; 0 any error), as KIND says.";
  } TRACE_TRIG @ 0x04;

  reg {
    desc = "Trace ring base address, bits 31:0; 64-byte aligned. Implemented by the
      performance and debug unit.";
    field {sw = r; hw = na;} ZERO[5:0] = 0;
    ZERO->desc = "Reads 0.";
    ctl_f ADDR[31:6] = 0;
  } TRACE_RING_BASE_LO @ 0x08;

  reg {
    desc = "Trace ring base address, bits 47:32. Implemented by the performance and debug
      unit.";
    ctl_f ADDR[15:0] = 0;
  } TRACE_RING_BASE_HI @ 0x0C;

  reg {
    desc = "Trace ring size: 2**LOG2_ENTRIES records of 32 bytes. Implemented by the
      performance and debug unit.";
    ctl_f LOG2_ENTRIES[4:0] = 0;
  } TRACE_RING_SIZE @ 0x10;

  reg {
    desc = "Trace ring head: index of the next record the unit writes; wraps at the ring size.
      Implemented by the performance and debug unit.";
    sts_f IDX[15:0] = 0;
    sts_f DROPS[31:16] = 0;
    DROPS->desc = "Records dropped because the ring's write FIFO was full
      (saturates).";
  } TRACE_RING_HEAD @ 0x14;

  reg {
    desc = "Index of the on-chip trace entry that TRACE_RD_DATA_LO and _HI read. Implemented by
      the performance and debug unit.";
    ctl_f IDX[9:0] = 0;
  } TRACE_RD_IDX @ 0x18;

  reg {
    desc = "On-chip trace entry TRACE_RD_IDX, bits 31:0; the read also latches bits 63:32 into
      TRACE_RD_DATA_HI. Implemented by the performance and debug unit.";
    sts_f DATA[31:0] = 0;
    DATA->swacc = true;
  } TRACE_RD_DATA_LO @ 0x1C;

  reg {
    desc = "Bits 63:32 of the entry latched by the last TRACE_RD_DATA_LO read. Implemented by
      the performance and debug unit.";
    sts_f DATA[31:0] = 0;
  } TRACE_RD_DATA_HI @ 0x20;

  reg {
    desc = "On-chip trace status. Implemented by the performance and debug unit.";
    sts_f WR_IDX[9:0] = 0;
    WR_IDX->desc = "Index of the next entry the trace writes.";
    sts_f WRAPPED[16:16] = 0;
    WRAPPED->desc = "The trace has written every entry at least once.";
    sts_f TRIGGERED[17:17] = 0;
    TRIGGERED->desc = "The trigger has fired since ENABLE was set.";
    sts_f STOPPED[18:18] = 0;
    STOPPED->desc = "POST_DEPTH entries followed the trigger entry: the trace
      has stopped.";
    sts_f DROPS[31:24] = 0;
    DROPS->desc = "Events lost because their holding register was full
      (saturates).";
  } TRACE_STATUS @ 0x24;

  reg {
    desc = "On-chip event trace trigger, job ID bits 31:24: with KIND = TRIG_JOB_ID the whole
      32-bit job_id {JOB_ID_HI, TRACE_TRIG.VALUE} is compared. Implemented by the performance
      and debug unit.";
    ctl_f JOB_ID_HI[7:0] = 0;
    JOB_ID_HI->desc = "job_id bits 31:24 of the job-ID trigger.";
  } TRACE_TRIG_HI @ 0x28;
};

// ---------------------------------------------------------------------------------------------
// Debug: halt, step and the debug window (performance and debug unit)
// ---------------------------------------------------------------------------------------------
addrmap amp_dbg_regs {
  name = "Debug";
  desc = "Halt at a job or block boundary, single-block step, and reads of internal memories
    while halted. Implemented by the performance and debug unit.";
  default regwidth = 32;

  reg {
    desc = "Halt request. Implemented by the performance and debug unit.";
    field {sw = rw; hw = r; encode = amp_halt_mode_e;} MODE[1:0] = 0;
    MODE->desc = "Where to
      halt; HALT_NONE resumes.";
  } DBG_HALT @ 0x00;

  reg {
    desc = "Single step. Implemented by the performance and debug unit.";
    cmd_f STEP[0:0] = 0;
    STEP->desc = "Write 1 while halted: at a job boundary, dispatch one more
      job, then halt again; at a block boundary, run the next block of exactly one lane (the
      lowest-numbered lane that stands before a block of its job; with none, dispatch one
      job and run its first block), then halt again.";
  } DBG_STEP @ 0x04;

  reg {
    desc = "Halt status. Implemented by the performance and debug unit.";
    sts_f HALTED[0:0] = 0;
    HALTED->desc = "Every unit the halt mode names has stopped.";
    field {sw = r; hw = w; encode = amp_halt_where_e;} WHERE[2:1] = 0;
    WHERE->desc = "Where the
      block is halted.";
  } DBG_STATUS @ 0x08;

  reg {
    desc = "Debug window target. Implemented by the performance and debug unit.";
    field {sw = rw; hw = r; encode = amp_win_target_e;} TARGET[2:0] = 0;
    TARGET->desc = "Memory
      the window reads.";
    ctl_f LANE[11:8] = 0;
    LANE->desc = "Lane of the target.";
  } DBG_WIN_SEL @ 0x0C;

  reg {
    desc = "Debug window word address (32-bit words) inside the target. Implemented by the
      performance and debug unit.";
    ctl_f ADDR[23:0] = 0;
  } DBG_WIN_ADDR @ 0x10;

  reg {
    desc = "Word DBG_WIN_ADDR of the target. A read while not halted, or past the end of the
      target, answers SLVERR. Implemented by the performance and debug unit.";
    sts_f DATA[31:0] = 0;
  } DBG_WIN_DATA @ 0x14;
};

// ---------------------------------------------------------------------------------------------
// Top
// ---------------------------------------------------------------------------------------------
addrmap amp_cde_regs {
  name = "Amphora-CDE registers";
  desc = "AXI4-Lite register map of Amphora-CDE.";
  amp_global_regs GLOBAL @ 0x0000;
  amp_cmp_regs CMP @ 0x0100;
  amp_inf_regs INF @ 0x0200;
  amp_qm_regs QM @ 0x1000;
  amp_perf_regs PERF @ 0x2000;
  amp_trace_regs TRACE @ 0x2800;
  amp_dbg_regs DBG @ 0x3000;
};
