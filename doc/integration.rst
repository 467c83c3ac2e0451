Integration guide
=================

Top level
---------

``amp_cde_top`` (``rtl/top/amp_cde_top.sv``) has one parameter, ``Config``: 0 for the server
configuration, 1 for bring-up (``doc/architecture.rst``, Configurations). File list:
``rtl/amp_cde.f`` (dependency order, paths relative to the repository root).

======================== ====== ===================================================================
Port group               Clock  Notes
======================== ====== ===================================================================
``clk_i``, ``rst_ni``    core   500 MHz core and AXI clock; active-low reset, synchronized inside
``reg_clk_i``,           reg    200 MHz register clock, asynchronous to ``clk_i``; its reset,
``reg_rst_ni``                  synchronized inside
``m_axi_*``              core   AXI4 manager: 256-bit data (128 in bring-up), 48-bit address,
                                6-bit IDs, INCR bursts of 1 to 8 beats that never cross 4 KiB,
                                up to 64 reads and 32 writes outstanding (8 and 4 in bring-up)
``s_axil_*``             reg    AXI4-Lite subordinate, 32-bit data, 16-bit byte address
``irq_o``                core   wired interrupt, active high, level: errors and counter overflow
======================== ====== ===================================================================

Port names follow the AMBA specifications, so that bus models and interconnect generators bind
them by prefix. The AXI4 manager issues ``AxCACHE = 0011`` (normal, bufferable, non-cacheable)
and ``AxPROT = 000`` out of reset, settable per channel through the AXI_ATTR register
(``doc/registers.rst``, *AXI4 manager attributes*), never locked or exclusive accesses, and
``AxSIZE`` of the full bus width.

Configurations
--------------

================================== ===================== =====================
                                   server (``Config=0``) bring-up (``Config=1``)
================================== ===================== =====================
compression lanes x bytes a cycle  4 x 8                 2 x 4
inflate lanes (32 KiB history)     2                     1
queues                             64                    4
AXI data width                     256                   128
reads / writes outstanding         64 / 32               8 / 4
AXI IDs                            6 bits                6 bits (IDs 0 to 7 used)
performance counters, trace        48, 512 entries       8, 256 entries
================================== ===================== =====================

``CAPS0`` and ``CAPS1`` (``doc/registers.rst``) report the configuration to software.

Clocks
------

Two clocks, asynchronous to each other, with no frequency or phase relation required:

* ``clk_i``, the core and AXI4 manager clock, 500 MHz. Every unit but the AXI4-Lite
  subordinate runs on it, and ``m_axi_*`` and ``irq_o`` are synchronous to it.
* ``reg_clk_i``, the register clock, 200 MHz. Only the AXI4-Lite subordinate
  (``amp_axil_sub``) and the source side of the register crossing run on it.

The block has no clock gate, clock divider or generated clock. Both clocks must run for a
reset to be released (the reset synchronizers count clock edges) and for a register access to
complete.

Clock-domain crossings
----------------------

Every signal between the two clocks goes through a cell of ``rtl/common``; there is no other
path between them:

================================ ================================== ===========================
Crossing                         Cell                               Timing
================================ ================================== ===========================
Register accesses, register to   ``amp_sync_handshake`` in          request and acknowledge
core and back (address, data,    ``amp_axil_sub``: a request level  levels: two-flop chains;
strobes, read data, response)    and an acknowledge level through   payloads: held in a source
                                 ``amp_sync_2ff``, payloads held in register, bounded by
                                 source registers                   ``set_max_delay`` (below)
Core reset                       ``amp_rst_sync`` on ``clk_i``,     asynchronous assertion,
                                 then one ``amp_rst_pipe`` (2       release after 2 + 2 edges
                                 flops) per unit
Register reset                   ``amp_rst_sync`` on ``reg_clk_i``, asynchronous assertion,
                                 then one ``amp_rst_pipe`` (1 flop) release after 2 + 1 edges
================================ ================================== ===========================

The chain register of every synchronizer is named ``sync_q`` (no other register of the design
is), and its process carries the ``keep`` attribute, so that synthesis neither merges nor
restructures the chains (``doc/units/common_cells.rst``). A CDC tool can take ``sync_q`` as
the synchronizer pattern.

Resets
------

Assert both resets together for at least 8 cycles of the slower clock. Either reset may also
be asserted alone: the register block neither replays nor mismatches a register access across
a reset of either domain (an access in flight is answered with its own response or SLVERR, and
is performed at most once; ``doc/registers.rst``, *Resets*). A core reset alone abandons the
running jobs as below; a register reset alone abandons only the AXI4-Lite transfer in flight.
The block holds its AXI4 manager idle (no valid asserted) while ``rst_ni`` is low and for the
cycles after it that the reset synchronizer and the reset stages take. A reset while jobs run abandons them: outstanding AXI
transactions must be completed or discarded by the interconnect's own reset.

Reset timing and distribution (``rtl/top/amp_cde_top.sv``, ``doc/units/common_cells.rst``):

* Each raw reset reaches one ``amp_rst_sync`` (two flops, asynchronous assertion, synchronous
  release). Its output goes only to the reset stages (``amp_rst_pipe``) of its domain, one
  stage per unit, so it drives a few flops and no unit hangs on it.
* Core domain: eight stages of two flops each, one for the register block's core side
  (whose crossing synchronizers take their reset from it), the queue manager, the
  compression path, the inflate path, the debug unit, the read DMA, the write DMA, and the
  top's own registers (AXI_ATTR's AxCACHE and AxPROT registers, the status blocks; the unit
  interfaces take this reset too, for their bound checkers only). Register domain: one
  stage of one flop for the AXI4-Lite subordinate and the source side of the crossing (a few
  hundred flops). No synchronizer chain (``sync_q``) takes its reset from another
  synchronizer's chain: the ``set_max_delay`` between ``sync_q`` flops (below) bounds only
  the stages of one chain.
* Assertion: a stage clears with the raw reset, asynchronously, as the synchronizer does, so
  every unit is in reset from the first clock edge after the raw reset falls, as before the
  stages were added; the AXI4 valids are also gated with the read and write DMAs' own reset.
* Release: a stage's data input is the synchronized reset, so release is synchronous. The
  core units leave reset 4 to 5 ``clk_i`` cycles after ``rst_ni`` rises (2 synchronizer edges,
  2 stage edges), all in the same cycle, since every core stage has the same depth; the
  register domain 3 to 4 ``reg_clk_i`` cycles after ``reg_rst_ni`` rises. Nothing in the
  design depends on units leaving reset in different cycles, and the equal depth keeps the
  same-cycle release that the units were verified with; no unit is claimed to tolerate a
  release skewed by a cycle against its neighbours.
* Timing: inside the domain each stage output is a synchronous data input of its unit's flops,
  timed as a data path at one core period from a flop that drives one unit only. Before
  placement the flow does not buffer that fanout, so the largest units' stage outputs can
  still show as long paths in ``make synth``'s pre-placement report; placement buffers them
  (``repair_design``), and the stage's second flop gives the net from the synchronizer to the
  unit a cycle of its own. The raw reset inputs need no timing relation to their clocks;
  their asynchronous paths end on the synchronizers' and stages' clear pins.

What was run: ``dv/tests/top/test_top_reset.py`` (reset under traffic, both configurations)
passed with the stages. The server top was not synthesized with them (``make synth`` of the
whole top was not run), so the removal of the reset path from the top's worst paths is not
measured.

Power-on sequence
-----------------

1. Start both clocks; hold ``rst_ni`` and ``reg_rst_ni`` low together for at least 8 cycles of
   the slower clock, then release them (in any order).
2. The hash tables sweep themselves for 256 core cycles (128 in bring-up) after reset; jobs
   posted meanwhile wait, nothing else needs to.
3. Read ``ID``, ``VERSION``, ``CAPS0`` and ``CAPS1`` (``doc/registers.rst``) to find the
   configuration. No wait is needed: an access raised before the register domain has left
   reset waits on its READY and is then answered.
4. Set ``AXI_ATTR`` if the system needs other AxCACHE or AxPROT values than ``0011`` and
   ``000``, ``IRQ_MASK`` for the wired interrupt, and ``CTRL.ENABLE``.
5. Set up each queue (below, *Software flow*, step 1) and enable it.

Register map
------------

The AXI4-Lite port decodes a 16-bit byte address into the regions of ``doc/registers.rst``:
global registers (0x0000), compression-path status (0x0100), inflate-path status (0x0200), 64
queues of 64 bytes (0x1000), performance counters (0x2000), trace (0x2800) and debug (0x3000);
an unmapped address, or a queue, lane or counter that the configuration does not have, answers
SLVERR. The map is the same in both configurations. The tables, the C header
``sw/amp_cde_regs.h`` and the IP-XACT description ``rtl/regs/amp_cde_regs.xml`` are generated
from one SystemRDL source (``make regs``).

Memory traffic
--------------

Everything the block reads or writes goes through ``m_axi``: descriptors, sources, gather lists,
destinations, completion records, MSI writes, trace records and context records. Read
responses may return in any order across IDs; the block reorders them. Limits: at most 64
reads and 32 writes outstanding (8 and 4 in bring-up), INCR bursts of 1 to 8 beats that never
cross a 4 KiB boundary, one ID per read burst in flight (a read ID is not reused before its
RLAST), one write ID per write requester (``awid`` is the requester's index, so B responses of
one ID return in issue order as AXI requires and may return in any order across IDs; ``bready``
is always high), ``AxSIZE`` the full bus width with
``WSTRB`` for partial beats. The block never issues a narrow, wrapping, fixed, locked or
exclusive access. ``RRESP`` or ``BRESP`` of
SLVERR or DECERR ends the affected job with a status (``doc/descriptors.rst``, error codes) and
the queue continues. After a destination write error the job's ``produced`` counts the bytes
before the first burst that took the error (bursts already issued after it may still be
written, and bytes past ``produced`` in the destination are undefined), and a decompress job
stops decoding at the response.

Interrupts
----------

Completions are signalled by message-signaled writes: after the completion record of a job
whose descriptor requests it, the block writes the queue's ``MSI_DATA`` (4 bytes) to its
``MSI_ADDR`` (``doc/registers.rst``). ``irq_o`` signals errors (job errors, descriptor-fetch
faults, doorbell overflows) and counter overflow; software reads ``IRQ_STATUS``, clears it by
writing ones, and masks causes in ``IRQ_MASK``.

An MSI write answered with SLVERR or DECERR does not stop its queue: the job's completion
record was written (and is counted in ``QDONE_COUNT``) before the MSI was issued, and the
queue continues with its next job. The lost MSI is reported on ``irq_o`` as
``IRQ_STATUS.JOB_ERR`` with ``IRQ_ERR_QUEUE`` naming the queue; ``QSTATUS.FAULT`` stays 0.
Software that sees ``JOB_ERR`` reads the queue's completion records (flags byte, bit 7)
rather than waiting for the MSI; the block does not write the failed MSI again. A failed
completion-record write, by contrast, faults the queue (``QSTATUS.FAULT``,
``IRQ_STATUS.DESC_FAULT``; no MSI) until software clears the fault; that record is not written
again; after the clear the queue goes on with its next job.

Software flow
-------------

1. Allocate a ring of ``2**n`` 64-byte descriptors per queue; write ``RING_BASE`` and
   ``RING_SIZE``; set ``MSI_ADDR``, ``MSI_DATA`` and ``MSI_CTRL``; enable the queue in ``QCTRL``.
2. For each job: fill a descriptor at the tail index, advance the tail, write it to ``QTAIL``.
3. Wait for the MSI or poll the completion record's flags byte (bit 7 set by the block).
4. To stop a queue: ``QCTRL.drain`` (finish what was posted) or ``QCTRL.abort`` (end it now);
   ``QSTATUS`` reports drained or aborted.

``sw/amp_cde.h`` and ``sw/amp_cde.c`` implement these steps, and descriptors of every job
type, gather lists, stateful streams, the counters, the trace and the debug registers, over
platform hooks (``struct amp_cde_bus``: register reads and writes, device-memory reads and
writes, a wait); ``amp_cde_mmio_bus()`` gives the hooks of a memory-mapped window with memory
coherent with the block. ``sw/amp_cde_regs.h`` is generated from the register description,
and so is ``rtl/regs/amp_cde_regs.xml``, the map in IP-XACT (IEEE 1685-2014) for SoC register
tools (``make regs``, ``doc/registers.rst``).
``make test`` compiles the driver with ``-std=c11 -Wall -Wextra -Werror`` and runs it against
the simulated block (``test_top_driver``).

Synthesis
---------

``syn/`` holds the constraints (``constraint.sdc``: 20% of the period of input and output delay
on every port) and the flow settings (``config.mk``) for the stock OpenROAD flow on ASAP7.
``make synth SYNTH_TOP=<module> CONFIG=<0|1>`` synthesizes and reports pre-placement timing;
``make pnr`` runs the bring-up configuration to a routed design unit by unit, each run from
scratch, and fails if the flow fails on a unit or a unit's metrics from that run show a router
DRC violation or negative slack, or are missing. ``constraint.sdc`` declares no clock groups:
it bounds every path between the two clocks by ``set_max_delay -ignore_clock_latency`` (one
core period; hold is not checked across them). An SoC constraint must keep that bound (the
crossing's held payloads rely on it) and must not put the two clocks in asynchronous clock
groups. The synchronizer flops are found by name (the chain register of ``amp_sync_2ff`` and
``amp_rst_sync`` is ``sync_q``, a name no other register uses) and the path between two stages
of a chain is bounded to 20% of the core period. RAMs larger than
4,096 bits map to the ASAP7 memory macros through ``amp_ram_1p`` and ``amp_ram_2p`` when
``AMP_ASAP7_MACROS`` is defined, as the flow settings do; a simulation of that mapping takes
the macro models in ``dv/models/amp_macro_models.f`` (``doc/units/common_cells.rst``).

Cells, flops and macros
-----------------------

The server configuration's last whole synthesis (``make synth SYNTH_TOP=amp_cde_top CONFIG=0``
with ``SYNTH_HIERARCHICAL=1`` in the environment, before placement, about 2 hours 20 minutes on
8 cores) per unit instance, standard cells and macros counted apart (``rf`` is
``fakeregfile_``, ``ram`` is ``fakeram7_``; area includes the macros). It was run on the RTL of
the release before this one, with the server match lane's output FIFO in RAM; the units changed
since (the Huffman table builder, the inflate lane, the Zstandard decoder, the output hold, the
read DMA, the debug unit, the reset stages) have their own figures in their unit pages, or
none where their synthesis did not finish (``doc/known_issues.rst``, "Timing and layout").

================================== ========= ======= ======== ====================================
Unit (each instance)               Cells     Flops   um2      Macros
================================== ========= ======= ======== ====================================
queue manager                         91,189  13,954   14,633 2 rf128x64, 16 rf32x46, 2 rf64x64
read DMA                             188,805  29,400   30,329 16 rf128x64
write DMA                            147,577  24,454   22,957 10 rf128x64
register block                         2,973     783      494 none
debug unit                           143,401  12,081   17,659 4 rf128x64
segment scheduler, job layer          30,196   3,878    4,061 none
Huffman table builder                207,603  30,411   33,478 19 rf128x64
match-search lane (x4)               138,326  13,733   52,677 128 rf128x64, 5 rf32x46
token buffer (x4)                     57,328   8,725   56,313 16 ram256x256, 16 rf128x64
encoder (x4)                         109,056  11,796   15,583 8 rf128x64
feeder (x4)                           23,738   1,925    3,213 none
gather translator, compress (x4)      42,256   5,352    5,515 none
gather job table, compress            19,696   1,112    2,161 none
compress path glue                     5,612     252      625 none
inflate lane, copy engine (x2)       166,872  14,790   33,221 8 ram256x32, 32 rf128x64, 6 rf32x46, 4 rf64x64
gather translator, inflate (x2)       21,128   2,676    2,757 none
gather job table, inflate              9,205   1,082    1,121 none
top glue, reset synchronizers          1,924     398      287 none
whole top                          2,705,981 318,861  732,949 861
================================== ========= ======= ======== ====================================

RAM macros of that run by type: 723 ``fakeregfile_128x64``, 64 ``fakeram7_256x256``, 48
``fakeregfile_32x46``, 16 ``fakeram7_256x32``, 10 ``fakeregfile_64x64`` (861; design aim 800).
This release adds, counted from the RAM wrapper's shape rule and not from a synthesis report:
the output holds (16 ``fakeram7_256x256`` a compression lane in the server configuration, 64 in
all) and the Zstandard block decoder (68 macros an inflate lane, from the lane's synthesis:
32 ``fakeram7_2048x39`` for its block and literal RAMs, 16 ``fakeregfile_128x64`` for the four
Huffman table copies, 20 ``fakeram7_64x21`` for the sequence tables;
``doc/units/zstd_decoder.rst``).

The bring-up configuration as a whole (``make synth SYNTH_TOP=amp_cde_top CONFIG=1`` with
``SYNTH_HIERARCHICAL=1``, before placement), on this release's tree before its last changes
(the Zstandard executor's split into two modules, the failed-move record fix), per unit
instance:

================================== ========= ======= ====================================
Unit (each instance)               Cells     Flops   Macros
================================== ========= ======= ====================================
inflate lane, copy engine,           446,448  29,856 50 rf128x64, 32 ram2048x39, 20
Zstandard decoder (x1)                               ram64x21, 8 ram256x32, 2 rf64x64
Huffman table builder                 91,573  13,077 18 rf128x64, 20 rf32x46
write DMA                             70,219  12,456 3 rf128x64
encoder (x2)                          65,319   8,191 4 rf128x64
queue manager (six parts)             58,883  11,950 12 rf32x46
segment scheduler, job table          48,495   6,162 none
match-search lane (x2)                43,619   6,550 16 rf128x64
debug unit                            36,672   5,835 2 rf128x64
token buffer (x2)                     35,631   5,700 8 rf128x64, 4 ram256x256
read DMA                              31,993   5,896 2 rf64x64
gather translator, compress (x4)      11,434   1,556 none
gather translator, inflate (x1)       11,266   1,556 none
gather job table, compress            12,490   1,092 none
gather job table, inflate              7,610   1,077 none
feeder (x2)                            7,335     802 none
output hold (x2)                       3,869     656 16 ram256x32
register block                         2,983     797 none
whole top                          1,186,217 141,259 265 (337,137 um2)
================================== ========= ======= ====================================

Its worst setup slack is -441.7 ps, on the Zstandard decoder's forward-window advance
(``doc/known_issues.rst``, "Timing and layout"); that cycle has since been cut by registers
and the block decoder alone, synthesized hierarchically, meets 2 ns
(``doc/units/zstd_decoder.rst``, "Hierarchical synthesis of the block decoder"); the top has
not been synthesized again. Every unit past 40,000 cells is past what
this machine lays out alone; ``make pnr``'s results per unit are in ``doc/known_issues.rst``
(this release: the register block, the gather job table and the gather translator routed
with no DRC violation and positive setup and hold slack).
