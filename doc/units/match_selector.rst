Match selector
==============

``rtl/lane/amp_match_sel.sv`` (with ``amp_match_sel_plan.sv`` and ``amp_lane_history.sv``)
walks a segment from position ``P`` and emits literal and match tokens exactly as the
"Match selection" pseudocode of ``doc/compressed_output.rst`` does: greedy at level fast,
one-position lazy at level default, and extension of full-window matches through the history
up to 258 bytes. It takes one window of ``W`` positions a cycle from the match-search lane
(``match_search_lane.rst``) and never falls below that rate.

Input per window ``k`` (from the lane's C3 stage): for each offset ``o``: ``len`` (0, or 3 to
``W``), ``mlen`` (``len``, or ``W`` to ``W + 1`` when ``len = W``: the match after the
extension over the next byte, which the bucket slot holds), ``ext``
(``mlen = W + 1``: the extension goes on in the history), ``dist``, the byte and its valid
bit; and an end marker after the segment's last window.

Tokens and slots
----------------

Each token starts at one position, so each window offset is a slot for at most one token: a
literal of the byte, or a match ``(mlen[o], dist[o])``. One more slot, first in the window,
carries a match whose extension ends in this window. A match is emitted in the window that
holds its first byte, except an extended match, which is emitted in the window that holds its
last byte. When the byte after an extended match would be offset 0 of the next window, that
byte's compare is done one window early (the lookahead byte, offset ``W`` below), so the match
is known to end in time. So a beat never carries more than ``W`` tokens: an extended match
whose last byte is at offset ``e - 1`` leaves offsets ``e .. W-1`` for other tokens, and one
whose last byte is at offset ``W - 1`` is alone in its beat.

Decisions inside a window
-------------------------

Decision point ``p`` (a position where the pseudocode's loop body starts) in state "normal":

* lazy: level default, ``3 <= len[p] < W`` and ``len[p+1] > len[p]`` (``p+1`` may be offset 0
  of the next window: the selector waits for that window). Literal at ``p``; the match at
  ``p+1`` is taken without a further lazy check. When ``p = W - 1`` that match is the first
  decision of the next window in state "forced".
* match: ``len[p] >= 3``: match at ``p`` of ``mlen[p]``.
* literal otherwise.

A match at ``m`` with ``ext[m]`` covers ``m .. m+W`` and goes on in window ``k + 1`` at offset
``m + 1`` in state "extend" (offset ``W`` when ``m = W - 1``: window ``k + 1`` is covered and
only byte 0 of the one after is compared). Any other match or literal gives the next decision
point ``p + length``, in this window, the next, or the one after (then the next window is
covered and skipped). The states entering a window are therefore: normal at offset ``e`` (0 to
``W-1``), forced (offset 0), extend at offset ``e`` (1 to ``W`` in the first history window,
then 0) with the match's distance ``D`` and length so far ``L``, each possibly preceded by whole
windows to skip (one after a long match, ``P / W`` at the segment start, then normal at ``P mod
W``).

Pipeline
--------

======= =========================================================================================
Stage   Work in one 2 ns cycle
======= =========================================================================================
S0      holds window ``k`` until window ``k+1`` (or the end marker) arrives, to give ``len`` of
        offset 0 of ``k+1`` to the lazy test
S1      plan, per offset: the decision (lazy, match, literal), the slot tokens, the next
        decision point (one-hot) or the window exit; per offset ``m``: the extend exit (no skip,
        offset ``m + 1``, ``D = dist[m]``, the history word ``k + 1 - ceil(D / W)``, the byte
        rotation ``-D mod W``, register source when ``D <= 2W``)
S2      chain tables, for every entry (offsets 0 to ``W-1``, forced, none): the decision points
        reached (a ``W``-step ripple: reached[p] = entry or a reached point whose next is p),
        the slot tokens emitted, and the exit state (the reached point whose next leaves the
        window, as an AND-OR of one-hot terms)
S3      loop: from the state registers pick the entry and the exit (a ``W+2``:1 multiplexer);
        in state extend first run the extension compare (below); write window ``k`` to the
        history; issue the history read for the next window when the state is extend
        (speculative: the match may stop) or when the chosen exit is extend (a match that
        starts in this window)
S4      slot tokens (literal or match values), the extended match's token, prefix counts
S5      compaction: output token ``i`` is the slot whose prefix count is ``i`` (AND-OR);
        ``count``, ``in_bytes`` (sum of token lengths); push into the output FIFO, for
        every window (the FIFO's read side drops a beat with no token unless it is the
        segment's last)
======= =========================================================================================

Only S3 is a loop (its state feeds itself); everything the loop needs from a window (the exit
of every possible entry) is computed in S1 and S2 before it, so the loop is one multiplexer
after the extension compare. Latency from the lane's C3 stage to the output FIFO: S0 waits one
window (or the end marker), then 5 cycles; the FIFO adds one.

Extension through the history
-----------------------------

State extend at offset ``e`` in window ``c`` with distance ``D`` and length ``L``: for offsets
``i = e .. W`` (offset ``W`` is byte 0 of window ``c + 1``, which S0 adds to window ``c``)
compare
``in[cW + i]`` with ``in[cW + i - D]``. The match stops at the first ``i`` where the compare
fails (a byte at or past ``E`` always fails) or where ``L + i - e = 258``. Stopping at
``i < W``: the token ``(L + i - e, D)`` is emitted and the chain continues from entry ``i`` in
the same window. Stopping at ``i = W``: the token is emitted, the next window starts normal at
0. Otherwise ``L += W - e`` and window ``c+1`` is extend at 0.

Source bytes. For ``D <= 2W`` the bytes ``cW - D .. cW + W - D`` lie in windows ``c-2 .. c``,
which S3 keeps in registers (a ``2W``:1 byte multiplexer per offset, selected by the
registered ``D``). For ``D > 2W`` they come from the history RAM: ``W`` bytes a cycle at any
byte address, as two consecutive ``W``-byte words (even and odd word banks, one read each)
rotated by ``-D mod W``. The history holds the last ``WIN`` bytes, written one window a cycle
in S3 (priming windows too); a word read for window ``c`` in the cycle S3 holds window
``c - 1`` only needs windows up to ``c - 2``, already written, and never a word that window
``c - 1``'s write replaces.

Read timing. The read for window ``c`` issues when S3 holds the window before it: for the
first history window of a match, in the cycle the loop chooses the match, at the word of the
chosen exit (the entry's AND-OR of the S2 exit words, so the read address is an output of the
loop logic: RAM data of an extension, compare, entry choice, then the address); for each
further window, speculatively at the next word whenever the state is extend (unused if the
match stops), from a register plus one.

Why the read data are not registered before the loop. A register on the history's read data
puts two cycles between a read and its use, so the read for window ``c`` would issue when S3
holds window ``c - 2``. For the first history window of a match that is one cycle before the
loop chooses the match, and when an extension stops inside window ``c - 1`` and a new match
with an extension starts after it in the same window, the chosen match (so its distance and
word) depends on that window's own extension compare: the read address cannot come from a
register without a second read port per possible entry (up to ``W``), a bubble in S3 (the
pipeline does not stall) or a change of the selection rules (the rules are fixed by
``compressed_output.rst``). So the loop keeps the history's read data, and its read address,
in one cycle: RAM data, rotation, extension compare, stop, entry, the exit's word, the RAM
address. Only the case above uses the whole path; in every other window the entry comes from
the state registers. Measured in "Timing" below (``doc/known_issues.rst``).

Lengths of at most 258: ``L`` starts at ``W + 1`` and the cap stops it at 258 exactly.
Distances: ``dist`` is 1 to ``WIN`` (16 bits; 32768 fits as ``0x8000``).

Handshakes and hazards
----------------------

* The selector never stalls: each stage's registers load when a window enters the stage, and
  a cycle without a window (a gap in the input) leaves the stage's state as it was. The
  history RAM is read and written only in cycles where S3 takes a window, and holds its read
  data otherwise, so gaps do not change what the extension compares.
* S5 pushes one beat for every window into the lane's output FIFO (17 beats,
  ``amp_fifo_sync``), also a beat with no token; the lane's credits reserve a FIFO entry for
  every window before it enters the search stages, so the push always fits, and the FIFO's
  read side drops the beats with no token except a segment's last
  (``match_search_lane.rst``, "Pipeline").
* The end marker makes S0 release the last window with ``last``. The next segment's windows
  may follow at once: its first window carries the first flag, the priming length and the
  level; S0 restarts the window index at it, S1 takes each window's own level, and S3 enters
  the first window in the segment's start state (skip ``P / W`` windows, then normal at
  ``P mod W``) instead of the state registers, so nothing of the previous segment's state
  reaches it. The history and the last two windows' registers keep the previous segment's
  bytes, which no match of the new segment reaches (its distances stay inside the
  segment).

RAM
---

History: two ``amp_ram_2p`` (even and odd words) of ``WIN / (2W)`` words of ``8W`` bits: server
2 x 2048 x 64 (16 ``fakeregfile_128x64`` each), bring-up 2 x 512 x 32 (4 each). One write
(window ``c`` into bank ``c mod 2``) and one read per bank per cycle.

Timing
------

In the bring-up lane (``make synth SYNTH_TOP=amp_match_lane_flat CONFIG=1``, free-running
pipeline) the S3 loop is the worst path: history RAM read data (218 ps from the clock) to the
history RAM's read enable, arriving at 1,317.8 ps, worst setup slack +632.2 ps before
placement (``match_search_lane.rst``, "Timing"). The server selector was not measured again.

The figures below were measured before the history read of a match's first window came from
the loop (one-byte slot extension); they have not been measured again (known issues).
Pre-placement timing at the slow corner (500 MHz, ``syn/unit.sdc``: 20% of the period as delay
on every input and output), measured by
``make synth SYNTH_TOP=amp_match_sel CONFIG=0 MACROS="<the RAM macros>"``: worst setup slack
+320.6 ps, on ``beat_in_bytes_o`` (the S5 sum of the token lengths, which goes straight into the
lane's output FIFO); worst register-to-register path +769.1 ps (S3: the extension compare into
the extended match's length); worst path from ``hist_pair_i`` +601.6 ps. About 16,400 cells.
Inside the whole lane (``match_search_lane.rst``, Timing) the S3 loop is the lane's worst path.
