Match-search lane
=================

``rtl/lane/amp_match_lane.sv`` and its sub-modules turn one segment's bytes, ``W`` a cycle, into
the segment's LZ77 tokens exactly as ``doc/compressed_output.rst`` defines them.
``amp_match_lane_flat`` is the same lane with flat ports (for unit synthesis and timing, and
for integrations without SystemVerilog interfaces). This page covers the search half
(hashing, hash table, candidate compare); ``match_selector.rst`` covers the selector and the
history buffer, which sit in the same lane.

Notation as in ``compressed_output.rst``: ``W`` bytes a window (8 server, 4 bring-up), ``NB``
banks (16, 4), ``HE`` buckets (4096, 512), ``R = HE / NB`` rows a bank (256, 128), ``WIN``
window (32768, 4096). Window ``k`` holds positions ``kW .. kW+W-1``.

Function
--------

* Hash every position ``q`` of a window with ``q + K <= E`` (the multiplicative hash of the
  definition over ``K`` bytes: ``K = 3`` at level fast, ``K = 4`` at level default), giving
  bank ``b`` and row ``r``.
* Per bank, the lowest hashed position of the window that maps to it owns it; another hashed
  position of that bank with the owner's row shares the owner's read; every other position
  of that bank is dropped and counted.
* Each owner reads its bucket and inserts itself, one window a cycle for all banks (the
  write follows the read by one cycle and is forwarded to the next window's read).
* Each looking-up position (owner or sharer) compares both slots of its bank's bucket with
  its own bytes and gets the best candidate's length and distance (``len(q)``, ``dist(q)``).
* Pass the window's lengths, distances and bytes to the selector.

Interfaces
----------

=================== =============================================================================
Port                Meaning
=================== =============================================================================
``clk_i, rst_ni``   core clock, synchronous active-low reset
``seg``             ``amp_seg_if.dst``: segment command; the lane uses ``level`` and ``prime_len``
``strm``            ``amp_strm_if.dst #(W)``: the segment's ``P + S`` bytes from the first priming
                    byte, one window a beat, every beat full but the last (``last`` set, with its
                    byte count; a beat of 0 bytes is allowed there). ``user[0]`` is not used: the
                    lane counts positions and takes ``P`` from ``prime_len``
``tok``             ``amp_tok_if.src #(W)``: the selected tokens in order, ``count`` per beat,
                    ``in_bytes`` (sum of the beat's token lengths, a literal counting 1),
                    ``last`` on the segment's final beat (it may carry 0 tokens). A beat
                    spans at most about ``258 + 2W`` bytes from its first token's start to
                    its end (a match extended from earlier windows, then the tokens that
                    start in its window); the token buffer's tail boundaries rely on that
                    being below ``TB / 8`` (``doc/units/token_buffer.rst``), and its
                    checker asserts it
``drop_count_o``    positions dropped by bank conflicts in one cycle (0 to ``W - 1``; a
                    position sharing its owner's read is not dropped), registered: it shows
                    the count of the cycle before
``bank_drops_o``    running 32-bit count of dropped positions, wraps, cleared by reset only;
                    in every cycle it includes that cycle's ``drop_count_o``
``busy_o``          a segment is open or tokens are still in the lane
``stall_o``         search-stage stall (the debug unit's STALL stage 1): a window is offered on
                    ``strm`` while a segment runs and the lane has no output credit for it
                    (section "Pipeline"); combinational from ``strm.valid`` and registers
``win_hash``        ``amp_dbg_win_if.tgt``: reads of the hash table's rows (section "Debug
                    window")
=================== =============================================================================

The lane takes a segment command as soon as the previous segment has left the input register
F (its three drain steps are done), while that segment's last windows are still in the stages
behind F, when its hash table is ready (not sweeping, section "Hash table") and fewer than 7
segments are in the lane (counted from the command to the push of the segment's last beat).
The segment's ``level`` and ``prime_len`` are registered with the command and travel with
each of its windows; its first window carries a first flag. The hash table starts the
segment's epoch when that window leaves stage B, and the selector starts the segment's state
(priming skip, level) when that window enters S3, so the windows of two segments may follow
each other through every stage without a gap.
Beats with no token are not sent, except the final one, which always is.

Pipeline
--------

One window enters every cycle. The pipeline never stalls: behind the input register F no
stage waits for another, and each stage's registers load when a window enters the stage (its
valid bit), so no enable reaches more than one stage. A stage that holds no window carries a
cleared valid bit.

Credits. The output FIFO (``FifoDepth`` beats: server 19 in ``amp_fifo_ram``, bring-up 17 in
``amp_fifo_sync``) has a credit per beat
(``amp_credit_cnt``). A window takes a credit when it leaves F as a job (the shift that makes
window ``k + 1`` the next job, on an input beat or a drain step); the end marker takes none.
Every window pushes exactly one beat at S5, also one with no token, so the FIFO always has
room and S5 never waits. The FIFO's read side drops beats with no token, except a segment's
last, without showing them on ``tok``, and each beat that leaves (shown or dropped) returns
its credit. ``strm.ready`` and the drain steps wait only for a credit, from registers, so
``tok.ready`` has no combinational path into the lane. The depth is the credit loop: the
credit register, job register to the selector's input (H1, H2, A, B, C1, C2, C3 and the
compare's output: 8), the selector's wait for the next window (1), S0 to S5 (5), the FIFO
from write to read (1 in flops, 3 in RAM) and the credit register again (1); with fewer beats the lane would not take a window every
cycle. ``stall_o`` is high while a window waits on ``strm`` for a credit during a segment.

.. code-block:: text

   strm -> F -> H1 -> H2 -> A -> B -> C1 -> C2 -> C3 -> S0 -> S1 -> S2 -> S3 -> S4 -> S5 -> FIFO
          (credit)              |    ^                              |                 -> tok
                                |    | forwarded word               |
                        NB bucket RAMs (row = epoch,         history RAM (2 banks)
                        slot 0, slot 1)                      last 2 windows (flops)
                        read in B, write of the row in C1

   F .. C3: this page; S0 .. S5 and the history: match_selector.rst

======= =========================================================================================
Stage   Work in one 2 ns cycle
======= =========================================================================================
F       input register: a three-window shift register (windows ``k``, ``k+1``, ``k+2``) with a
        valid bit per byte (byte valid = position below ``E``; bytes at or past ``E`` are 0x00).
        Window ``k`` becomes a job when window ``k+2`` arrives, or during the three drain steps
        after the ``last`` beat (the third drain step makes an end marker)
H1      for each of the ``W`` positions: ``x = in[q] | in[q+1] << 8 | in[q+2] << 16``, with
        ``in[q+3] << 24`` at level default (the fourth product forced to 0 at level fast,
        from the level that travels with the window); four products of one byte by ``0x9E3779B1``, each cut to the bits
        that reach bit 31 after its shift by 0, 8, 16, 24 (8 x 32-bit, 8 x 24-bit, 8 x
        16-bit, 8 x 8-bit constant multiplies)
H2      32-bit sum of the four products; ``h`` = top ``log2(HE)`` bits; bank = low
        ``log2(NB)`` bits of ``h``, row = the rest; hashed = byte ``q + K - 1`` valid (chosen in F by the level)
A       owner selection: for each bank a priority encoder over the ``W`` positions (lowest
        hashed position wins). Bank-indexed steering: each bank's request (valid, row and
        the owner's offset in the window) is a ``W``:1 multiplexer selected by that bank's
        owner one-hot (registered at the arbiter). Shared reads: a hashed position
        that does not own its bank looks up when its row equals the row steered to its bank
        (an ``NB``:1 multiplexer of the row and a row compare per position); dropped =
        hashed and neither owner nor sharer; drop count (popcount). Each position keeps its
        bank number and look-up flag for C1
B       bank request registers: each bank registers its request (valid, row, owner offset)
        beside its RAM and reads its row (both slots and the row's epoch) from that register,
        so the RAM's address and enable come from a local register and the arbiter's outputs
        have a whole cycle to cross the lane to the banks
C1      per bank: the RAM row, or the forwarded row when the previous window wrote the same
        row in this cycle; the row's slots are valid when its epoch is the current one; the
        bank writes the updated row (next section). Per position: its bank's two slots (an
        ``NB``:1 AND-OR on the position's bank number), ``W + 1`` byte compares of the
        stored bytes with the position's own bytes ``in[q .. q+W]`` (each gated by that
        byte's valid bit), ``LanePosW``-bit distance ``d = q - c``; the window's bytes of
        windows ``k .. k+2`` and its position travel from H1 to C1 beside the request
C2      per position and way: leading-equal count over ``W`` bytes (``len``) and over
        ``W + 1`` bytes (``len2``); candidate = slot valid and ``d <= WIN``; best slot:
        greater ``len``, slot 0 on a tie; lengths below 3 give 0; ``mlen = len2`` when
        ``len = W`` else ``len``; ``ext = (len2 = W + 1)``
C3      a position that neither owns nor shares its bank gets length 0
======= =========================================================================================

Latency, counted by stage with windows back to back: window ``k`` becomes a job in the cycle
after the beat of window ``k+2`` is taken (the hash needs ``W + 3`` bytes from each position);
its results leave C3 8 cycles later; the selector holds it one more cycle for window ``k+1``
and adds 5 stages and the output FIFO (``match_selector.rst``). So the tokens of window ``k``
are on ``tok`` 16 cycles after the beat of window ``k+2`` is taken, and the tokens of the
segment's last window 18 cycles after the ``last`` beat is taken (three drain steps); a
server lane, whose FIFO is in RAM, adds two cycles to both.

Throughput: one window (``W`` bytes) a cycle whenever ``strm.valid`` is high and ``tok`` is not
back-pressured for long enough to use up the 17 credits; no stage ever holds back a window for
a conflict (conflicts drop positions, as the definition says). Between segments the input
waits 4 cycles from a segment's ``last`` beat to the next segment's command (three drain
steps, then the command), whatever is still in the stages behind F.

Hash table: double banks, read and write in one cycle
-----------------------------------------------------

Each of the ``NB`` banks is one ``amp_ram_2p`` (one read port and one write port, used in the
same cycle) of ``R`` rows; a row is a whole bucket:

=============== ========= ======================================================================
Field           Bits      Meaning
=============== ========= ======================================================================
``epoch``       7         the segment that last wrote the row; the row is empty unless it equals
                          the table's current epoch (0 is never current)
``s1_valid``    1         slot 1 holds a position
``s1``          20 + 8S   slot 1: position and ``S = W + 1`` bytes
``s0``          20 + 8S   slot 0 (newest): position and bytes; valid whenever the row is current
=============== ========= ======================================================================

That is 192 bits a row in the server configuration and 128 in bring-up (``S`` = 9 and 5),
exactly three and two macro columns.

Each bank with an owner does, at the owner's row ``r``:

* B: read row ``r`` from the bank's request register (the data arrive in C1).
* C1: take the RAM's row, or the forwarded row (below); its slots are valid when its epoch is
  current; write row ``r`` with the current epoch, slot 0 = the owner (position, and the
  ``W + 1`` bytes cut from the lane's window at the owner's offset), slot 1 = the old slot 0,
  ``s1_valid`` = the old row was current. The write issues in the cycle after the read.

So every RAM sees at most one read and one write a cycle at the core clock, and no RAM runs at
a double-speed clock. Slot 0 and slot 1 keep fixed places in the row, so no flag says which
is newer, and an empty row needs no flag either: its epoch is old.

Forwarding. The write of window ``k`` issues in the cycle in which window ``k + 1`` (when it
follows without a bubble) reads. When window ``k + 1``'s owner of the bank reads the row that is
being written, the bank registers the written row in that cycle and takes it instead of the
RAM's read in C1 (a row compare and a 2:1 multiplexer per bank; the flag and the row load
with the read). Window ``k + 2`` and later
read after the write has completed. So a bucket written by one window is always seen by the
next window that reads it, and the RAMs' read-during-write behaviour never matters.

Writes are steered bank-indexed: each bank takes its one request (row and owner offset) from
stage A (a ``W``:1 multiplexer per bank, selected by the bank's owner one-hot), so there is no
position-to-bank crossbar of ``W`` write requests. The window's bytes travel once per lane from
A to C1, and each bank cuts its owner's ``W + 1`` bytes from them when it writes. The compare
runs per position (C1, C2): each position takes its bank's two slots through an ``NB``:1
multiplexer, because a sharer compares the owner's bucket with its own bytes.

Table clear. A segment only increments the table's epoch (7 bits), in the cycle its first
window leaves stage B, so the rows written by earlier segments read as empty from that
window on, while the previous segment's last window (in C1) still writes with its own epoch;
nothing else is cleared. The epochs run 1 to 127. After reset, and when the lane is idle
(every segment's last beat pushed) with epoch 127 given to a segment, the table
sweeps: it writes every row of every bank with epoch 0, one row a cycle (``R`` cycles: 256
server, 128 bring-up), with ``seg.ready`` low, then starts again at epoch 1. A sweep costs
``R`` cycles every 127 segments; it never changes a token. The RAMs' contents after power-up
are never used: the first segment starts after the reset sweep.

Why ``W + 1`` bytes a slot. The definition compares ``W`` bytes; the one extra byte is the first
byte of the extension of a full-window match. The selector then knows, in the window where a
full-window match starts, whether the byte after its first ``W`` bytes still matches; the
match's first history compare is in the next window, from offset 1 on (offset ``W``, the next
window's byte 0, for a match at offset ``W - 1``), never at offset 0, which keeps every beat
within ``W`` tokens (``match_selector.rst``). Tokens are unchanged: ``len`` and the slot choice
use only the first ``W`` bytes, and ``mlen`` is the definition's extension loop carried one
byte further, on the same input byte the history would return (stored bytes at or past ``E``
are 0x00 and never compared, as the position byte's valid bit gates each compare).

Hazards
-------

* Two owners of one bucket in one window cannot happen: they would own the same bank. A
  sharer reads the bucket as its owner does (before the owner's insertion), because both take
  the same read data; the owner's insertion is seen from the next window on.
* Owners of the same bucket in consecutive windows: the later takes the forwarded row of the
  earlier window's insertion (previous section). Windows separated by input gaps read
  the RAM after the write has completed. Tested by the unit testbench's bank-conflict and
  period-``W`` cases (``dv/tests/unit/test_match_lane.py``).
* Back-pressure: a window enters the search stages only with an output credit, and from there
  it moves one stage a cycle to the FIFO, so the tokens do not depend on back-pressure or on
  input gaps (a gap is a cycle with no window in a stage). The table's rows are used in the
  cycle after their read; the history's read word is used when the next window reaches S3,
  after any gap, and the RAM wrapper holds it while no read issues (``match_selector.rst``).
* Positions are ``amp_pkg::LanePosW`` = 20 bits. ``amp_match_lane`` checks at elaboration
  that ``2**LanePosW`` covers the longest segment with the most priming and a window of
  rounding (``SegBytesMax + MaxPrimeBytes + W = 524288 + 32768 + W``); the table, the compare
  and the slot layout take the same parameter.

Debug window
------------

``win_hash`` (``amp_dbg_win_if.tgt``; the debug unit's target WIN_HASH of the lane) reads the
hash table's rows as 32-bit words. A request is taken when no other is outstanding; it is
served in the first cycle in which the RAMs' read port is free: no bank request in B, no row
write (a window in C1) and no sweep. The debug read then reads the addressed bank's row, and
the word is answered two cycles later (three cycles after the request is taken, when the
lane is idle). While windows pass every cycle the read waits; when the lane is idle (no
segment) or held at a block boundary (the token buffer takes no beat, so the lane runs out of
credits and its stages empty) it is served at once. The read never meets a write of the same
row, and nothing of the lane reads a RAM's output in the cycle after it, so it changes no
token.

Word address ``a = (bank * R + row) * RW + word``, with ``RW`` = 16 words a row in the server
configuration and 8 in bring-up (the row's words rounded up to a power of two); an address of
``NB * R * RW`` or more (65,536 server, 4,096 bring-up) answers ``rsp_err``. Words of a row:

======= ===================================================================================
Word    Bits
======= ===================================================================================
0       6:0 the row's epoch; 8 the row's slot 1 valid field; 16 row current (its epoch is
        the table's epoch and not 0, so its slots hold positions of the running or last
        segment);
        30:24 the table's epoch; other bits 0
1       slot 0 (newest): 31 slot valid (the row is current); 19:0 the position
2 ..    slot 0's ``S = W + 1`` bytes, four to a word, byte 0 (the byte at the position) in
        bits 7:0: words 2 to 4 server (byte 8 alone in word 4), words 2 to 3 bring-up
next    slot 1 (older), the same layout: words 5 to 8 server, 4 to 6 bring-up; bit 31 of
        its first word is the row being current and its slot 1 valid field set
rest    0 (words 9 to 15 server, 7 bring-up)
======= ===================================================================================

What was run: the bound checker (``dv/assertions/amp_lane_chk.sv``: one answer per taken
request, none without, the request held with its address until taken, the debug read only in
a cycle without a bank request, row write or sweep) in the lane's unit tests, which make no
debug read; at the top level ``test_top_dbg_win_hash`` reads the rows of one level-fast and
one level-default job at a job boundary in both configurations and compares them with the
reference model's table (positions, bytes, slot 1 valid, current and epoch fields; the
unused words on eight rows) and passes.

RAMs and ASAP7 mapping
----------------------

* Buckets, server: 16 RAMs of 256 x 192 (one per bank), each 6 ``fakeregfile_128x64``
  (2 rows, 3 columns): 96 macros.
* Buckets, bring-up: 4 RAMs of 128 x 128, each 2 ``fakeregfile_128x64`` (1 row, 2 columns):
  8 macros.
* History (selector), server: 2 RAMs of 2048 x 64, each 16 ``fakeregfile_128x64``: 32 macros.
* History (selector), bring-up: 2 RAMs of 512 x 32, each 4 ``fakeregfile_128x64`` (32 of 64
  bits used): 8 macros.
* Per bank registers: the request (B), the pending write's row and owner offset, the
  forwarding flag and one forwarded row (192 bits server, 128 bring-up).
* Output FIFO: beats of ``W`` tokens with count, input bytes and last. Server: 19 beats of 225
  bits (4,275 bits, past the flop limit ``amp_pkg::FlopArrayMaxBits`` of 4,096), an
  ``amp_fifo_ram`` whose RAM the wrapper maps to macros; its two more cycles from write to read
  are in the credit loop. Bring-up: 17 beats of 119 bits (2,023 bits), flops. (A 17-beat flop
  FIFO in the server lane, 3,825 bits, was refused by the flow, which counts the array at 32
  words: 7,200 bits.)

Counted on the elaborated lane, not from a synthesis report: Yosys ``read_slang
--ignore-assertions -D AMP_ASAP7_MACROS`` of ``amp_match_lane_flat`` with the register-file
macros as black boxes, then ``hierarchy`` and ``stat`` give 128 ``fakeregfile_128x64`` a server
lane and 16 in bring-up (224 and 24 before the bucket rows and the ``W + 1``-byte slots); after
``proc``, ``stat -width`` gives 13,080 register bits a server lane (31,173 before). The token
buffer's macros are not in these counts.

The wrapper picks the shape with the least macro area among those within its 64-macro limit.
All table RAMs need one read and one write a cycle, so they use the one-read one-write
``fakeregfile`` macros.

Timing
------

Bring-up lane, free-running pipeline (this page as it stands), measured by
``make synth SYNTH_TOP=amp_match_lane_flat CONFIG=1`` (pre-placement timing at the slow
corner, 500 MHz, ``syn/unit.sdc``; ideal clocks, no wire load): 41,085 cells, 6,293 flops
(``DFFHQx4``), 16 ``fakeregfile_128x64`` macros (8 for the hash table, 8 for the history),
9,972 square micrometres; worst setup slack +632.2 ps, total negative slack 0. The five worst
paths all run from the history RAM's read data through the selector's S3 loop (rotation,
extension compare, stop, entry choice, the next read's enable) into the history RAM's read
enable (``match_selector.rst``, "Extension through the history"); no path of the search
stages or of the output FIFO and its credits is among them. The server lane was not
synthesized again (its ``W = 8`` makes that loop longer).

The figures below are for the server lane, measured before the bucket rows, the epoch, the
shared reads and the free-running pipeline; they have not been measured again (known
issues). Pre-placement timing at the slow corner (500
MHz; ``syn/unit.sdc``: 20% of the period as delay on every input and output; ideal clocks,
no wire load), measured on the whole lane by
``make synth SYNTH_TOP=amp_match_lane_flat CONFIG=0 MACROS="<the RAM macros>"``: worst setup
slack +493.6 ps, total negative slack 0. The worst paths are in the selector's S3 loop (the
extension compare into the match length and distance registers, ``match_selector.rst``). Worst
slack by stage of this page: H1 +681.5 ps, A +1009.8 ps, T (``live`` and ``newest`` flops)
+1087.1 ps, write and forwarding registers +1121.9 ps, C1 (RAM or forwarded word, byte compares
and distance subtract) +658.8 ps; the history RAM's read enable +610.7 ps; the output FIFO
+700.4 ps. About 201,000 cells and 224 ``fakeregfile_128x64`` macros (89,259 square
micrometres). Nothing is placed or routed at this point, so wire delays are not in these
figures.

Measured throughput
-------------------

From the repository root,
``AMP_BUILD=<build folder> python -m pytest dv/tests/unit/test_match_lane.py`` runs, among the
unit tests, ``ml_test_throughput``: a text-and-binary mix segment of ``2048 W`` bytes (chunks
of about 2 KiB, alternately text-like and binary-like, with copies of earlier chunks) at level
fast and at level default, and the same bytes primed with 1 KiB at level fast, with
``tok.ready`` high and no input gap; the tokens are checked against the model as in every lane
test. Sustained input rate from the first to the last accepted beat, lowest of the three: 8.0
bytes a cycle in the server configuration (16,384 bytes in 2,048 cycles) and 4.0 bytes a cycle
in bring-up (8,192 bytes in 2,048 cycles): one window every cycle, no idle cycle.

Definition notes
----------------

* A position that owns or shares a bank but has no candidate, or that is dropped, gets length
  0; the bank-drop count includes priming positions (they are hashed).
* ``E`` is taken from the input stream (bytes received up to the ``last`` beat), so a
  segment shortened by an abort ends where its input ends.
