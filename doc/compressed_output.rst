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
* When ``n`` is at most the lane count, the segments run side by side and are balanced so
  that every lane does the same work, priming included:
  ``U = 4096 * ceil((N + (n - 1) * p) / (4096 * n))`` with ``p = prime_len``; segment 0 holds
  ``U`` bytes, segments ``1 .. n-2`` hold ``U - p`` bytes each, and the last segment holds the
  rest. (With ``n > 1`` every segment starts at least 32 KiB into the source, so ``P_i = p`` for
  ``i >= 1``.)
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

For every position ``q`` with ``q + 3 <= E`` (a *hashed* position):

* ``x = in[q] | in[q+1] << 8 | in[q+2] << 16``;
  ``h = ((x * 0x9E3779B1) mod 2**32) >> (32 - log2(HE))``;
  bank ``b = h mod NB``, row ``r = h div NB``.

Positions with ``q + 3 > E`` are not hashed: no look-up and no insertion.

Bank conflicts. In each window, for each bank, the hashed position of the window with the
lowest ``q`` whose bank is ``b`` owns bank ``b`` for that window; every other hashed position of
the window that maps to ``b`` is *dropped*: it neither looks up nor inserts, and it adds one to
the lane's bank-drop count.

Look-up and insertion. Every owning position ``q`` reads its bucket ``(b, r)`` as it stood after
all insertions of earlier windows (never of its own window), and then the bucket becomes
``slot 0 = (valid, q, in[q .. q+W-1])``, ``slot 1 = old slot 0``. Bytes at or past ``E`` are
stored as 0x00. When two owning positions of different windows use the same bucket, the later
window sees the earlier window's insertion (the hardware forwards writes still in flight).

Match length at a position
--------------------------

For an owning position ``q`` and a valid slot with position ``c``, the distance is
``d = q - c``. The slot is a candidate when ``1 <= d <= WIN``. Its length is the number of
leading indices ``i`` in ``0 .. W-1`` with ``q + i < E`` and ``stored[i] == in[q+i]``, stopping
at the first index that fails. The best candidate is the one with the greater length; on equal
lengths, slot 0. ``len(q)`` is the best candidate's length and ``dist(q)`` its distance; when
``q`` is dropped, not hashed, has no candidate, or ``len(q) < 3``, ``len(q) = 0``.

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

Level fast is greedy (no lazy step). Every position is hashed and inserted whatever the
selector does, so the table's contents never depend on the level.

Blocks
------

The tokens of a segment are cut into blocks of at most ``TB`` tokens (the end-of-block code is
not counted): a block closes after its ``TB``-th token, and the last block of the segment holds
the rest. ``huff`` chooses each block's coding:

* ``fixed``: one fixed-Huffman block (``BTYPE = 01``, Deflate specification, section 3.2.6) per token block.
* ``stored``: the segment's bytes (not its tokens) in stored blocks of 65535 bytes, the last
  holding the rest; an empty segment that ends the stream is one empty stored block.
* ``dynamic`` and ``auto``: defined with the Huffman table builder.

The last block of the last segment has ``BFINAL = 1``; after it the stream is padded with zero
bits to the byte boundary. An empty job with ``huff = fixed`` is one fixed block holding only the
end-of-block code (bytes ``03 00`` in raw form).

Bits are packed least-significant first into bytes; Huffman codes are sent most-significant bit
first, extra bits least-significant first (Deflate specification, section 3.1.1). Length and distance codes
and extra bits follow the Deflate specification, section 3.2.5.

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
