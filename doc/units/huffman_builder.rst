Huffman table builder
=====================

``rtl/huff/amp_huff_builder.sv`` makes the dynamic codes of a token block from its histograms,
the exact bit costs of a stored, a fixed and a dynamic coding of the block, and, under
``huff = auto``, the choice among them, exactly as ``doc/compressed_output.rst`` defines them
(sections "Dynamic codes" and "Block cost and the auto choice"). One builder serves all
compression lanes: each lane's token buffer sends the histograms of a closed block, and the
lane's encoder receives the block's coding, its cost and, for a dynamic block, the code table
and the header bits that follow BTYPE.

Notation: ``NL`` compression lanes (4 server, 2 bring-up), ``K`` bins a beat (8 in both),
``m`` taken symbols of one code (after padding to two), ``U`` taken symbols of a block
(``m_lit + m_dist``), ``R`` run-length symbols of a block.

Files: ``amp_huff_pkg`` (widths, request records, bin constants), ``amp_huff_readout`` (S1
arbiter and read-out), ``amp_huff_runsort`` (S1 run sorter, its writer and run RAM),
``amp_huff_sort`` (insertion sorter of the runs and of the code-length code),
``amp_huff_merge`` (merge of the runs), ``amp_huff_tree`` (S2),
``amp_huff_limit`` (length limit), ``amp_huff_lengths`` (S3), ``amp_huff_rle``,
``amp_huff_clbuild`` and ``amp_huff_codes`` (S4), ``amp_huff_pack`` (header packer, shared),
``amp_huff_out`` (S5, one per lane),
``amp_huff_builder`` (stages, buffers, RAMs, the leaf-pair FIFO between S1 and S2, an
``amp_fifo_ram``), ``amp_huff_builder_flat`` (flat ports, unit synthesis only). Checkers: ``dv/assertions/amp_huff_chk.sv`` and ``amp_huff_out_chk.sv``,
bound from ``amp_huff_bind.sv``.

Interfaces
----------

=================== ===========================================================================
Port                Meaning
=================== ===========================================================================
``hist[NL]``        ``amp_hist_if.dst #(K)``: the histogram of one block, ``ceil(316 / K)`` beats
                    of ``K`` bins in bin order (bins 0..285 literal/length, 286..315 distance),
                    with ``mode`` (``HuffDynamic`` or ``HuffAuto``), ``blk_first`` (first block
                    of its segment) and ``blk_bytes`` held over all beats; ``last`` on the final
                    beat
``htab[NL]``        ``amp_htab_if.src #(K)``: the result for that block, to the same lane:
                    ``HtabInfo`` (choice and cost; ``last`` unless dynamic), then for a dynamic
                    block ``ceil(316 / K)`` ``HtabCode`` beats (bit-reversed codes and lengths in
                    bin order) and the ``HtabHdr`` beats (32 header bits a beat, first bit in bit
                    0, the last beat 1 to 32 bits with ``last``). Fields of the other beat kinds
                    read as zero.
``busy_o``          a histogram is being received or a request is in the pipeline
=================== ===========================================================================

Results to one lane leave in the order of that lane's histograms; a lane may send its next
histogram before its previous result has left. Each lane has its own output stage, so a lane
whose encoder holds ``htab.ready`` low delays only its own results: the other lanes' results
pass it (a shared output queue would let one encoder that waits for another lane's segment,
for example on a full output staging buffer, stop the results that lane needs).

The histogram is taken as sent: bin 256 (end-of-block) is expected to be 1, as the token buffer
sends it, and is not forced. The builder keeps, per lane, the output bit position ``p`` modulo 8
of the next block: it restarts at 0 on ``blk_first`` and advances by the chosen cost of each
block, in the order of the lane's histograms. Only ``p mod 8`` enters a cost (the stored
padding), so three bits a lane suffice. Frequencies are assumed to describe a block of the
specification (at most 16,385 symbols a code): node weights are 16 bits. Tree depths are kept
for 0 to 23 (``amp_huff_pkg::NumDepths``): in a Huffman tree whose leaves weigh at least 1 the
ancestors of the deepest leaf weigh, from the leaf up, at least 1, 2, 3, 5, 8, ... (each at
least the sum of the two below it), so a leaf at depth ``d`` needs a root weight of at least
Fibonacci(``d + 2``), and a root below 2**16 keeps ``d`` at most 22 (a block of the
specification keeps it at most 19). Pads of weight 0 occur only in codes of two leaves. The
code-length code, at most 19 leaves, keeps depths 0 to 18.

Design choices
--------------

The lanes' and encoders' interfaces above are unchanged by the choices below; the codes,
costs and header bits are bit for bit those of ``doc/compressed_output.rst``, including the
``(f, s)`` sort order and its ties.

* Sorting by runs merged from a RAM (S1): a 34-cell insertion sorter makes runs of 32 keys and
  a nine-run merge gives them out one key a cycle, instead of one insertion cell per bin.
* Queue B and ``C[j]`` of the tree in a node RAM (S2), with a small window of weights at the
  front of queue B, instead of register arrays read at any entry.
* One header packer for all lanes (after S4), writing packed header words into per-lane
  slots of a header RAM, instead of a field FIFO and an accumulator in every lane's output
  stage; each lane keeps its own output stage, so a held result port still stalls only its
  lane.
* Leaf pairs between the merge and the tree (S1 to S2): the merged leaves go two to a word
  into a 256-word RAM FIFO (``amp_fifo_ram``, more than a request's 158 pair words), and the
  tree takes a word, two leaves, a cycle. The merge then runs into the next request while the
  tree finishes one, and the tree's two-leaf steps no longer wait for leaves that arrive one
  a cycle. The sorted-leaf RAM (S2 to S3) holds the same pair words.
* No record FIFO between S3 and S4: part A of S4 registers the request (record, data cost,
  first codes) when it starts on it, and S3 holds its next result in its output registers
  until then; the length-buffer slots keep their order without a level check (see Hazards).

Where the cycles of a full block go
-----------------------------------

A full block here takes all 286 literal/length and 30 distance symbols (``K = 8``, 16
requests, four full token blocks a lane, all lanes back to back, ``hb_test_latency``). The
issue interval is set by the slowest stage, since every stage serves one request while the
others serve others. Cycles a request in each stage, from the stage's start on a request to
its hand-over (server configuration; read from the stages' handshakes in a simulation of
``hb_test_latency``'s full-block phase with a temporary probe bound into the builder, not a
part of the repository), against the aim of one table every 250 cycles. The column "before"
is the design before the leaf pairs, by construction (its tree figure is the measured
interval):

========================= ========= ========= ================================================
Stage                     before    now       Bound, with the design's rate
========================= ========= ========= ================================================
S1 read-out               ~330      339       one taken bin a cycle (316), run closes, pads,
                                              code closes, the record
S1 merge                  ~350      344       one key a cycle (312 literal/length: 286 keys
                                              and about three cycles a run to fill the nine
                                              head queues; 32 distance)
S2 tree                   ~480      344       one node a cycle: 285 + 29 nodes, one cycle a
                                              depth of the level walk, 5 a code (307
                                              literal/length, 36 distance)
S3 lengths                ~340      327       limit steps, then one leaf a cycle a code
S4 part A                 ~330      325       one taken symbol a cycle (316) and empty words
S4 part B and packer      ~170      165       code-length code and costs (about 80), then
                                              one run-length word a cycle into header words
S5 (per lane)             ~190      ~190      info, 40 code beats, up to about 140 header
                                              beats; one result in four per lane
========================= ========= ========= ================================================

Before the leaf pairs, the tree was the bound at ``m`` to ``1.5 m`` cycles a code: leaves
came from the merge one a cycle, a step that joins two leaves waited for both, and the merge
could not start the next request's leaves while the tree made the internal-node steps at the
end of a code; the interval was 484.1 cycles. With two leaves a word from a FIFO that holds
more than a request, the tree makes one node a cycle and the merge runs ahead, so the merge
and the tree now bound the interval together at about 345 cycles (345.6 measured), with the
read-out, the lengths walk and the code scan within 20 cycles of it.

Every stage from the read-out to part A still handles one symbol (or one node) a cycle, so no
single change reaches 250 for 316 symbols: the tree makes ``m - 1`` nodes a code, 314 a full
request, at one a cycle. The aim needs, in every one of those five stages, two symbols a
cycle or two instances serving alternate requests: two keys a cycle out of the read-out and
the merge (two half-alphabet merges joined by a two-key merge), two tree steps a cycle (the
second step's picks and sum speculated on the first step's three possible pairs), two leaves
a cycle in the lengths walk (the pair words are already in place) and two taken symbols a
cycle in the code scan and the run-length emitter. None of these is built
(``doc/known_issues.rst``).

Pipeline
--------

Every stage serves one request while the stages before and after it serve others; requests
pass S1 to S4 in arrival order, each stage handing its results over in its own two-slot buffer
and starting a request only when the next buffer has a free slot.

=========== =====================================================================================
Stage       Work
=========== =====================================================================================
S1 read-out round-robin arbiter over the lanes with a request (``amp_arb_rr``; held for the
            ``ceil(316/K)`` beats of one histogram, rotated at its last beat, so a waiting lane
            waits for at most ``NL - 1`` histograms). A beat register; the non-zero bins of the
            beat are taken one a cycle, lowest bin first (K-input priority encoder), zero bins
            skipped; the literal/length code is padded to two symbols at the boundary to the
            distance bins and the distance code after the last bin, each code then closed.
            Each taken key ``(f, s)`` goes through a register slice to the sorter; the fixed cost
            and the extra bits ``X`` are accumulated from the same keys (``f`` times a constant
            of the bin, one product a cycle, then a 32-bit add).
S1 sorter   ``amp_huff_runsort``: sorted runs merged from a RAM. A close is put in front of
            every key that would make a run of a code longer than ``RunKeys = 32`` keys (one
            cycle each), so a ``RunCells = 34``-cell insertion sorter (``amp_huff_sort``)
            gives out runs of at most 32 keys in ascending ``(f, s)`` order. In that sorter
            the key is broadcast to all cells; each cell compares it with its own key (15-bit
            ``f_new < f_cell``: keys enter in ascending symbol order, so equal frequencies keep
            arrival order, which is the ``s`` tie rule) and takes its left neighbour, the new
            key or its own key; the compare results form a thermometer, so the key is inserted
            in one cycle without any priority search. Closed runs drain from cell 0, one key a
            cycle, while the next run is inserted behind them (a two-bit segment number in
            each cell keeps older keys in front; up to three runs are held); two cells past a
            full run keep an insertion from waiting for the previous run's drain. A writer
            puts run ``r`` of a code at word ``{base + r, slot, index}`` of a 640 x 24-bit run
            RAM (``amp_ram_2p``; literal/length runs from base 0, the distance run at base 9;
            the slot is the request number mod 2) and, at the code's last key, the code's key
            count into a four-entry record FIFO; the writer waits while four codes are held,
            so it never writes a region that is still being merged. The merger
            (``amp_huff_merge``) takes a record, keeps a three-entry head queue per run, and
            reads one key a cycle into the queue of the lowest-numbered run with keys left in
            the RAM and room for the read in flight (the read does not wait for the pick, so
            a run that is picked every cycle is refilled every cycle). A key leaves while
            every run with keys left shows its head: the least head by a tournament over the
            nine runs (four levels; on equal ``f`` the left, lower-numbered run). Runs hold
            ascending symbol ranges, so the merged order is exactly the ``(f, s)`` order of
            one sorter over the whole code: on equal ``f`` the lower run's symbols are lower,
            and within a run the insertion sorter keeps symbol order. A register slice on the
            merger's output keeps the tree's ready off the pick.
S1 pairs    the merged leaves two to a word (a code's last word may hold one, the code's last
            leaf marked) into a 256-word ``amp_fifo_ram`` of 50-bit words, so the merge goes
            on with the next request while the tree is still on one; the words of a code start
            at even positions, since every code starts at position 0.
S2 tree     ``amp_huff_tree``: the two-queue tree, one node a cycle (queue A: the sorted leaves
            in a six-entry FIFO that takes a pair word a cycle while at most four are held,
            queue B: the internal nodes in the order they are made; the lighter two of the
            fronts, a leaf on equal weight). For every node it records
            ``C[j]``, the nodes of queue B taken before node ``j`` was made. Node weights and
            ``C[j]`` go to a node RAM (``amp_ram_2p``, two nodes a word: an even node waits in
            a register for its odd partner); the front of queue B is an eight-entry window of
            weights, filled in node order from the RAM (one word, up to two nodes, a cycle),
            from a register holding the newest node, or directly by the new node when every
            older node is in the window. A step waits until the window holds the two front
            nodes of B (or all of B). The room for a read is counted without the cycle's picks
            (so the picks stay off the RAM address); with six entries that margin cost about
            20 cycles a full request in stalls, with eight the tree keeps the pace of a
            register-array queue B (``hb_test_latency``, full blocks). Depth counts then
            take one cycle a tree level, not one a node: nodes leave queue B in the order they
            were made, so the reverse order of making is breadth first and the internal nodes
            of one depth are a contiguous range in it; with ``e_d`` the internal nodes at
            depths up to ``d`` and ``n = m - 1``, ``e_0 = 1``, ``e_{d+1} = n - C[n - e_d]`` and
            ``bits[d+1] = 2 (e_d - e_{d-1}) - (e_{d+1} - e_d)``. The node read for depth
            ``d + 1``, ``n - e_{d+1}``, is ``C[n - e_d]`` itself, so the RAM's read data is its
            next read address and the walk keeps one level a cycle. The sorted leaves
            ``(s, f)`` go, as the pair words they arrived in, to a two-slot RAM for S3 (158
            words a slot). The literal/length counts go on as soon as that tree is done, so S3
            starts while S2 builds the distance tree.
S3 lengths  ``amp_huff_lengths``: the length limit (``amp_huff_limit``, one step a cycle: the
            deepest non-zero level ``i`` is a register that moves up when ``bits[i]`` reaches 0,
            and ``j`` is a priority encoder over the 32 level counts below ``i - 1``), then the
            walk over the sorted leaves from ``a[m-1]`` down, one a cycle (RAM read of the pair
            word, the half chosen by a register of the position's low bit, then the length
            write and the product ``f * len``), and the canonical first code of each
            length, one length a cycle alongside the walk. Lengths go to a two-slot length
            buffer (flops, ``K`` lengths a word, cleared as S4 releases a slot).
S4 codes    two parts, each serving a different request. Part A registers the request
            (record, data cost; the first codes into the scanner) when it starts on it, which
            releases S3's output registers. Part A, ``amp_huff_rle``: a scanner
            walks the lengths in bin order, one taken symbol a cycle (``K``-input priority
            encoder in a word, one cycle for an empty word): the canonical code of each taken
            symbol (``next_code[len]`` and its increment, bit-reversed), written ``K`` entries
            a word into the code RAM; the runs of the concatenated length sequence (zeros
            before, value, repeat count) into a four-entry run FIFO, from which the emitter
            makes the run-length symbols (16, 17, 18 and plain lengths, with their extra bits)
            one a cycle, four a word into the run-length RAM, counting ``fcl``. Part B, taking
            the request from part A, builds the code-length code (``amp_huff_clbuild``: a
            19-cell sorter, a tree and a limit of the same modules, ``Lmax = 7``, then its
            lengths, its codes in symbol order and ``ncl``), adds the costs in four register
            stages, chooses, and advances the lane's ``p``.
S4 packer   ``amp_huff_pack``, one for all lanes, between part B and the lanes' output stages
            (part B holds a result until the packer has taken it): for a dynamic block the
            header bits after BTYPE, HLIT, HDIST, HCLEN (14 bits), the code-length code
            lengths in transmission order (two fields) and one field per run-length RAM word
            (four symbols' codes and extra bits joined, at most 56 bits), through a two-entry
            field FIFO into a 128-bit accumulator that writes a 64-bit word into the result's
            header RAM slot whenever it holds 64 bits, then the rest as a last word; then a
            short record (coding, cost, header bit count) to the lane's two-entry record FIFO.
            Another coding passes in one cycle. Each lane has two header slots, alternating
            per result of the lane as its code and run-length slots do.
S5 output   ``amp_huff_out``, one per lane: the ``HtabInfo`` beat, then for a dynamic block the
            code words from the code RAM, then the header words from the header RAM, each word
            giving out its low 32 bits, then the rest (every beat but the last has 32 bits),
            through a two-entry beat FIFO whose head is the lane's result port. The lanes'
            reads of the two RAMs are arbitrated round robin, one a cycle per RAM.
=========== =====================================================================================

Timing at 2 ns: no stage holds more than one 15- or 16-bit compare before a small multiplexer
(sorter cells, tree picks), one 16-bit add (node weight), a register-array read and two 9-bit
subtracts (level walk), a 32-input priority encoder (limit), a 32-bit add (costs, read-out
sums), or the merger's four-level tournament of 15-bit compares before its queue update. The
sorter's key is registered before its broadcast to the 34 cells; the merger's RAM read
address comes from its queue levels and pointers only (a nine-input priority encoder), not
from the pick.

Stage times (cycles a request)
------------------------------

Cycle counts of each stage, by construction (``W`` words with no taken symbol):

============ =================================================== ==============================
Stage        Time                                                Worst histogram (316 bins)
============ =================================================== ==============================
S1           read-out ``max(ceil(316/K), U) + pads + 2 closes    about 340 (read-out), about
             + 3`` and one cycle a run close; merge ``m + 3 x     345 (merge)
             runs + 3`` a code, overlapping the read-out of
             the next request
S2           ``m - 1`` nodes a code, one a cycle, once its       about 345
             leaves are in the pair FIFO; plus one cycle a depth
             and 5 a code
S3           a code: limit steps + 3, then ``max(m, 15) + 3``    about 330
S4           part A ``max(U + W, R) + 4``; part B about 80       about 325
             (code-length code, costs), overlapping the next
             request's part A
S4 packer    ``4 + run-length words + 3`` (dynamic), 1 otherwise     about 90
S5           ``2 + ceil(316/K) + header beats + 2``              about 190
============ =================================================== ==============================

The issue interval is the slowest stage's time: the merge and the tree, together, for a
histogram with every bin used.

Measured
--------

Measured with the unit testbench (``dv/tests/unit/test_huff.py``, ``hb_test_latency``, which
``make test`` runs and which writes these figures; here the file's twelve tests were run
alone with pytest, without coverage, and all pass), ``htab.ready`` high:

======================================================== =============== ===============
Figure                                                   server          bring-up
======================================================== =============== ===============
latency, first histogram beat to last result beat, one   969 cycles      965 cycles
block of about 128 used bins on an idle builder
largest latency of its eight single hard cases (a        1,654 cycles    1,661 cycles
code-length code past 7 bits)
issue interval, every lane sending 128-bin blocks back   222.8 cycles    222.8 cycles
to back (cycles between results)
issue interval, every lane sending four full token       345.6 cycles    346.1 cycles
blocks that use all 316 bins back to back
======================================================== =============== ===============

The design's aim for the builder is a table at least every 250 cycles for a full block with
all lanes back to back, so that four last-block builds fit the 27 B/cycle budget of
``doc/architecture.rst``; it is missed by about 38% (``doc/known_issues.rst``; the stage
bounds are in "Where the cycles of a full block go" above). Before the leaf pairs the same
test measured 967 / 963, 1,720 / 1,723, 222.8 / 222.8 and 484.1 / 481.4 cycles (server /
bring-up): the full-block interval fell by 29%, the 128-bin interval, set by the stages' fixed
costs rather than by the symbols, is unchanged, and the 128-bin latency moved by 2 cycles
(the pair FIFO's three cycles through its RAM, less the tree's two-leaf steps). Earlier, before
the run sorter, the node RAM and the packer, it measured 847 / 844, 1,553 / 1,560,
222.8 / 222.7 and 477.2 / 474.3 cycles. The run sorter adds its merge to the latency (about
``3 x runs + 3`` cycles a code before the first leaf) and the packer puts the header packing
(about 40 cycles for a 128-bin block) ahead of the lane's beats instead of beside them; the
128-bin latency stays within the 1,000 cycles that the 4 KiB dynamic compress target
assumes.

Storage
-------

========================= =============================== ===============================
Array                     Size                            Implementation
========================= =============================== ===============================
run sorter cells          34 x (15 + 9 + 2 + 1) bits      flops (a shift array)
run RAM                   2 x 10 x 32 x 24 bits           ``amp_ram_2p`` (macros)
merger head queues        9 x 3 x 24 bits                 flops
leaf pairs (S1 to S2)     256 x (2 + 2 x 24) bits         ``amp_fifo_ram`` (macros)
node RAM (weights,         143 x 2 x (16 + 9) bits         ``amp_ram_2p`` (macros)
``C[j]``)
queue A and B windows     6 x 16 and 8 x 16 bits          flops
sorted leaves (S2 to S3)  2 x 158 x (2 x 24) bits         ``amp_ram_2p`` (macros)
length buffer (S3 to S4)  2 x 40 x 32 bits                flops
code table (S4 to S5)     2 x NL x 40 x (K x 19) bits     ``amp_ram_2p`` (macros)
run-length symbols        2 x NL x 80 x (4 x 12) bits     ``amp_ram_2p`` (macros)
header words (packer to   2 x NL x 72 x 64 bits           ``amp_ram_2p`` (macros)
S5)
code-length code          19-cell sorter, 19 leaves       flops
========================= =============================== ===============================

Synthesis
---------

Synthesis and pre-placement timing of the unit alone, slow corner, 2 ns clock with 20% of the
period as input and output delay (``syn/unit.sdc``), measured with
``make synth SYNTH_TOP=amp_huff_builder_flat CONFIG=0`` (server) and ``CONFIG=1``
(bring-up), every macro of the RAM wrappers given to the flow:

======================== ===================================== ============================
Figure                   server                                bring-up
======================== ===================================== ============================
cells                    95,360 (area 21,198 square            89,243 (area 18,491 square
                         micrometres, macros included)         micrometres)
flops                    13,911                                13,003
macros                   31 fakeregfile_128x64 (code table 9,  38: 20 fakeregfile_32x46
                         run RAM 5, run-length symbols 5,      (code table), 18
                         header words 5, sorted leaves 3,      fakeregfile_128x64 (run RAM
                         leaf pairs 2, node RAM 2); 8,530      5, sorted leaves 3, run-
                         square micrometres                    length symbols 3, header
                                                               words 3, leaf pairs 2, node
                                                               RAM 2); 6,598 square
                                                               micrometres
worst setup slack        +336.5 ps, no failing path (the       +322.6 ps, no failing path
                         merger's tournament to its head       (the code scanner's word
                         queues)                               index to its code entries)
======================== ===================================== ============================

Before the leaf pairs, the record FIFO's removal and the depth bound, the same flow gave
101,239 cells, 15,175 flops, 31 macros and +448.0 ps (server) and 96,589 cells, 14,266 flops,
38 macros and +271.3 ps (bring-up); the leaf pairs alone (before the other two changes) gave
102,029 cells, 15,338 flops, 31 macros and +321.5 ps (server). The worst path's slack moves
between runs with the mapping of the merger's tournament. Earlier still, before the run
sorter, the node RAM and the shared packer, the server figure was 194,928 cells, 30,187 flops,
19 macros and +459.5 ps.

The server figure is still over the 60,000 cells aimed at for a unit laid out on its own
(``doc/known_issues.rst``). Of the flops that remain (by instance name in the netlist), the
length buffer holds 2,560; the lanes' output stages' beat FIFOs 1,240; the record FIFOs
between S1 and S3 (request records, level counts) 1,356; the first codes 870 (S3's output
and the scanner's copy); the run sorter's cells 792 and the merger's queues and tournament
648; the code-length code builder 1,871. Each of these arrays is under the 4,096 bits above
which the RAM wrapper maps an array to a macro, so moving one alone into an ``amp_ram_2p``
keeps it in flops; the length buffer, written one length a cycle at any bin and read eight
lengths a word, would also need a read-modify-write port of its own in a macro without a
write mask. Reaching 60,000 cells needs fewer copies of per-request state (one result buffer
for the output stages instead of one per lane, request records kept once instead of in each
stage's FIFO) and a smaller code-length-code builder; none of it is built.

Hazards
-------

* Slots: a stage writes request ``k``'s per-symbol data into slot ``k mod 2`` of its output
  buffer only when the next stage has released request ``k - 2``. Sorted leaves: the tree
  takes a request's leaves only while the record FIFO to S3 holds fewer than two
  literal/length results. Lengths: S3 hands request ``k - 1`` to part A of S4 when part A
  starts on it, which is after part A has handed ``k - 2`` on to part B (releasing and clearing
  its slot), and S3 starts request ``k`` only after that hand-over, so no level check is
  needed. The code and run-length slots are per lane, and S4's part A starts a request only
  while its lane has fewer than two results in part B (with the packer) and in its output
  stage's record FIFO together.
* Leaf pairs: every code starts at position 0 and every pair word but a code's last holds two
  leaves, so a word the tree takes starts at an even position and is written whole into one
  word of the sorted-leaf RAM; the last word of a code with an odd leaf count leaves its high
  half unused, and S3 never reads a position past ``m - 1``.
* The RAMs are never read at an address written in the same cycle (a slot is read only after
  its writer has finished it), so their read-during-write behaviour does not matter.
* S5 and the packer issue a RAM read only when the FIFO it feeds has room for what it
  returns, counting the read in flight; the beat and field FIFOs are therefore never written
  full (checked).
* Header slots: the packer writes a lane's slot for result ``k`` while that lane's output
  stage may still read the other slot (result ``k - 1``); result ``k - 2`` has left, since
  part A started request ``k`` only with fewer than two results of the lane in part B and the
  lane's record FIFO (and part B holds a result through its packing). A record enters the
  lane's FIFO only after its last header word is written.

Ambiguities and readings
------------------------

* Step 1 pads a code to two symbols with frequency 0; a padded symbol gets a length like any
  other taken symbol (so ``ndist`` is at least 2) and its cost term ``f * len`` is 0.
* Step 4 takes ``i`` from 31 down: the builder always works on the deepest non-zero level,
  which is the same sequence of steps (no step changes a level above ``i``).
* The zero-run rule takes 18 while at least 11 zeros remain, then one 17 if at least 3 remain,
  then plain zeros; a run of equal non-zero lengths sends the value, then 16 while at least 3
  copies remain. These are taken word for word; no other run split is used.
* The stored cost counts pieces of 65535 bytes; the piece count is ``max(1, ceil(B / 65535))``,
  computed without a divide as ``q = B >> 16``, ``r = (B mod 2**16) + q`` (since
  ``2**16 = 65535 + 1``), one correction when ``r >= 65535``, and ``+1`` when a remainder is
  left. ``B`` below ``2**28`` (a block of at most 16,384 tokens covers at most 4,227,072
  bytes).
* A ``mode`` other than ``HuffDynamic`` is taken as ``HuffAuto``.
