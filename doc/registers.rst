Registers
=========

Software reaches Amphora-CDE through a 32-bit AXI4-Lite subordinate port (``s_axil_*``) with a
16-bit byte address, clocked by ``reg_clk_i`` (200 MHz). The map is written in SystemRDL in
``rtl/regs/amp_cde_regs.rdl``; the register tables below, the C header ``sw/amp_cde_regs.h``,
the IP-XACT description ``rtl/regs/amp_cde_regs.xml`` (IEEE 1685-2014, component
``amp_cde_regs``, for SoC register tools) and the Python register dictionary
``dv/model/ampregs.py`` are generated from it by ``make regs`` (``rtl/regs/gen_regs_doc.py``,
using systemrdl-compiler, peakrdl-cheader and peakrdl-ipxact at the versions pinned in
``dv/requirements.txt``). The register block RTL is hand-written.

Regions
-------

=============== ============== ================================== ==============================
Region          Addresses      Contents                           Implemented by
=============== ============== ================================== ==============================
``GLOBAL``      0x0000-0x00FF  ID, VERSION, CAPS0/1, CTRL,        register block
                               STATUS, interrupt, cycle counter   (``amp_regs_global``)
``CMP``         0x0100-0x01FF  HASH_BANK_DROP per lane            compression path
``INF``         0x0200-0x02FF  INF_STATUS per lane                inflate path
(none)          0x0300-0x0FFF  unmapped: SLVERR                   register block (router)
``QM``          0x1000-0x1FFF  64 queues x 64 bytes               queue manager
``PERF``        0x2000-0x27FF  counter control, select, snapshot  performance and debug unit
``TRACE``       0x2800-0x2FFF  trace ring and on-chip trace       performance and debug unit
``DBG``         0x3000-0x3FFF  halt, step, debug window           performance and debug unit
(none)          0x4000-0xFFFF  unmapped: SLVERR                   register block (router)
=============== ============== ================================== ==============================

Queue ``q``'s registers start at ``0x1000 + 64 * q``. Each register's description in the
tables names its unit.

Access rules
------------

- Every register is 32 bits wide at a 4-byte aligned address. Address bits 1:0 and AxPROT are
  ignored; WSTRB selects the bytes a write changes.
- RO fields ignore writes; a write to a read-only register is answered OKAY and changes
  nothing. Reserved bits read 0 and should be written 0.
- W1C fields (IRQ_STATUS, QSTATUS.ABORTED, FAULT and DB_OVF, PERF_OVF) clear where a 1 is
  written. An event that sets a W1C bit in the cycle the bit is cleared leaves it set, so no
  event is lost.
- W1P fields (QCTRL.ABORT, PERF_CTRL.SNAPSHOT and CLEAR, DBG_STEP) start an action when written
  with 1 and read 0.
- 64-bit values split over two registers: reading CYCLE_LO latches the upper half of the same
  count into CYCLE_HI, and reading TRACE_RD_DATA_LO latches the upper half of the trace entry
  into TRACE_RD_DATA_HI. Read the low half first.
- QTAIL is the doorbell: each write hands the queue manager a new tail index
  (``doc/descriptors.rst``, *Rings and doorbells*).
- The map is the same in both configurations. Registers of lanes, queues or counters that a
  configuration does not have answer SLVERR (in the bring-up configuration queues 4 to 63,
  compression lanes 2 and 3, inflate lane 1 and counters 8 to 47). CAPS0 and CAPS1 give the
  configuration; the reset values in the tables are those of the server configuration and
  the field descriptions give the bring-up values.

Errors
------

An access is answered with SLVERR (BRESP or RRESP ``0b10``) when

- its address lies outside every region of the table above;
- its address lies inside a region but holds no register (for example 0x002C, or offsets 0x30
  to 0x3F of a queue), or belongs to a lane, queue or counter that the configuration does not
  have;
- the unit that owns the region does not answer within 256 core cycles (time-out), or still
  owes the answer to an earlier access of yours that timed out (below);
- the core clock domain was reset while the access was in flight (below);
- it reads DBG_WIN_DATA while the block is not halted, or past the end of the selected target.

A read answered with SLVERR returns 0; a write answered with SLVERR changes nothing. DECERR is
never returned.

Clock-domain crossing and ordering
----------------------------------

The AXI4-Lite subordinate (``amp_axil_sub``) takes AW and W in either order and AR into one
holding register each, and sends one access at a time, as write flag, address, data and
strobes, through a four-phase request/acknowledge handshake (``amp_sync_handshake``) to the
core clock domain (``clk_i``, 500 MHz). There the router (``amp_reg_router``) registers the
access, decodes its region and hands it to the unit's ``amp_csr_if`` port; the unit's answer
returns the same way and completes the B or R transfer. A read and a write that wait together
are served in turn. The subordinate chooses between a waiting read and a waiting write once and
copies the chosen access into a request register, which holds it unchanged until the crossing
has delivered it: the choice and the payload never change while the request waits.

Time-out. The router gives each unit port its own request register, held from the hand-over
until the unit answers. When a unit has not answered within 256 core cycles the access is
answered SLVERR, but the unit's request stays up; its late answer is dropped when it comes,
and until then every access routed to that unit is answered SLVERR at once without reaching
it. A late answer is therefore never taken as the answer to a later access. Other units are
served meanwhile.

Resets. ``rst_ni`` (core) and ``reg_rst_ni`` (register) may be asserted apart; the register
block guarantees that no access is performed twice and that every response belongs to its own
access:

- Core-domain reset while an access is in flight: the access is answered SLVERR (read data 0),
  answered once the core domain has left reset, and is not performed again after the reset. It
  may or may not have taken effect before the reset; the reset clears the core-domain
  registers anyway. An access handed to the crossing while the core domain is in reset is
  answered SLVERR in the same way.
- Register-domain reset while an access is in flight: the AXI4-Lite transfer is abandoned
  (the subordinate's channels reset); the access in the core domain, if it has started there,
  completes and its answer is dropped. The first access after the reset waits until that
  answer is in, then runs normally.
- Without a reset in flight, an access takes effect exactly once.
- AWREADY, WREADY and ARREADY are low while the register domain's synchronized reset is
  active, which ends 3 to 4 ``reg_clk_i`` cycles after ``reg_rst_ni`` rises (after a reset
  of both domains or of the register domain alone), so a transfer raised in those cycles
  waits and is then answered; no channel completes a handshake that the reset discards. A
  transfer taken while only the core domain is in reset is held and answered once the core
  domain has left reset (SLVERR, as above).

Observable: a test can reset either domain at any point of a register access and check that
the answer is the access's own (a read of a register just written returns the written value)
or SLVERR, and that no write is repeated (for example, ``QTAIL`` written once moves the tail
once, and a W1C write is not applied after the reset to a newly set bit).

Accesses therefore complete in the order they are served, one at a time: a write has taken
effect in its unit before its BVALID, and a later read sees it. With the clocks at 200 and
500 MHz a global register read or write takes about 10 register clock cycles from the request
to the response; other units add their answer time.

Interrupts and the cycle counter
--------------------------------

IRQ_STATUS collects the causes of the wired interrupt ``irq_o`` (level, core clock domain):
a completion with error status (set once the record's write response has returned, so the
record is in memory when the interrupt is seen), a descriptor-fetch or completion-write fault that stopped a
queue, a performance counter wrap, and an ignored doorbell. ``irq_o`` is high while a cause is
set and its IRQ_MASK bit is 0; every cause is masked after reset. IRQ_ERR_QUEUE names the queue
of the first queue-related cause. Completions themselves are signalled by each queue's
message-signaled write (MSI_ADDR, MSI_DATA, MSI_CTRL), not by ``irq_o``.

CYCLE_LO and CYCLE_HI read a free-running 64-bit count of core clock cycles from reset; the
queue manager stamps completion records with the lower 32 bits of the same counter.

AXI4 manager attributes
-----------------------

AXI_ATTR (``GLOBAL`` + 0x40, RW) sets AxCACHE and AxPROT of the AXI4 manager port: ARCACHE
(bits 3:0) and ARPROT (bits 10:8) on every AR, AWCACHE (bits 7:4) and AWPROT (bits 14:12) on
every AW, for all traffic (descriptors, sources, destinations, records, MSI and trace writes).
Reset value 0x0000_0033: AxCACHE ``0011`` (normal, non-cacheable, bufferable) and AxPROT
``000`` (unprivileged, secure, data), the defaults of ``doc/integration.rst``. Bits 7:0 take
WSTRB[0], bits 14:8 WSTRB[1]; bits 11, 15 and 31:16 are reserved (read 0). A write takes effect
on the AR (AW) channel in the second core cycle after it reaches the register block, at the
first cycle in which no address of that channel waits for its ready: an AR or AW already
presented keeps the attributes it was presented with until its handshake (AXI's rule that the
payload is stable while VALID is high). Observable: after a write of AXI_ATTR and its BRESP,
every AR and AW issued later carries the new values.

On-chip trace limits
--------------------

TRACE_CTRL.POST_DEPTH (10 bits) is clamped by the trace, not limited by the register: a value
above the trace size less one (511 server, 255 bring-up; CAPS1.TRACE_ENTRIES_LOG2) acts as that
value, so the trigger entry is never overwritten; TRACE_CTRL reads back the value written.
TRACE_TRIG_HI (``TRACE`` + 0x28, RW, bits 7:0) holds job_id bits 31:24 of the job-ID trigger,
which compares the whole job_id ``{TRACE_TRIG_HI.JOB_ID_HI, TRACE_TRIG.VALUE}``
(``doc/units/debug_perf.rst``, *On-chip event trace*).

Units and their registers
-------------------------

=============================== ==========================================================
Unit                            Registers
=============================== ==========================================================
Register block                  all of ``GLOBAL``; SLVERR for unmapped addresses and unit
                                time-outs
Compression path                HASH_BANK_DROP[0..3]
Inflate path                    INF_STATUS[0..1]
Queue manager                   RING_BASE_LO/HI, RING_SIZE, QHEAD, QTAIL, QCTRL, QSTATUS,
                                MSI_ADDR_LO/HI, MSI_DATA, MSI_CTRL, QDONE_COUNT per queue
Performance and debug unit      PERF_CTRL, PERF_OVF, PERF_SEL[n], PERF_CNT[n].LO/HI, all of
                                ``TRACE`` and ``DBG``
=============================== ==========================================================

While a unit is not built into the design, the router answers its region from the map:
registers read 0 and writes are accepted and dropped; addresses of the region that hold no
register still answer SLVERR. This answer does not depend on the configuration, so registers of
lanes, queues or counters that the configuration lacks read 0 there too.

Register tables
---------------

.. include:: registers_map.rst

Flat wrapper and synthesis
--------------------------

``amp_regs_flat`` is the register block with every unit present and flat ports: each unit
register port (``amp_csr_if``, host side) becomes ``cmp_csr_*``, ``inf_csr_*``, ``qm_csr_*``
and ``dbg_csr_*``; the AXI4-Lite subordinate and the core-domain ports keep the names of
``amp_regs``. Wires only. It has both clocks, so ``make synth SYNTH_TOP=amp_regs_flat`` times
it with the top's constraints (``syn/constraint.sdc``: 500 MHz core clock, 200 MHz register
clock, asynchronous, the crossing paths bounded to one core period) rather than
``syn/unit.sdc``. ``make synth SYNTH_TOP=amp_regs_flat CONFIG=1`` (bring-up configuration,
slow corner, 20% of each period as port delay): 2,765 cells, 732 flops, no macro; worst
setup slack +1,310.2 ps, total negative slack 0. ``CONFIG=0`` (server): 2,734 cells, 732
flops, no macro; worst setup slack +1,273.0 ps, total negative slack 0.

