Zstandard decoding tables
=========================

Table units
-----------

Two units of the inflate lane's Zstandard block decoder build the entropy decoding tables of a
compressed block ("Zstandard Compression Format", sections "FSE Table Description", "From
normalized distribution to decoding tables", "Default Distributions", "Huffman Tree
Description" and "Conversion from weights to Huffman prefix codes"):

* ``amp_zstd_fse_tab``: an FSE decoding table of literal lengths, match lengths, offsets or
  Huffman weights, from a table description in the block, from the kind's predefined
  distribution, or from one RLE symbol;
* ``amp_zstd_huf_tab``: the literals' Huffman decoding table from the list of weights.

Both write their table one entry a cycle into the block decoder's table RAMs, which the block
decoder owns (it writes the Huffman entries, four to a word, into four copies: section
"Huffman table storage"); neither holds a table itself.

Files: ``rtl/inflate/amp_zstd_pkg.sv`` (kinds, modes, entry formats),
``amp_zstd_fse_tab.sv`` (mode control, predefined distributions, RLE),
``amp_zstd_ncount.sv`` (the description parser), ``amp_zstd_fse_spread.sv`` (the symbol
store and the state pass), ``amp_zstd_huf_tab.sv``. Flat ports; clock ``clk_i``, reset
``rst_ni`` (synchronous, active low). Checkers: ``dv/assertions/amp_zstd_fse_tab_chk.sv`` and
``amp_zstd_huf_tab_chk.sv``, bound from ``amp_zstd_tab_bind.sv``.

Types (``amp_zstd_pkg``)
~~~~~~~~~~~~~~~~~~~~~~~~

====================== ==========================================================================
Type                   Meaning
====================== ==========================================================================
``fse_kind_e``         ``FSE_LL``, ``FSE_ML``, ``FSE_OF``, ``FSE_HUF``: largest accuracy logs 9, 9,
                       8 and 6, largest symbols 35, 52, 31 and 11
``fse_mode_e``         ``FSE_PREDEF``, ``FSE_RLE``, ``FSE_COMPRESSED`` (the repeat mode keeps the
                       previous table and is the block decoder's)
``fse_entry_t``        ``sym`` [5:0], ``nb_bits`` [3:0], ``base`` [8:0]: the next state is ``base``
                       plus the next ``nb_bits`` bits of the backward stream (19 bits)
``huf_entry_t``        ``sym`` [7:0], ``nb_bits`` [3:0] (12 bits)
====================== ==========================================================================

``amp_zstd_fse_tab`` ports
~~~~~~~~~~~~~~~~~~~~~~~~~~

====================== =========== ==============================================================
Port                   Direction   Use
====================== =========== ==============================================================
``start_i``            in          one cycle, unit idle: build a table of ``kind_i`` in ``mode_i``
``kind_i``, ``mode_i`` in          held from ``start_i`` to ``done_o`` or ``err_o``
``rle_sym_i`` [5:0]    in          the symbol of an RLE table, held
``win_i`` [31:0]       in          the next 32 bits of the description, bit 0 the next bit
``win_valid_i``        in          ``win_i`` holds 32 bits, or ``win_avail_i`` bits up to the end
                                   of the block
``win_avail_i`` [5:0]  in          bits of ``win_i`` inside the block (32 unless the block ends in
                                   the window)
``adv_o`` [5:0]        out         description bits consumed this cycle (0 to 10), a function of
                                   ``win_i`` in the same cycle; 0 unless ``win_valid_i``
``wr_valid_o``         out         one table cell this cycle
``wr_addr_o`` [8:0]    out         its state, 0 to table size - 1; each state once, in ascending
                                   order
``wr_entry_o``         out         ``fse_entry_t``
``done_o``             out         one cycle, with the last ``wr_valid_o``
``log_o`` [3:0]        out         accuracy log (0 for RLE), from ``done_o`` until the next
                                   ``start_i``
``desc_bytes_o`` [7:0] out         bytes of the description (0 for predefined and RLE), with
                                   ``done_o``
``err_o``              out         one cycle instead of ``done_o``: the description is bad
====================== =========== ==============================================================

``amp_zstd_huf_tab`` ports
~~~~~~~~~~~~~~~~~~~~~~~~~~

====================== =========== ==============================================================
Port                   Direction   Use
====================== =========== ==============================================================
``start_i``            in          one cycle, unit idle: a new list of weights follows
``w_valid_i``,         in, out     one weight a cycle, symbols 0, 1, 2, ... in order; ``w_ready_o``
``w_ready_o``                      is high from the cycle after ``start_i`` until the last weight
``w_i`` [3:0]          in          the weight (0 to 15 on the port; 12 to 15 are errors)
``w_last_i``           in          with the last given weight (the last symbol's weight is implied)
``wr_valid_o``         out         one table entry this cycle
``wr_addr_o`` [10:0]   out         its index, 0 to ``2**max_bits - 1``, each index once
``wr_entry_o``         out         ``huf_entry_t``
``done_o``             out         one cycle, in the cycle after the last ``wr_valid_o``
``max_bits_o`` [3:0]   out         ``Max_Number_of_Bits``, from ``done_o`` until the next ``start_i``
``err_o``              out         one cycle instead of ``done_o``: the weights are bad
====================== =========== ==============================================================

A ``start_i`` while a unit is busy is a defect of its user; the checkers
``amp_zstd_fse_tab_chk`` and ``amp_zstd_huf_tab_chk`` (``dv/assertions``) flag it, with the
other handshake properties of this page.

FSE table build
~~~~~~~~~~~~~~~

Notation: ``AL`` the accuracy log, ``N = 2**AL`` the table size, ``S`` the symbols whose
probability the description gives (the last one included), ``F`` the cycles of repeat flags,
``L`` the symbols of probability "less than 1" (``-1``), ``step = N/2 + N/8 + 3``.

*Description parser* (``amp_zstd_ncount``, mode ``FSE_COMPRESSED``). One field a cycle from the
window, in stream order (the kind's largest accuracy log and symbol are registered at the
start, so the bits taken, ``adv_o``, depend on the window, ``win_avail_i`` and the parser's
registers only, not on the requester's kind in the cycle it is decided):

* the accuracy log, ``AL = low 4 bits + 5`` (4 bits);
* one probability a cycle. The parser keeps the points not yet given, ``R`` (from ``N``), and
  ``nb = bit length of R + 1``. With ``s`` the low ``nb - 1`` window bits and
  ``low = 2**nb - 1 - (R + 1)``: ``s < low`` takes ``nb - 1`` bits and the value ``s``; else
  ``nb`` bits are taken, with the value ``s`` when bit ``nb - 1`` is 0 and ``s + 2**(nb-1) -
  low`` when it is 1. The probability is the value minus 1; ``R`` falls by it, and by 1 for
  ``-1``. The test ``s < low`` is made as ``s + R + 2 < 2**nb`` (one 11-bit add from the
  registers), and the new ``R`` is chosen among ``R + 1 - s`` (one add), ``2**(nb-1) - 1 -
  s`` (an inversion; the case of bit ``nb - 1`` set) and ``R - 1`` (``-1``); ``nb`` of the
  new ``R`` is registered with it, so the next cycle starts from registers.
* after a probability 0: the 2-bit repeat flags, up to four a cycle (a flag 3 is followed by
  another): each adds its value to the symbol index.

The description ends when ``R`` reaches 0; ``desc_bytes_o`` is the bits taken rounded up to a
byte. A value can never exceed ``R + 1``, so a probability never passes the table and the
probabilities of a complete description always sum to ``N``: the interface's "counts past the
table" and "sum not ``2**AL``" cannot arise separately and show as one of the errors below.

*Predefined distributions* (mode ``FSE_PREDEF``): the three distributions of "Default
Distributions" (literal lengths, 36 symbols, ``AL`` 6; match lengths, 53 symbols, ``AL`` 6;
offsets, 29 symbols, ``AL`` 5), typed in as a constant function of ``amp_zstd_fse_tab``, are
given to the symbol store one symbol a cycle, as the parser gives a description's.

*RLE* (mode ``FSE_RLE``): one cell, state 0, ``{rle_sym_i, 0, 0}``, then ``done_o`` with
``log_o = 0``.

*Symbol store* (``amp_zstd_fse_spread``, flops, no RAM). For each symbol given:

* probability ``p > 0``: the counter ``ctr[sym] = p``, the running sum ``cum_end[sym]`` (the
  sum of the positive probabilities up to and including the symbol) and a present flag;
* probability ``-1``: the symbol goes into the list of "less than 1" symbols, in natural order,
  with ``jt = ((N - 1 - k) * step**-1) mod N`` for its rank ``k`` (an accumulator that falls by
  ``step**-1 mod N`` each entry; the inverses of ``step`` are constants: 7, 3, 91, 11 and 363
  for ``AL`` 5 to 9);
* probability 0 (and the symbols of repeat flags): nothing (present flags are cleared at the
  start).

*State pass*. The format's spread writes the ``t``-th allocated row (``t`` counts the rows of
the symbols in natural order, each symbol as many as its probability) at position ``p_j = j *
step mod N`` of the ``j``-th step, skipping the positions above ``high = N - 1 - L`` that the
``-1`` symbols hold. As ``step`` is odd, ``j -> p_j`` is a permutation of the ``N`` states.
The pass visits the states in ascending order without writing the spread: for state ``s <=
high``,

* ``j = s * step**-1 mod N``, by an accumulator that adds ``step**-1`` each state;
* ``t = j - (number of "less than 1" positions whose step index jt is below j)``: ``L`` parallel
  9-bit compares and their population count;
* the symbol is the lowest present symbol with ``t < cum_end[sym]``: 53 parallel compares and a
  priority encoder;
* ``x = ctr[sym]``, ``ctr[sym] = x + 1`` (the format's next-state counter, in state order);
  ``nb_bits = AL - floor(log2 x)``, ``base = (x << nb_bits) - N``.

States above ``high`` hold the ``-1`` symbols, the ``k``-th at ``N - 1 - k``, with ``nb_bits =
AL`` and ``base = 0``. Pipeline: state issue, compares and count, subtract, symbol compares and
encode, counter read-modify-write, entry (6 stages, no feedback but the counter's own
one-cycle read-modify-write). No stage searches a RAM: the compares are parallel over flops.

Errors (``err_o``), mode ``FSE_COMPRESSED``: the accuracy log over the kind's maximum; a
probability for a symbol index over the kind's largest symbol (after repeat flags too);
a field that needs more bits than ``win_avail_i`` holds (the description past the block's end;
a short value needs only its ``nb - 1`` bits). Mode ``FSE_PREDEF`` with kind ``FSE_HUF`` (no
predefined distribution) and an RLE symbol over the kind's largest symbol are errors too. The
block decoder checks the two upper bits of an RLE symbol byte, which ``rle_sym_i`` does not
carry.

Cycle bound, from the cycle of ``start_i`` to the cycle of ``done_o`` (the pipeline's figures,
which the design harness of section "Verification status" saw exactly; no make target measures
them): ``FSE_COMPRESSED``
``S + F + N + 8`` cycles with the window valid throughout (each cycle without ``win_valid_i``
adds one); ``FSE_PREDEF`` ``nsym + N + 7`` (107, 124 and 68 cycles for literal lengths, match
lengths and offsets); ``FSE_RLE`` 1 cycle (the cell and ``done_o`` in the cycle after
``start_i``). An error ends the build in the cycle after the field that fails (``err_o`` one
cycle after ``start_i`` for a bad mode or RLE symbol). A new ``start_i`` may come in the cycle
of ``done_o`` or ``err_o``.

Storage (flops): per symbol (53) a 10-bit counter, a 10-bit running sum and a present flag;
per "less than 1" entry (53) a 6-bit symbol and a 9-bit step index; the parser's registers.

Huffman table build
~~~~~~~~~~~~~~~~~~~

``amp_zstd_huf_tab`` takes the weights one a cycle. It keeps every weight in the weight RAM
(``amp_ram_2p``, 64 words of four 4-bit weights: symbol ``4 * word + lane``; a staging register
collects a word, which is written when its fourth weight is taken), adds ``2**(w-1)`` for each
weight ``w > 0`` to the weight sum and to the rank start of every weight above ``w`` (eleven
12-bit registers, eleven parallel adds), and notes a weight of 1. After the last given weight:

* ``Max_Number_of_Bits`` is the bit length of the sum, the rest ``2**max_bits - sum`` must be a
  power of two, and the implied weight of the last symbol (index = weights given) is the rest's
  bit length; it goes into the staging word, which is written, and is added to the rank
  starts like the others (three cycles: ``max_bits``; the rest and the implied weight; the
  checks, the RAM write and the rank update);
* fill: the words are read in order into a word register with the lanes of weight above 0
  still pending; the lowest pending lane's symbol, of weight ``w``, writes ``2**(w-1)``
  consecutive entries ``{sym, max_bits + 1 - w}`` from the rank pointer of ``w``, which then
  moves by ``2**(w-1)``. Within a weight, symbols are thus in natural order, and weights are
  in ascending order from index 0, as the format's prefix codes are assigned (the table index
  is the next ``max_bits`` bits of the stream, highest first). The next symbol is loaded in
  the cycle of the current one's last entry, and a word whose lanes are all taken is replaced
  from the RAM's output register (one word of read-ahead), so the entries leave one a cycle;
  a word of four zero weights costs one cycle when no entries are pending then.

Errors (``err_o``, after ``w_last_i``; weights are taken to the last even after an error): a
weight over 11; no weight over 0; ``Max_Number_of_Bits`` over 11; a rest that is not a power
of two; no weight of 1 (the format's rule, counting the implied weight); more than 255 given
weights.

Cycle bound, from the cycle of ``start_i`` to the cycle of ``done_o``: ``n + 2**max_bits + 7 +
E`` cycles for ``n`` given weights taken one a cycle (each cycle without a weight adds one),
``E`` the words of the weight RAM (four symbols each, the implied one included) whose weights
are all 0 (at most 63);
``err_o`` comes ``n + 4`` cycles after ``start_i``. These are the pipeline's figures, which the
design harness (section "Verification status") saw exactly; no make target measures them.

Storage: the weight RAM (1,024 bits; behind ``amp_ram_2p``, flops in both configurations as it
is below the wrapper's macro threshold), the staging and word registers (16 bits each), the
weight sum (19 bits), eleven rank pointers of 12 bits.

Huffman table storage
~~~~~~~~~~~~~~~~~~~~~

The block decoder keeps four copies of the Huffman table, one per stream decoder, as each of
the four streams reads one entry a cycle. A copy holds four entries a word (entry ``4w + l``
in bits ``[12l+11:12l]`` of word ``w``, 512 words of 48 bits) behind ``amp_ram_2p``: the
stream reads its own copy through the read port, and the four copies share one write port,
so no multiplexer sits on a stream's read address. With ``AMP_ASAP7_MACROS`` a copy is four
``fakeregfile_128x64`` (48 of 64 bits used), 16 macros for the four copies, in place of 32
``fakeram7_64x21`` a copy (128) with one entry a word: eight times fewer macros at about 60%
of the macro area (16 x 275 um2 against 128 x 56 um2), and a read output of four tiles in
place of 32.

The macros have no write mask, and ``amp_zstd_huf_tab`` writes one entry a cycle, not in
address order, so ``amp_zstd_huf_pack`` (in the block decoder, between the table unit and the
copies) merges the entries of a word before it is written: four slots, each a word index, a
lane mask and the entries so far. An entry joins the slot of its word or takes a free one;
each entry writes its slot's word as merged so far (unwritten lanes 0), one cycle later
(registered write port), and a slot with all four lanes is freed. Four slots are enough: a
symbol of weight ``w`` fills ``2**(w-1)`` consecutive entries aligned to that count (the rank
start of weight ``w`` is ``2**max_bits`` minus the entries of weights ``w`` and above, all
multiples of ``2**(w-1)``), so words of weights 3 and up are filled by one symbol in four
consecutive cycles (one partial word), the weight-1 and weight-2 entries advance one rank
pointer each (one partial word each), and the one word where the weight-1 entries end and the
weight-2 entries start may wait for both (one more). A two-entry table (``max_bits`` 1) leaves
its one word partial; the next build's ``start_i`` empties the slots. The table unit's
interface, cycle bound and checker are unchanged; the last word is written in the cycle of
``done_o``, and the first stream read follows the streams' start by at least a window load
(two block-RAM reads). The merge was compared with the table unit's own entry writes on 1,800
random complete weight lists (all ``max_bits`` from 1 to 11) by a harness that is not part of
the repository.

Timing and area
~~~~~~~~~~~~~~~

Pre-placement synthesis of each unit alone, flat ports, at the slow corner and 500 MHz
(``syn/unit.sdc``: 20% of the period of delay on every port). The units have no configuration
parameter: both configurations instance the same logic, so the bring-up run stands for both::

   make synth SYNTH_TOP=amp_zstd_fse_tab CONFIG=1
   make synth SYNTH_TOP=amp_zstd_huf_tab CONFIG=1

=========================== ======================== ========================
\                            ``amp_zstd_fse_tab``     ``amp_zstd_huf_tab``
=========================== ======================== ========================
cells                       12,905                   8,516
flops (``DFFHQx4``)         2,225                    1,301
area (um2)                  1,806.4                  1,117.6
macros                      0                        0
worst slack (ps)            +420.1                   +949.9
total negative slack (ps)   0.0                      0.0
=========================== ======================== ========================

The worst path of ``amp_zstd_fse_tab`` is the port path from ``win_i`` through the probability
decode to ``adv_o`` (about 780 ps of logic between the two 400 ps port delays): the block
decoder's forward window sees ``adv_o`` that late in the cycle, and takes it into a register
at its port (``doc/units/zstd_decoder.rst``, "Compressed blocks", forward bit window; the
unit's timing inside the block decoder is in that page's section "Hierarchical synthesis of
the block decoder"). The ``amp_zstd_fse_tab`` column is of the unit with its parser's registered
limits (+380.7 ps, 12,908 cells and 2,218 flops before them); the table of paths by kind
below is of the run before them. Paths by kind, from an extra
``report_checks`` (OpenSTA) on that run's netlists:

=========================== ======================== ========================
Paths                       ``amp_zstd_fse_tab``     ``amp_zstd_huf_tab``
=========================== ======================== ========================
register to register        +820.5 (step index to    +1,272.0 (``max_bits``
                            the "less than 1" count) to the rest check)
input to register           +559.2 (``win_i`` to the +949.9 (``w_i`` to a
                            bit count)               rank pointer)
register to output          +666.6 (``nb`` to        +1,463.8
                            ``adv_o``)
=========================== ======================== ========================

A list of (symbol, weight) pairs of the symbols of weight above 0 in place of the weight RAM
(3,072 bits of flops) saves the ``E`` cycles of the bound at 20,022 cells and 3,308 flops on
the same target (synthesized during the design): the weight RAM is the smaller choice.

Verification status
~~~~~~~~~~~~~~~~~~~

The units have no unit bench of their own: the top-level Zstandard tests
(``test_top_zstd``, written from the specification apart from the RTL) exercise them through
the block decoder, whose compressed and compressed-error sets pass in both configurations.
Run on this RTL: ``make lint`` and ``make elab`` (both configurations), Verilator ``-Wall`` and slang on each unit as top with its checker bound (clean), the
``syn/elab.ys`` checks in Yosys on each unit as top (no latch, loop, undriven or multiply
driven net), and the two syntheses above (``amp_zstd_huf_tab``'s before the parser's
registered limits, which do not touch it). On the RTL with those limits: Verilator ``-Wall``,
slang and the ``syn/elab.ys`` checks on ``amp_zstd_fse_tab`` as top (with its checker bound
for Verilator), which pass, its synthesis above, and the runs of
``doc/units/zstd_decoder.rst``, "Hierarchical synthesis of the block decoder". During the
design the units were compared with the
reference model's table builds (``dv/model/ampmodel/zstd_fse.py``) on random and malformed
descriptions and weight lists, with the checkers bound and from random initial state, by a
harness that is not part of the repository; that is not a test of this repository.

