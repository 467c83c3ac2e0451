Common cells
============

The common cells in ``rtl/common/`` are the design's shared FIFOs, pipeline registers,
arbiters, credit counters, clock-domain and reset crossings, RAMs and clock gates. Every clock or
reset crossing, RAM and clock gate of the design is one of them; units also keep queues,
selects and counters of their own in their logic where no common cell fits (for example the
queue manager's per-queue doorbell-record FIFOs, held in a RAM). Units instantiate the common
cells by name with named port connections. The file list is
``rtl/common/amp_common.f``; the bound checkers are listed in ``dv/assertions/amp_common_chk.f``
and bound by module name from ``dv/assertions/amp_common_bind.sv``.

Conventions
-----------

* Clock ``clk_i``; synchronous active-low reset ``rst_ni``. The only asynchronous resets are
  the raw reset inputs of ``amp_rst_sync`` and ``amp_rst_pipe``.
* Valid/ready channels: a transfer happens in a cycle where valid and ready are both high.
  A producer keeps valid high and the payload stable until the transfer; the checkers assert
  this on both sides of every cell.
* Control state is reset; storage (FIFO entries, RAM words, payload registers) is not.
* Parameters are checked at elaboration; an illegal value stops elaboration with ``$fatal``.

Summary
-------

.. list-table::
   :header-rows: 1
   :widths: 22 30 48

   * - Cell
     - Parameters
     - Function and latency
   * - ``amp_fifo_sync``
     - ``Width`` (8), ``Depth`` (4, any value >= 1)
     - Flop FIFO, first-word fall-through. Write to read port: 1 cycle. One write and one read
       per cycle at every level.
   * - ``amp_fifo_ram``
     - ``Width`` (32), ``Depth`` (256, >= 2)
     - FIFO in an ``amp_ram_2p`` with a two-entry output buffer. Write to read port: 3 cycles.
       One write and one read per cycle at every level.
   * - ``amp_reg_slice``
     - ``Width`` (8)
     - Pipeline register with skid buffer; all outputs registered. 1 cycle; full throughput.
   * - ``amp_arb_rr``
     - ``N`` (4)
     - Round-robin arbiter; grant combinational, pointer moves on accept.
   * - ``amp_credit_cnt``
     - ``MaxCredits`` (8)
     - Credit counter, starts full. Count registered (1 cycle).
   * - ``amp_sync_2ff``
     - ``Width`` (1), ``Stages`` (2)
     - Per-bit flop synchronizer. ``Stages`` to ``Stages`` + 1 destination cycles.
   * - ``amp_sync_handshake``
     - ``ReqWidth`` (32), ``RspWidth`` (32)
     - Four-phase request/response crossing, one transfer at a time.
   * - ``amp_rst_sync``
     - ``Stages`` (2)
     - Reset synchronizer: asynchronous assertion, synchronous deassertion after ``Stages``
       cycles.
   * - ``amp_rst_pipe``
     - ``Stages`` (2, >= 1)
     - Reset stage of one unit behind ``amp_rst_sync``: asynchronous assertion with the raw
       reset, release ``Stages`` cycles after the synchronized reset.
   * - ``amp_ram_1p``
     - ``Words`` (256), ``DataW`` (32)
     - One read/write port RAM, read latency 1.
   * - ``amp_ram_2p``
     - ``Words`` (64), ``DataW`` (32)
     - One read and one write port, one clock, read latency 1.
   * - ``amp_clk_gate``
     - none
     - Integrated clock gate with scan enable.

Ports
-----

Widths: ``LevelW = $clog2(Depth+1)``, ``IdxW = $clog2(N)`` (1 when ``N`` is 1),
``AddrW = $clog2(Words)`` (1 when ``Words`` is 1), ``CountW = $clog2(MaxCredits+1)``.

``amp_fifo_sync`` and ``amp_fifo_ram`` (same ports)
   ``clk_i``, ``rst_ni``; write ``wr_valid_i``, ``wr_ready_o``, ``wr_data_i[Width]``; read
   ``rd_valid_o``, ``rd_ready_i``, ``rd_data_o[Width]``; status ``level_o[LevelW]``
   (registered count of entries held).

   ``wr_ready_o`` is high below ``Depth`` entries, and at ``Depth`` entries in a cycle where a
   read happens. This keeps one transfer per cycle on each side, including ``Depth`` = 1, at
   the cost of a combinational path from ``rd_ready_i`` to ``wr_ready_o``; an
   ``amp_reg_slice`` breaks it where it is too long. ``amp_fifo_sync`` keeps its entries in
   flops and suits small FIFOs (up to a few hundred bits); deep FIFOs use ``amp_fifo_ram``.
   ``amp_fifo_ram`` starts a RAM read whenever the RAM holds an entry and the output buffer,
   counting the read in flight, will have room; it never reads the entry written in the same
   cycle.

``amp_reg_slice``
   ``clk_i``, ``rst_ni``; input ``in_valid_i``, ``in_ready_o``, ``in_data_i[Width]``; output
   ``out_valid_o``, ``out_ready_i``, ``out_data_o[Width]``. ``in_ready_o`` is the inverse of the
   skid-register valid flag; the skid register takes the word accepted in the cycle the
   output stalls. Holds at most two words.

``amp_arb_rr``
   ``clk_i``, ``rst_ni``, ``req_i[N]``, ``grant_o[N]`` (one-hot), ``grant_idx_o[IdxW]``,
   ``grant_valid_o`` (any request), ``accept_i`` (the granted request was taken this cycle).
   The registered priority pointer is a thermometer mask; the grant is the lowest request at
   or above the pointer, otherwise the lowest request. One parallel-prefix OR network of
   log2(2N) levels over the vector {all requests, masked requests} finds it: the lowest set
   bit lies in the lower half whenever a masked request exists. The grant path therefore grows
   with log2(N), not N (intended up to ``N`` = 64 in one 2 ns cycle). On ``accept_i`` the mask
   moves strictly above the granted index. A grant may change while not accepted. A requester
   holding its request waits for at most ``N`` - 1 accepted grants to others, and no smaller
   bound holds: with all ``N`` requesting, the requester just before the pointer waits
   exactly ``N`` - 1 (the bound is proved, and a cover reaches it).

``amp_credit_cnt``
   ``clk_i``, ``rst_ni``, ``take_i`` (consume one), ``give_i`` (return one), ``avail_o``
   (count > 0), ``count_o[CountW]``. Reset value ``MaxCredits``. Take and give together leave
   the count unchanged. A take with no credit or a give with all credits present is a protocol
   error (asserted by the checker); the counter saturates.

``amp_sync_2ff``
   ``clk_i``, ``rst_ni`` (destination domain), ``d_i[Width]``, ``q_o[Width]`` (reset 0).
   Each bit is synchronized on its own: only for single bits, Gray-coded buses, or
   quasi-static buses read after a synchronized qualifier. ``d_i`` comes straight from a flop.

``amp_sync_handshake``
   Source: ``src_clk_i``, ``src_rst_ni``, ``src_req_valid_i``, ``src_req_ready_o``,
   ``src_req_data_i[ReqWidth]``, ``src_rsp_valid_o`` (one-cycle pulse),
   ``src_rsp_data_o[RspWidth]``, ``src_rsp_abort_o`` (with the pulse). Destination:
   ``dst_clk_i``, ``dst_rst_ni``, ``dst_req_valid_o`` (held until ``dst_rsp_valid_i``, except
   after a source reset), ``dst_req_data_o[ReqWidth]``, ``dst_rsp_valid_i`` (one-cycle, once per
   request presented), ``dst_rsp_data_i[RspWidth]``.
   The request level and the acknowledge level each cross through an ``amp_sync_2ff``. The
   payloads cross as plain register outputs: each payload register is written before its
   control flop changes and held until the other side has seen the change through two flops.
   The timing constraints must bound those paths by a maximum delay below two destination
   cycles.
   Latency: 2 to 3 destination cycles to ``dst_req_valid_o``; 3 to 4 source cycles from
   ``dst_rsp_valid_i`` to ``src_rsp_valid_o``; 2 to 3 cycles per side to return to zero
   before the next request is accepted.
   Resets apart: each side waits 3 cycles after its reset for the synchronizers to refill.
   The destination presents no request that is already high when it leaves reset: it answers
   it with ``src_rsp_abort_o`` (response data 0), so a destination reset never replays a
   request. A source reset makes the source wait for the acknowledge to fall before its first
   request; a request that falls while the consumer holds it (source reset) is orphaned: its
   answer is dropped and no request is presented until it has come. So every response is its
   own request's, or an abort.

``amp_rst_sync``
   ``clk_i``, ``rst_ni`` (raw, asynchronous), ``rst_no`` (synchronized). ``rst_no`` falls
   with ``rst_ni`` without a clock and rises ``Stages`` clock edges after ``rst_ni`` rises.
   This is the only cell with an asynchronous reset.

``amp_rst_pipe``
   ``clk_i``, ``rst_ni`` (raw, asynchronous), ``sync_rst_ni`` (the domain's ``amp_rst_sync``
   output), ``rst_no`` (one unit's reset). ``rst_no`` falls with ``rst_ni`` without a clock
   and rises ``Stages`` clock edges after ``sync_rst_ni`` rises. The register is ``pipe_q``
   (not ``sync_q``: the paths into and out of it are timed at one period), and its process
   carries ``keep``, so that synthesis does not merge the stages of different units, which
   have the same inputs. ``doc/integration.rst`` (*Resets*) gives the distribution.

Synchronizer chains in synthesis. The chain register of ``amp_sync_2ff`` and ``amp_rst_sync``
is ``sync_q``, a name no other register uses, which the timing constraints match; its process
carries the ``keep`` attribute, so that synthesis neither merges two chains that sample the
same signal nor moves logic into a chain (checked with Yosys: two such chains stay four flops
with it and become two without it).

``amp_ram_1p``
   ``clk_i``, ``req_i``, ``we_i``, ``addr_i[AddrW]``, ``wdata_i[DataW]``, ``rdata_o[DataW]``.
   ``req_i`` with ``we_i`` writes; ``req_i`` without ``we_i`` reads; ``rdata_o`` shows the read
   word in the next cycle and holds it until the next read.

``amp_ram_2p``
   ``clk_i``; read ``rd_en_i``, ``rd_addr_i[AddrW]``, ``rd_data_o[DataW]``; write ``wr_en_i``,
   ``wr_addr_i[AddrW]``, ``wr_data_i[DataW]``. Read latency 1; ``rd_data_o`` holds while
   ``rd_en_i`` is low. A read of the address written in the same cycle is undefined: the
   behavioural array returns the old word, the macros' views state nothing, and the macro
   models return an unknown word (see below). A user never depends on that word: it does not
   read the address being written, or it discards or replaces (forwards) the word read.

``amp_clk_gate``
   ``clk_i``, ``en_i``, ``test_en_i``, ``clk_o``. The enable (``en_i`` or ``test_en_i``) is
   latched while ``clk_i`` is low. With ``AMP_ASAP7_CELLS`` defined the cell is the ASAP7
   ``ICGx1_ASAP7_75t_R`` (pins ``CLK``, ``ENA``, ``SE``, ``GCLK``); otherwise a behavioural
   latch and AND gate, the only intended latch in the design.

RAM-to-macro mapping
--------------------

Without the ``AMP_ASAP7_MACROS`` define (simulation, lint, elaboration) both RAM wrappers are a
behavioural array with a registered read. With the define:

* An array of at most 4,096 bits (``Words`` x ``DataW``) stays a behavioural array, which
  synthesis maps to flops.
* A larger ``amp_ram_1p`` is tiled from the one-port ASAP7 macros ``fakeram7_256x256``,
  ``fakeram7_64x256``, ``fakeram7_2048x39``, ``fakeram7_256x32``, ``fakeram7_256x34``,
  ``fakeram7_128x64``, ``fakeram7_64x21``, ``fakeram7_64x25`` and ``fakeram7_64x28`` (pins
  ``clk``, ``ce_in``, ``we_in``, ``addr_in``, ``wd_in``, ``rd_out``).
* A larger ``amp_ram_2p`` is tiled from the one-read one-write macros ``fakeregfile_128x64``,
  ``fakeregfile_64x64`` and ``fakeregfile_32x46`` (pins ``rclk``, ``ren_in``, ``raddr_in``,
  ``rdata_out``, ``wclk``, ``wen_in``, ``waddr_in``, ``wdata_in``, ``wmask_in``; the write mask
  is tied to all ones). The one-port macros cannot serve a read and a write in one cycle.
* Choice of macro: a constant function computes, for each macro shape, the number of tiles,
  ceil(``Words`` / depth) x ceil(``DataW`` / width), and the total macro area from the
  Liberty area of the macro. Among the shapes needing at most 64 tiles it picks the least total
  area, then the fewest tiles, then the first in the list above. When no shape fits in 64
  tiles, elaboration stops with ``$fatal`` and a message asking for banking.
* Tiling: width tiles sit side by side (the last one padded); depth tiles are selected by the
  address bits above the tile address, and only the selected row is enabled. A registered row
  index steers the output multiplexer, and a capture register holds the read word after the
  read cycle, so the read-data behaviour is the same as the behavioural model.

Examples of the rule, from the elaboration runs: ``amp_ram_1p`` 2048 x 128 maps to 32
``fakeram7_256x32``; 300 x 40 to 10 ``fakeram7_64x21``; 32768 x 8 to 16 ``fakeram7_2048x39``;
``amp_ram_2p`` 512 x 70 to 8 ``fakeregfile_128x64``; ``amp_fifo_ram`` 512 x 64 to 4
``fakeregfile_128x64``.

The flow's synthesis (``make synth``) names every macro that the wrappers instantiate by default,
read from the wrappers' instances in ``syn/Makefile``; ``MACROS=...`` overrides the list, and
an unused macro costs nothing.

Simulation of the macro branch
------------------------------

``dv/models/`` holds one behavioural model per macro that the wrappers instantiate, written
from the pin lists and timing arcs of the macros' LEF and Liberty views (the platform's
Verilog views are not used), with the file list ``dv/models/amp_macro_models.f``. They are
simulation only: they are in no RTL file list, are not linted with the RTL (only Verible
formats and parses them), and never reach synthesis, which takes the LEF and Liberty views.
Each macro module (``fakeram7_256x32``, ``fakeregfile_128x64``, ...) has the macro's pins and
instantiates one of two models:

* ``amp_macro_1p_model`` (the ``fakeram7`` macros): every input is timed to the rising edge of
  ``clk`` and ``rd_out`` is launched from it. ``ce_in`` with ``we_in`` writes ``wd_in``;
  ``ce_in`` without ``we_in`` reads. ``rd_out`` carries the read word for one cycle.
* ``amp_macro_2p_model`` (the ``fakeregfile`` macros): the write inputs are timed to ``wclk``,
  the read inputs to ``rclk``, ``rdata_out`` is launched from ``rclk``. ``wen_in`` writes the
  bits of ``wdata_in`` that ``wmask_in`` selects; ``ren_in`` reads. ``rdata_out`` carries the
  read word for one cycle.

What the views leave open the models make unknown, so that a design that depends on it fails
in simulation: a read of the word written at the same edge (read-during-write) returns an
unknown word, neither the old nor the new one; after an edge with no read (and, in the one-port
macro, after a write) the read data changes to an unknown word, so nothing may rely on the
macro holding its output or writing through; the contents start unknown. An unknown word is
random under Verilator (two-state, a fresh value from ``$urandom`` each time) and X in a
four-state simulator. The two-port model takes ``rclk`` and ``wclk`` to be one clock, as
``amp_ram_2p`` connects them: a read collides when the write inputs present at its ``rclk``
edge (``wen_in``, ``waddr_in``) name its word; sampling those inputs rather than ``wclk``
keeps the check free of races between the two clock pins. The models compile in Verilator and
in Icarus; the wrappers' macro branch does not compile in Icarus, which takes no variable index
into the packed array of row outputs, and is simulated in Verilator.

Running the tests on the macro branch: the unit-bench runner (``dv/tests/unit/unit_sim.py``)
and the top-level harness (``dv/tests/top/amp_sim.py``) build with ``+define+AMP_ASAP7_MACROS``
and the model list when the environment sets ``AMP_MACROS=1`` (build folders end in
``_macros``), for example::

   AMP_MACROS=1 AMP_BUILD=$(pwd)/build/test build/venv/bin/python -m pytest \
       dv/tests/unit/test_match_lane.py -n 2

Without it every test builds the behavioural arrays. ``make test`` runs, on the
macro branch in both configurations, the match-lane unit tests
(``dv/tests/unit/test_match_lane_macros.py``, the four test modules of ``test_match_lane`` on
its seeds) and ``dv/tests/top/test_top_macros.py`` (the zlib, fixed-Huffman, level-default
compress jobs of ``test_top_compress`` and the static-block inflate sets ``basic`` and
``copies`` of ``test_top_inflate``). All 14 passed with the models above (8 unit, 6
top-level); the lane's throughput figures on the macro branch are those of the behavioural
branch (2,048 cycles for 16,384 bytes, server; 2,048 for 8,192, bring-up).

Checkers and proofs
-------------------

Checker modules in ``dv/assertions/`` (inputs only, concurrent SVA, ``disable iff`` on the
reset and on an armed flag set by the first reset seen):

* ``amp_fifo_sync_chk``, ``amp_fifo_ram_chk``: valid held and data stable on both ports, level
  bound and level against a reference count, ready and valid against the level, and every word
  read equal to the head of a scoreboard of the words written (no word lost, duplicated or
  changed); for ``amp_fifo_ram`` also the prefetch latency.
* ``amp_reg_slice_chk``: the same for the slice, with an occupancy of at most two words.
* ``amp_arb_rr_chk``: grant one-hot and only to a requester, index and valid consistent with
  the grant, accept only with a grant; the grant equal to that of a reference pointer (index 0
  after reset, moved to the index after each accepted grant, wrapping, and by nothing else),
  that is the first requester at or after the pointer, else the lowest; the priority mask
  equal to the thermometer of that pointer (bound on the arbiter's ``mask_q``); the accepted
  requester not granted next cycle while another requests; a requester holding its request
  waits for at most ``N`` - 1 accepted grants to others, with the lemma that this count plus
  the pointer's distance to the requester never exceeds ``N`` - 1. Covers: the wait of
  ``N`` - 1 reached by requesters 0 and ``N`` - 1 (the bound is exact), a grant that moves
  while not accepted, an accept of index ``N`` - 1.
* ``amp_credit_cnt_chk``: no take when empty, no give when full, count bound, ``avail_o``
  against the count, count against a reference count that starts full. Covers: empty; full
  again after empty; a take and a give in one cycle.
* ``amp_sync_handshake_chk``: request held until accepted, one transfer outstanding, one
  response pulse per request, a response without abort equal to the destination's answer to
  that same request, destination request held until the response (unless the source has
  reset), the destination request data equal to the latest accepted source data, and no
  request presented twice, across resets of either side alone (the request numbers linking
  the sides are cleared only by a reset of both).

SymbiYosys proofs in ``dv/formal/`` (``make formal``, one line a task; every task has a
time-out, and a failed, undecided or timed-out task, or one that cannot run, fails the target;
CI runs it after ``make elab``). The whole run took 135 s on this machine under a load average
of about 12 on 8 cores (``make formal``):

================== ============================ ==============================================
Proof              Sizes                        Engine
================== ============================ ==============================================
``amp_arb_rr``     ``N`` 64 (the queue          ``smtbmc bitwuzla``, k-induction (depth 8)
                   scheduler's arbiters,
                   ``amp_qm_sched``), 5, 4, 1
``amp_credit_cnt`` ``MaxCredits`` 32, 17, 4, 3  ``smtbmc bitwuzla``, k-induction (depth 8)
                   (every size instanced, both
                   configurations), 8, 5, 1
``amp_fifo_sync``  ``Depth`` 1, 3, 4            ``abc pdr``
``amp_rdma_ids``   bring-up configuration       ``smtbmc bitwuzla``, k-induction; see
                                                ``doc/units/read_dma.rst``
================== ============================ ==============================================

Each proof has a ``prove_*`` task (unbounded) and a ``cover_*`` task that must reach every
cover of the checkers it instances, so that no proof holds vacuously. In simulation the same
checkers are shown to fire by the planted-fault harnesses of ``dv/tests/unit/chk``
(``test_chk_faults.py``): a kept grant, a second grant bit, a wrong index, an accept without
a grant, a frozen mask and a fixed priority for the arbiter; a take when empty, a give when
full, a wrong flag and a wrong count for the credit counter; each must stop the run with the
named assertion, and the legal traffic of each harness must end clean. The harnesses
(``*_fv.sv``) instance the cell and its checker: the properties exist once, in the checker, as
one-expression concurrent assertions that both Verilator (bound by module name in simulation)
and SymbiYosys (through ``read_slang``) read. The checkers' environment rules (accept only with
a grant; no take when empty, no give when full) are assertions in simulation and, with the
checker parameter ``EnvAssume``, assumptions in the proofs; the FIFO's harness leaves its
inputs free (``EnvFree`` drops the producer's rules). The ``.sby`` files name their sources
through the ``AMP_ROOT`` environment variable, the repository root, so that they run from any
build folder::

   AMP_ROOT=$(pwd) sby -f --prefix <build>/amp_arb_rr dv/formal/amp_arb_rr.sby prove_n64

Cells not provided
------------------

The common cells hold no weighted round-robin arbiter, asynchronous FIFO or pulse
synchronizer, because no unit needs one. The queue manager's weights act at dispatch as a
deficit round robin counted in descriptors (``amp_qm_cache``), which picks the oldest slot among
the queues with dispatches left rather than giving one requester consecutive grants, and its
fetch scheduler is a plain round robin (``amp_qm_sched``). The only clock crossing is the
register access, one transfer at a time through ``amp_sync_handshake``.
