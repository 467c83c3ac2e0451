Compressed output definition
============================

The bytes that a compress job writes depend only on the descriptor and the source bytes: never
on memory latency, back-pressure, lane assignment or the cycle a job starts. This page defines
them exactly. The match-search lane, the match selector, the encoder and the reference model
(``dv/model``) implement this definition; the model is the executable form of it, and the
hardware must match it byte for byte.

The Deflate, zlib and gzip specifications named below are the DEFLATE Compressed Data Format
Specification, the ZLIB Compressed Data Format Specification and the GZIP File Format
Specification.

Notation: ``W`` is the lane width in bytes (8 in the server configuration, 4 in bring-up),
``NB`` the hash banks per lane (16, 4), ``HE`` the hash entries per lane (4096, 512), ``WIN`` the
compression window (32768, 4096) and ``TB`` the tokens per token-buffer half (16384, 4096).

Segments
--------

A compress job of ``N`` source bytes with ``L`` lanes (descriptor ``lanes``; 0 means all lanes of
the configuration, values above that are a descriptor error) is cut into ``n`` contiguous
segments:

* ``n = min(L, max(1, ceil(N / 65536)))``; if then ``ceil(N / n) > 524288``,
  ``n = ceil(N / 524288)`` (segments beyond the lane count run one after another).
* Segment ``i`` is primed with ``P_i = min(prime_len, start_i)`` bytes that precede it in the
  source (segment 0 has ``P_0 = 0``). Priming bytes enter the hash table and history but produce
  no tokens.
* When ``n`` is at most the lane count, the segments run side by side, and earlier segments
  get less work than later ones, so that their output sizes become known one after another
  while the later segments still run (``doc/units/segment_scheduler.rst``, "Output
  placement"). Segment ``i`` has the weight ``w_i = 9 - n + i`` (5, 6, 7, 8 for four
  segments; 6, 7, 8 for three; 7, 8 for two); ``C_k = w_0 + ... + w_{k-1}`` and
  ``C_n = n * (17 - n) / 2`` is the sum of all weights. With ``p = prime_len`` and
  ``M = ceil((N + (n - 1) * p) / 4096)`` (the work, priming included, in 4 KiB units), the
  work boundary ``k`` (``1 <= k <= n - 1``) is ``b_k = 4096 * ceil(C_k * M / C_n)`` and
  segment ``k`` starts at ``start_k = b_k - (k - 1) * p``; segment 0 starts at 0 and the last
  segment holds the rest, up to ``N``. So a segment's work, its priming and its own bytes,
  is about ``w_i / C_n`` of the whole, each boundary rounded up to 4 KiB of work. Examples:
  ``N = 524288``, four lanes, ``p = 8192``: ``M = 134``, sizes 106496, 118784, 139264 and
  159744; ``p = 32768``: 122880, 110592, 135168 and 155648. (With ``n > 1`` every segment
  but the first starts at least 32 KiB into the source, so ``P_i = p`` for ``i >= 1``; a side
  by side segment may hold more than 524288 bytes, at most ``16 / (17 - n)`` times that, and
  its priming and own bytes stay within the hash table's 20-bit positions.)
* When ``n`` is above the lane count, the segments run one after another: every segment but
  the last holds 524288 bytes and the last holds the rest.
* An empty job is one empty segment.

Each segment is compressed on its own (its own hash table, history and blocks), and the streams
of the segments are concatenated in segment order. Every segment but the last ends with an empty
stored block (``BFINAL = 0``, ``BTYPE = 00``, padding to the byte boundary, ``LEN = 0x0000``,
``NLEN = 0xFFFF``), so each segment starts on a byte boundary.

Positions
---------

Within a segment, position 0 is the first priming byte; the segment's own bytes are positions
``P .. E-1`` with ``E = P + S``. The input is processed in windows of ``W`` positions:
window ``k`` holds positions ``kW .. kW+W-1``. Window boundaries do not depend on ``P``.

Hash table
----------

Each lane has ``HE`` buckets in ``NB`` banks of ``HE / NB`` rows. A bucket holds two slots
(slot 0 newest, slot 1 older); a slot holds a valid bit, a position (20 bits) and the ``W`` bytes
that start at that position. The table is empty (all slots invalid) at the start of every
segment.

The hash covers ``K`` bytes, chosen by the descriptor's level: ``K = 3`` at level fast and
``K = 4`` at level default. For every position ``q`` with ``q + K <= E`` (a *hashed* position):

* level fast: ``x = in[q] | in[q+1] << 8 | in[q+2] << 16``;
* level default: ``x = in[q] | in[q+1] << 8 | in[q+2] << 16 | in[q+3] << 24``;
* at both levels ``h = ((x * 0x9E3779B1) mod 2**32) >> (32 - log2(HE))``;
  bank ``b = h mod NB``, row ``r = h div NB``.

Positions with ``q + K > E`` (the last ``K - 1`` positions of a segment, or all of a segment of
fewer than ``K`` positions) are not hashed: no look-up and no insertion.

Owners, shared reads and drops. In each window, for each bank ``b``, the hashed position of
the window with the lowest ``q`` whose bank is ``b`` *owns* bank ``b`` for that window; let
``r`` be its row. Every other hashed position of the window whose bank is ``b``:

* *shares* the owner's read when its row is ``r`` (it has the owner's bucket): it looks up the
  same bucket contents as the owner and gets its own candidates and length from them (section
  "Match length at a position"), but it does not insert;
* is *dropped* when its row is not ``r``: it neither looks up nor inserts, and it adds one to
  the lane's bank-drop count.

So in a run of one byte value, where every position of a window hashes to one bucket, every
position of the window looks up and only the first inserts.

Look-up and insertion. Every owning or sharing position ``q`` reads its bucket ``(b, r)`` as it
stood after all insertions of earlier windows (never of its own window). After the window the
owner's bucket becomes ``slot 0 = (valid, q_owner, in[q_owner .. q_owner+W-1])``,
``slot 1 = old slot 0``; a sharing position changes nothing. Bytes at or past ``E`` are stored
as 0x00. When two owning positions of different windows use the same bucket, the later window
sees the earlier window's insertion (the hardware forwards writes still in flight).

A consequence of the four-byte hash at level default: two positions whose first three bytes
agree and whose fourth bytes differ never have the same ``h`` in either configuration (their
``x`` differ by ``k * 2**24`` with ``0 < |k| < 256``; as the multiplier is odd, the product
changes in bits 24 to 31 and nowhere else, and ``h`` holds all of those bits since
``log2(HE) >= 8``). A candidate whose first three stored bytes match and whose fourth does not
therefore never meets its bucket, and as a hashed position has at least four bytes before
``E``, no position gets ``len(q) = 3`` at level default. At level fast the three-byte hash puts
every earlier position with the same first three bytes in the same bucket, so matches of every
length from 3 to 258 can be found (length 3, length code 257, among them). The rules below are
the same at both levels.

Match length at a position
--------------------------

For an owning or sharing position ``q`` and a valid slot with position ``c`` of the bucket that
``q`` read, the distance is ``d = q - c``. The slot is a candidate when ``1 <= d <= WIN``. Its
length is the number of leading indices ``i`` in ``0 .. W-1`` with ``q + i < E`` and
``stored[i] == in[q+i]``, stopping at the first index that fails. The best candidate is the one with the greater length; on equal
lengths, slot 0. ``len(q)`` is the best candidate's length and ``dist(q)`` its distance; when
``q`` is dropped, not hashed, has no candidate, or its best length is below 3, ``len(q) = 0``.

Match selection
---------------

The selector walks the segment from ``cur = P``:

.. code-block:: text

   while cur < E:
       L, D = len(cur), dist(cur)
       if level == default and 3 <= L < W and cur + 1 < E:
           L2, D2 = len(cur + 1), dist(cur + 1)
           if L2 > L:                      # one-position lazy evaluation
               emit literal in[cur]; cur += 1
               L, D = L2, D2              # taken without a further lazy check
       if L >= 3:
           if L == W:                      # full-window match: extend through history
               while L < 258 and cur + L < E and in[cur + L] == in[cur + L - D]:
                   L += 1
           emit match (L, D); cur += L
       else:
           emit literal in[cur]; cur += 1

Level fast is greedy (no lazy step). Look-ups, insertions and drops follow the section "Hash
table" whatever the selector does: the table's contents depend on the level only through the
hash width ``K``, never on the tokens chosen. As no position has ``len(q) = 3`` at level
default, the lazy step needs ``W > 4``: in the bring-up configuration (``W = 4``) every match at
level default is a full-window match and the lazy step never applies.

Blocks
------

The tokens of a segment are cut into blocks of at most ``TB`` tokens (the end-of-block code is
not counted): a block closes after its ``TB``-th token, and the last block of the segment holds
the rest (no empty block follows a block that closed at its ``TB``-th token).

Tail blocks. In a compress job cut into two or more segments (section "Segments"), a segment
coded with ``huff = dynamic`` or ``huff = auto`` also closes blocks at its tail boundaries, so
that its last blocks are short. Fixed and stored coding, and a job of one segment, keep the
rule above alone. Let the segment's own bytes be the source positions ``[P, E)``,
``G = TB / 8`` bytes (2,048 server, 512 bring-up), and for ``j = 0, 1, 2, 3``

.. code-block:: text

   b_j = P + W * floor((E - P - G * 2**j) / W)

each boundary kept only where ``E - P - G * 2**j >= W`` (so that ``b_j > P``). A block closes
after its ``TB``-th token, and also before the first token that starts at or after a kept
boundary, provided the block then holds at least one token. A match that starts before a
boundary and ends past it stays in its block; the next block begins with the first token that
starts at or after the boundary. The boundaries are at least ``G`` bytes apart (``b_0 - b_1 =
G``, ``b_1 - b_2 = 2G``, ``b_2 - b_3 = 4G``), so no match of at most 258 bytes passes two of
them. The last block of the segment holds the rest. For a long segment the blocks before
``b_3`` have ``TB`` tokens (the last of them fewer), then come blocks of the bytes
``[b_3, b_2)``, ``[b_2, b_1)``, ``[b_1, b_0)`` and ``[b_0, E)``: about ``4G``, ``2G``, ``G`` and
``G`` bytes, each cut again at ``TB`` tokens should it hold more. So the work that follows a
segment's search (the table build and the encoding of its last block) is about ``G / W``
cycles of tokens and one table build, not a block of ``TB`` tokens.

``huff`` chooses each block's coding:

* ``fixed``: one fixed-Huffman block (``BTYPE = 01``, Deflate specification, section 3.2.6) per token block.
* ``stored``: the segment's bytes (not its tokens) in stored blocks of 65535 bytes, the last
  holding the rest; an empty segment that ends the stream is one empty stored block. The
  segment is not searched (no look-ups, insertions or drops).
* ``dynamic``: one dynamic-Huffman block (``BTYPE = 10``) per token block, with the codes of
  the section "Dynamic codes" below.
* ``auto``: per token block, the cheapest of a stored, a fixed and a dynamic coding of that
  block, by the exact bit costs of the section "Block cost and the auto choice".

The last block of the last segment has ``BFINAL = 1``; after it the stream is padded with zero
bits to the byte boundary. An empty job with ``huff = fixed`` is one fixed block holding only the
end-of-block code (bytes ``03 00`` in raw form).

Bits are packed least-significant first into bytes; Huffman codes are sent most-significant bit
first, extra bits least-significant first (Deflate specification, section 3.1.1). Length and distance codes
and extra bits follow the Deflate specification, section 3.2.5.

Dynamic codes
-------------

The codes of a dynamic block depend only on the block's histograms. ``flit[s]`` (``s`` in
0..285) counts the block's literals and length symbols, with ``flit[256] = 1`` for the
end-of-block code; ``fdist[s]`` (0..29) counts its distance symbols (Deflate specification,
section 3.2.5). The same procedure, ``build(f, n, Lmax)``, makes the literal/length code
(``n = 286``, ``Lmax = 15``), the distance code (``n = 30``, ``Lmax = 15``) and the code-length
code (``n = 19``, ``Lmax = 7``):

1. **Symbols.** The symbols with ``f[s] > 0``. While there are fewer than two, the
   lowest-numbered symbol not yet taken is added with frequency 0 (a block without matches
   has distance symbols 0 and 1; a block of one distance symbol ``s`` adds 0, or 1 when
   ``s = 0``).
2. **Sort.** The taken symbols in ascending order of the key ``(f[s], s)``: by frequency, and
   on equal frequencies by symbol number. Call them ``a[0] .. a[m-1]``.
3. **Tree.** A Huffman tree by the two-queue method: queue A holds the sorted leaves, queue B
   the internal nodes in the order they are made (initially empty). Repeat ``m - 1`` times:
   take the lighter of the fronts of A and B, where a leaf is taken when its weight is less
   than *or equal to* the node's (an empty queue is never taken), then take the lighter of the
   fronts again by the same rule, and append to B a node whose weight is the sum of the two
   and whose children are the two taken. The last node made is the root, at depth 0; every
   other node and leaf lies one deeper than its parent. ``bits[d]`` counts the leaves at
   depth ``d`` (``d`` at most 31: a block of at most 16,385 symbols has no deeper leaf).
4. **Length limit** (the procedure of ITU-T T.81, Annex K.3, without its final step that
   reserves the all-ones code). For ``i`` from 31 down to ``Lmax + 1``: while ``bits[i] > 0``,
   let ``j`` be the largest index below ``i - 1`` with ``bits[j] > 0``, and do
   ``bits[i] -= 2; bits[i-1] += 1; bits[j+1] += 2; bits[j] -= 1``. Each step keeps the sum of
   ``bits[d] * 2**-d`` at 1, so the code stays complete.
5. **Lengths.** Walking the sorted symbols from ``a[m-1]`` down to ``a[0]``, the first
   ``bits[1]`` get length 1, the next ``bits[2]`` length 2, and so on up to ``Lmax``, so that
   the least frequent symbols get the longest lengths. Symbols not taken have length 0.
6. **Codes.** Canonical codes from the lengths (Deflate specification, section 3.2.2).

A dynamic block is sent as (Deflate specification, section 3.2.7):

* the 3-bit block header (``BFINAL``, ``BTYPE = 10``);
* ``HLIT = nlit - 257`` and ``HDIST = ndist - 1``, where ``nlit`` is one more than the highest
  literal/length symbol of non-zero length (at least 257, as symbol 256 always has a length)
  and ``ndist`` one more than the highest distance symbol of non-zero length (at least 2, by
  step 1);
* the code lengths ``len_lit[0 .. nlit-1]`` followed by ``len_dist[0 .. ndist-1]`` as one
  sequence, run-length coded as below (repeats may cross from the literal/length lengths into
  the distance lengths);
* the code-length code is ``build(fcl, 19, 7)``, where ``fcl[s]`` counts the uses of symbol
  ``s`` (0 to 18) in the run-length coding;
* ``HCLEN = ncl - 4``, where ``ncl`` is the number of code-length code lengths sent in the order
  16, 17, 18, 0, 8, 7, 9, 6, 10, 5, 11, 4, 12, 3, 13, 2, 14, 1, 15 after the trailing zero
  lengths of that order are dropped, and at least 4; then the ``ncl`` lengths, 3 bits each;
* the run-length symbols, each as its code-length code followed by its extra bits (2 bits for
  16, 3 for 17, 7 for 18);
* the block's tokens and the end-of-block code with the literal/length and distance codes.

Run-length coding of the length sequence: the sequence is cut into maximal runs of equal
values. A run of ``r`` zeros becomes symbol 18 (``11 <= k <= 138`` zeros, extra ``k - 11``) as
long as at least 11 zeros remain, taking ``k = min(remaining, 138)`` each time; then symbol 17
(3 to 10 zeros, extra ``k - 3``) if at least 3 remain; then each remaining zero as symbol 0.
A run of ``r`` copies of a non-zero length ``v`` becomes ``v`` once; then symbol 16 (3 to 6
repeats of the previous length, extra ``k - 3``) as long as at least 3 copies remain, taking
``k = min(remaining, 6)`` each time; then each remaining copy as ``v``.

Block cost and the auto choice
------------------------------

For a token block whose tokens cover ``B`` source bytes and that starts at output bit
position ``p`` (counted from the start of the segment's output, which is byte aligned), with
``X`` the extra bits of its tokens (``sum flit[s] * extra_len(s) + sum fdist[s] *
extra_dist(s)``, Deflate specification, section 3.2.5):

* stored: pieces of ``min(65535, remaining)`` bytes, at least one piece (``B = 0`` is one
  empty piece). The first piece costs ``3 + pad + 32 + 8 * b`` bits with ``pad = (5 - p) mod 8``
  (the bits from ``p + 3`` up to the byte boundary); every further piece starts aligned and
  costs ``3 + 5 + 32 + 8 * b``;
* fixed: ``3 + sum flit[s] * fixed_lit_len(s) + sum fdist[s] * 5 + X``
  (Deflate specification, section 3.2.6);
* dynamic: ``3 + 5 + 5 + 4 + 3 * ncl + sum over the run-length symbols of (code-length code
  length + extra bits) + sum flit[s] * len_lit[s] + sum fdist[s] * len_dist[s] + X``.

Under ``huff = auto`` a block is coded stored when the stored cost is at most both others;
otherwise fixed when the fixed cost is at most the dynamic cost; otherwise dynamic. A block
coded stored under ``auto`` carries the block's ``B`` source bytes in its pieces, with
``BFINAL = 1`` only on the last piece of the stream's last block. The next block starts at
``p`` plus the chosen cost; ``p`` restarts at 0 at every segment (its header, if any, and the
previous segment's closing empty stored block are whole bytes).

Framing
-------

* raw: the Deflate stream alone.
* zlib (zlib specification, section 2.2): ``CMF = 0x78`` in the server configuration (``CINFO = 7``, 32 KiB
  window) and ``0x48`` in bring-up (``CINFO = 4``, 4 KiB window); ``FLG`` has ``FDICT = 0``,
  ``FLEVEL = 1`` for level fast and ``2`` for level default, and ``FCHECK`` that makes
  ``CMF * 256 + FLG`` a multiple of 31 (``78 5E`` and ``78 9C`` in the server configuration).
  The trailer is the Adler-32 of the source, most significant byte first.
* gzip (gzip specification, section 2.3): ``1F 8B 08 00``, ``MTIME = 0`` (4 bytes), ``XFL = 04`` for level
  fast and ``00`` for level default, ``OS = FF``. The trailer is the CRC-32 of the source and
  the source length modulo 2**32, each least significant byte first.

The completion record's checksum is the Adler-32 of the source for zlib and its CRC-32 for raw
and gzip.
