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
                    0, the last beat 1 to 32 bits with ``last``)
``busy_o``          a histogram is being received or a request is in the pipeline
=================== ===========================================================================

Results to one lane leave in the order of that lane's histograms; a lane may send its next
histogram before its previous result has left. ``amp_huff_builder_flat`` wraps the unit with
flat ports for unit synthesis only.

The histogram is taken as sent: bin 256 (end-of-block) is expected to be 1, as the token buffer
sends it, and is not forced. The builder keeps, per lane, the output bit position ``p`` modulo 8
of the next block: it restarts at 0 on ``blk_first`` and advances by the chosen cost of each
block, in the order of the lane's histograms. Only ``p mod 8`` enters a cost (the stored
padding), so three bits a lane suffice.

Pipeline
--------

Every stage serves one request while the stages before and after it serve others; each stage
hands its results over in its own buffer (two slots, so a stage never waits for the next one to
finish reading unless both slots are full). Requests pass every stage in arrival order, so the
results to each lane keep that lane's order without reordering.

=========== =====================================================================================
Stage       Work
=========== =====================================================================================
S1 read-out round-robin arbiter over the lanes with a request (``amp_arb_rr``; held for the
            ``ceil(316/K)`` beats of one histogram, rotated at its last beat, so a waiting lane
            waits for at most ``NL - 1`` histograms). A beat register; the non-zero bins of the
            beat are taken one a cycle, lowest bin first (8-bit priority encoder), zero bins
            skipped; the literal/length code is padded to two symbols at the boundary to the
            distance bins and the distance code after the last bin. Each taken key ``(f, s)``
            enters the insertion sorter; the fixed cost and the extra bits ``X`` are accumulated
            from the same keys (``f`` times a constant of the bin, one product a cycle, then a
            32-bit add).
S1 sorter   ``amp_huff_sort``: 316 cells, kept in ascending order of ``(f, s)``. The key is
            broadcast to all cells; each cell compares it with its own key (15-bit
            ``f_new < f_cell``: keys enter in ascending symbol order, so equal frequencies keep
            arrival order, which is the ``s`` tie rule) and takes its left neighbour, the new key
            or its own key, so the thermometer of compare results inserts the key in one cycle
            without any priority search. The codes of a block are sorted as two segments
            (literal/length, distance); a closed segment drains from cell 0, one key a cycle,
            while the next segment is inserted behind it (a segment bit in each cell keeps the
            keys of the draining segment in front).
S2 tree     ``amp_huff_tree``: the two-queue tree, one node a cycle (queue A: the sorted leaves
            from the sorter, queue B: a register array of node weights; the lighter two of the
            fronts, a leaf on equal weight). For every node it records ``C[j]``, the nodes of
            queue B taken before node ``j`` was made. Depth counts then take one cycle a tree
            level, not one a node: nodes are taken from queue B in the order they are made, so
            the nodes of one depth are a contiguous range in the reverse order of making (the
            reverse order is breadth first), and with ``e_d`` the internal nodes at depths up to
            ``d``, ``e_0 = 1``, ``e_{d+1} = (m - 1) - C[m - 1 - e_d]`` and
            ``bits[d+1] = 2 (e_d - e_{d-1}) - (e_{d+1} - e_d)``. The sorted leaves ``(s, f)`` are
            written to a two-slot RAM for S3.
S3 lengths  ``amp_huff_lengths``: the length limit (``amp_huff_limit``, one step a cycle: the
            deepest non-zero level ``i`` is a register that moves down when ``bits[i]`` reaches
            0, and ``j`` is a priority encoder over the 32 level counts below ``i - 1``), then
            the walk over the sorted leaves from ``a[m-1]`` down, one a cycle: length of each
            symbol into a two-slot length buffer (flops, 8 lengths a word), ``sum f * len``
            accumulated, and the canonical ``next_code`` of each length (one length a cycle,
            alongside the walk).
S4 codes    ``amp_huff_rle``: one walk over the lengths in bin order, one taken symbol a cycle,
            8 bins a word, zero lengths skipped within a word: the canonical code of each taken
            symbol (``next_code[len]`` and its increment; bit-reversed), written a word of ``K``
            entries at a time into the code RAM; the runs of the concatenated length sequence
            (value, repeat count, zeros before it) into a run FIFO, from which the run-length
            symbols (16, 17, 18 and plain lengths, with their extra bits) are made one a cycle
            into the run-length RAM, counting ``fcl``. Then ``amp_huff_clbuild`` builds the
            code-length code with the same sorter, tree and limit (19 symbols, ``Lmax = 7``),
            finds ``ncl`` and the code-length codes, and ``amp_huff_choice`` adds the costs,
            chooses and advances the lane's ``p``.
S5 output   ``amp_huff_out``: the ``HtabInfo`` beat, then for a dynamic block the code words
            from the code RAM and the header bits (HLIT, HDIST, HCLEN, the code-length code
            lengths, then each run-length symbol's code and extra bits from the run-length RAM)
            packed into 32-bit beats; a small FIFO before the lanes, whose head goes to the
            interface of the request's lane.
=========== =====================================================================================

Stage times (cycles, per request)
---------------------------------

============ ================================= ===================================================
Stage        Time                              Worst histogram (all 316 bins used)
============ ================================= ===================================================
S1           ``max(ceil(316/K), U) + 4``       320
S2           ``U + 2 x (levels + 3)``          about 380
S3           ``U + limit steps + 40``          about 400
S4           ``max(U + words, R) + CL build``  about 420 (CL build about 100)
S5           ``1 + ceil(316/K) + R``           about 360
============ ================================= ===================================================

The issue interval is the slowest stage's time, under 500 cycles for the worst histogram, the
specification's figure for the builder. Latency, first histogram beat in to last result beat
out, is the sum of the stages, less the overlap of S1's read-out with S2's tree (the first
segment drains while the second is inserted): estimated at about 950 cycles for a block of 128
literal/length and 30 distance symbols, within the 1,000 cycles that the 4 KiB dynamic target
needs. Measured figures replace these estimates below once the unit testbench runs.

Storage
-------

========================= =============================== ===============================
Array                     Size                            Implementation
========================= =============================== ===============================
sorter cells              316 x (15 + 9 + 2) bits         flops (a shift array)
queue B, ``C[j]``         143 x 15, 285 x 9 bits          flops
sorted leaves (S2 to S3)  2 x 316 x 24 bits               ``amp_ram_2p`` (macro)
length buffer (S3 to S4)  2 x 40 x 32 bits                flops
code table (S4 to S5)     2 x 40 x (K x 19) bits          ``amp_ram_2p`` (macro)
run-length symbols        2 x 320 x 12 bits               ``amp_ram_2p`` (macro)
code-length code          19-cell sorter, 19 leaves       flops
========================= =============================== ===============================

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
