"""Compress-test inputs by name: sizes, kinds and the crafted corner cases.

``make_input(spec, config)`` returns the bytes of one input. A spec is ``kind:size`` or a
name:

* ``empty``, ``one`` (one byte), ``zeros:N``, ``random:N``, ``text:N`` (text-like words),
  ``runs:N`` (byte runs), ``period:P:N`` (a P-byte pattern repeated to N bytes);
* ``case:NAME``: a case of gen_cases.py (e.g. ``case:mix512k.bin``);
* ``file:PATH``: the bytes of a file;
* ``literals:N`` or ``literals:N:SEED``: N random bytes in which no three-byte string
  repeats, so every level gives exactly N literal tokens (block boundaries at the
  token-buffer size), drawn from ``SEED`` (default 3);
* ``far258``: a match of length 258 at distance exactly WIN (the configuration's window) in
  one segment (see ``far_match``);
* ``bank_updates:N``: windows whose first positions hit one hash bank in consecutive windows,
  same and different rows (see ``bank_updates``);
* ``all256:N``: every byte value, in rounds of a shuffled order, some rounds repeated (see
  ``all_bytes``);
* ``mix:N``: the first N bytes of a text-and-binary mix like gen_cases's mix512k.bin;
* ``deep_code``: literals only, whose histogram makes an unlimited Huffman code deeper than 15
  bits (server configuration; see ``deep_code``);
* ``deep_cl_code``: literals only, whose code lengths spread over 4 to 11 bits in no order, so
  that the code-length code's histogram makes an unlimited code deeper than 7 bits (see
  ``deep_cl_code``);
* ``three_codings`` or ``three_codings:default``: one segment of three token blocks for which
  ``huff = auto`` picks dynamic, stored and fixed coding in turn at level fast, or at level
  default (see ``three_codings``);
* ``adler_edge:N``: N bytes (at least 1 KiB) whose Adler-32 sums reach exactly 65521 before
  their reduction: the second sum at a short prefix, the first sum at the end of a 32-byte
  beat and again inside a beat, then a stretch where the first sum stays 0 (see
  ``adler_edge``);
* ``adler_s1_zero:N:C``: N bytes of text whose first C bytes have an Adler-32 first sum of 0
  (see ``adler_s1_zero``);
* ``auto_tie``: one token block at level fast whose fixed and dynamic codings cost the same
  number of bits, both below stored, for the configuration (see ``auto_tie``);
* ``bin_records:N``: binary records of a counter, random bytes and a byte run of a length
  drawn over every Deflate length code, whose tokens use most literal/length bins (see
  ``bin_records``).
* ``field_records:N:SEED``: binary records of fields (a 4-byte counter with a flag byte,
  random 8-byte groups, a run of 1 to 40 bytes, rising 16-bit values), drawn from ``SEED``;
  their tokens use most literal/length bins (see ``field_records``).

Every byte comes from gen_cases's fixed xorshift64* sequence, so inputs do not depend on the
Python version. Sizes may be written with a K suffix (1024 bytes).
"""

from pathlib import Path

import gen_cases

HASH_MULT = 0x9E3779B1
MAX_MATCH = 258


def _size(text: str) -> int:
    text = text.strip()
    if text[-1] in "kK":
        return int(text[:-1]) * 1024
    return int(text)


# Bytes hashed at level fast and at level default (doc/compressed_output.rst, "Hash table").
HASH_WIDTHS = (3, 4)


def _hash(head, hash_entries: int) -> int:
    """The bucket index ``h`` of a position whose first bytes are ``head`` (three bytes at
    level fast, four at level default; doc/compressed_output.rst, "Hash table")."""
    shift = 32 - (hash_entries.bit_length() - 1)
    x = int.from_bytes(bytes(head), "little")
    return ((x * HASH_MULT) & 0xFFFFFFFF) >> shift


def _hashes(full, q: int, hash_entries: int) -> tuple:
    """``h`` of position ``q`` at both levels."""
    return tuple(_hash(full[q:q + n], hash_entries) for n in HASH_WIDTHS)


def far_match(window: int, hash_entries: int, seed: int = 258) -> bytes:
    """``window`` random bytes, then their first 258 + 8 bytes again.

    Position ``window`` repeats position 0, so its best match is length 258 at distance
    ``window`` exactly, provided position 0's bucket still holds position 0 then. Filler bytes
    whose position hashes into that bucket, at either level, are redrawn until no position
    from 1 to ``window - 1`` does (the repeat's copy of the head is kept equal to the head)."""
    rng = gen_cases._Xorshift(seed)
    tail = MAX_MATCH + 8
    full = bytearray(rng.raw(window))
    full += full[:tail]
    h0 = _hashes(full, 0, hash_entries)
    for _ in range(256):
        clash = [q for q in range(1, window)
                 if any(h == g for h, g in zip(_hashes(full, q, hash_entries), h0))]
        if not clash:
            return bytes(full)
        for q in clash:
            # Redraw a byte of the clashing four bytes that is not byte 0 (it must stay).
            pos = q if q < window else q - 1
            full[pos] = rng.below(256)
            if pos < tail:
                full[window + pos] = full[pos]
        h0 = _hashes(full, 0, hash_entries)
    raise RuntimeError("far_match: could not clear the bucket of position 0")


def bank_updates(size: int, width: int, banks: int, hash_entries: int,
                 seed: int = 16) -> bytes:
    """Windows of ``width`` bytes whose first position (which always owns its bank) hashes to
    bank 0 at both levels, with rows chosen so that a window reads bank 0 while the insertions
    of the two windows before it, into the same row or another row, are still in flight (each
    head has a row of its own at each level). The rest of each window repeats a few earlier
    windows' bytes, so the forwarded entries give matches."""
    rng = gen_cases._Xorshift(seed)
    rows = hash_entries // banks
    by_row = {}
    rows_fast = set()
    while len(by_row) < min(rows, 8):
        head = (rng.below(256), rng.below(256), rng.below(256), rng.below(256))
        h_fast, h = _hashes(head, 0, hash_entries)
        if h % banks == 0 and h_fast % banks == 0 and h_fast // banks not in rows_fast \
                and h // banks not in by_row:
            by_row[h // banks] = head
            rows_fast.add(h_fast // banks)
    row_list = sorted(by_row)
    # Row per window: the same row three times, alternating rows, new rows.
    pattern = [0, 0, 0, 1, 0, 1, 2, 2, 3, 0, 3, 4, 5, 4, 5, 6, 7, 6]
    tails = [rng.raw(width - 4) for _ in range(4)]
    out = bytearray()
    k = 0
    while len(out) < size:
        row = row_list[pattern[k % len(pattern)] % len(row_list)]
        tail = tails[(k // 3) % len(tails)] if k % 5 else rng.raw(width - 4)
        out += bytes(by_row[row]) + tail
        k += 1
    return bytes(out[:size])


def literals(size: int, seed: int = 3) -> bytes:
    """``size`` random bytes with every three-byte string distinct (no match is possible)."""
    rng = gen_cases._Xorshift(seed)
    out = bytearray(rng.raw(min(size, 2)))
    seen = set()
    while len(out) < size:
        b = rng.below(256)
        tri = (out[-2], out[-1], b)
        if tri in seen:
            continue
        seen.add(tri)
        out.append(b)
    return bytes(out[:size])


def all_bytes(size: int, seed: int = 256) -> bytes:
    """Rounds of the 256 byte values, each round in a new shuffled order; every third round
    repeats the round before it (a long match at distance 256). The first 256 bytes hold every
    value once."""
    rng = gen_cases._Xorshift(seed)
    out = bytearray()
    last = b""
    k = 0
    while len(out) < size:
        if k % 3 == 2:
            piece = last
        else:
            order = list(range(256))
            for i in range(255, 0, -1):
                j = rng.below(i + 1)
                order[i], order[j] = order[j], order[i]
            piece = bytes(order)
        out += piece
        last = piece
        k += 1
    return bytes(out[:size])


def _distinct_trigrams(counts: dict, seed: int) -> bytes:
    """The bytes of ``counts`` (byte value -> number of occurrences) in an order in which no
    three-byte string repeats, so that the match search finds no match and every byte is a
    literal token. Picks the next byte at random, weighted by what is left of each value, and
    starts again from the next seed when no value fits."""
    for attempt in range(64):
        rng = gen_cases._Xorshift(seed + attempt)
        left = dict(counts)
        out = bytearray()
        seen = set()
        total = sum(left.values())
        while total:
            values = [v for v, n in left.items() if n]
            pick = rng.below(total)
            for first, v in enumerate(values):
                pick -= left[v]
                if pick < 0:
                    break
            order = values[first:] + values[:first]
            fit = [v for v in order if len(out) < 2 or (out[-2], out[-1], v) not in seen]
            if not fit:
                break
            v = fit[0]
            if len(out) >= 2:
                seen.add((out[-2], out[-1], v))
            out.append(v)
            left[v] -= 1
            total -= 1
        if not total:
            return bytes(out)
    raise RuntimeError("distinct_trigrams: no order found")


# deep_code: a Fibonacci chain of 11 literal counts (1, 2, 3, 5, ... 144: with the end-of-block
# code, a subtree of weight 377 and depth 11) beside 31 values of 380 to 410 occurrences each.
# The 32 nodes of near-equal weight form a balanced tree of depth 5, so the chain's two
# deepest leaves lie at depth 16. About 12,700 bytes: one token block in the server
# configuration (the bring-up block of 4K tokens is too small for a code this deep).
DEEP_CHAIN = (1, 2, 3, 5, 8, 13, 21, 34, 55, 89, 144)
DEEP_HEAVY = 31


def deep_code(seed: int = 15) -> bytes:
    rng = gen_cases._Xorshift(seed)
    counts = {}
    for i, n in enumerate(DEEP_CHAIN):
        counts[0x30 + i] = n
    for i in range(DEEP_HEAVY):
        counts[0x80 + i] = 380 + rng.below(31)
    return _distinct_trigrams(counts, seed)


def deep_cl_code(leaves: int = 220, maxlen: int = 11, seed: int = 18) -> bytes:
    """Literals only with the frequencies ``2 ** (maxlen - depth)`` of the leaves of a random
    complete binary tree (leaves split at random, none shallower than 4 or deeper than
    ``maxlen``) on random byte values, one deepest leaf left for the end-of-block code. The
    code lengths then follow the tree and vary from byte value to byte value, and the
    run-length coding of them uses the code-length symbols unevenly. 2,047 bytes: one token
    block in both configurations."""
    for attempt in range(256):
        rng = gen_cases._Xorshift(seed + attempt)
        depths = [0]
        while len(depths) < leaves:
            open_leaves = [i for i, d in enumerate(depths) if d < maxlen]
            depth = depths.pop(open_leaves[rng.below(len(open_leaves))])
            depths += [depth + 1, depth + 1]
        if maxlen in depths and min(depths) >= 4:
            break
    else:
        raise RuntimeError("deep_cl_code: no tree found")
    depths.remove(maxlen)
    values = list(range(256))
    for i in range(255, 0, -1):
        j = rng.below(i + 1)
        values[i], values[j] = values[j], values[i]
    counts = {v: 1 << (maxlen - d) for v, d in zip(values, depths)}
    return _distinct_trigrams(counts, seed)


def three_codings(config, level: int = 0) -> bytes:
    """Text that makes a little more than one token block, random bytes that fill the second
    block exactly and a short repetitive tail as the third block: under huff = auto the model
    codes them dynamic, stored and fixed at ``level`` (0 fast, 1 default: the tokens, and so
    the block cuts, depend on the level). The block cuts are found with the model's
    tokenizer (one token per random byte, so the random part's length moves the second cut
    nearly token for token)."""
    from ampmodel.tokenizer import tokenize_segment
    tb = config.TB
    text = gen_cases._text(gen_cases._Xorshift(tb + 5), 4 * tb)
    tok_len = tokenize_segment(text, 0, level, config)[0]
    covered = sum(n or 1 for n in tok_len[:tb + 4])
    text = text[:covered]
    random = gen_cases._Xorshift(tb + 3).raw(2 * tb)
    tail = b"abcabcabcabcabcabcabcabcabcabc"
    size = tb - 4
    for _ in range(8):
        data = text + random[:size] + tail
        tok_len = tokenize_segment(data, 0, level, config)[0]
        cut = sum(n or 1 for n in tok_len[:2 * tb])
        if cut == len(text) + size:
            return data
        # Random bytes are nearly all literals (a few make chance matches of 3 bytes): grow
        # or shrink the random part by the tokens missing before the tail.
        pos = 0
        count = 0
        while pos < len(text) + size:
            pos += tok_len[count] or 1
            count += 1
        size += 2 * tb - count
    raise RuntimeError("three_codings: the second block cut does not meet the tail")


ADLER_BASE = 65521
ADLER_BEAT = 32


def _fill_to(total: int, count: int, rng) -> bytes:
    """``count`` bytes that sum to ``total`` (0 <= total <= 255 * count), spread evenly with
    small random deviations."""
    out = bytearray()
    for left in range(count, 0, -1):
        lo = max(0, total - 255 * (left - 1))
        hi = min(255, total)
        mean = total // left
        b = min(hi, max(lo, mean + rng.below(9) - 4))
        out.append(b)
        total -= b
    return bytes(out)


def adler_edge(size: int) -> bytes:
    """Bytes whose Adler-32 sums (ZLIB specification, section 8.2) reach exactly 65521 before
    their reduction: the second sum ``s2 = sum of s1`` after a prefix of 24 bytes, the first
    sum ``s1 = 1 + sum of bytes`` after byte 288 (the end of a 32-byte beat) and, counted
    from 0 after that reduction, again after byte 288 + 261 (inside a beat); then zero bytes
    (``s1`` stays 0 and ``s2`` does not move) and text to ``size`` bytes."""
    if size < 1024:
        raise ValueError("adler_edge needs at least 1024 bytes")
    rng = gen_cases._Xorshift(ADLER_BASE)
    n = 24
    # s2 after n bytes = n + sum((n - i) * b[i]): pick bytes from the heaviest weight down.
    need = ADLER_BASE - n
    prefix = bytearray(n)
    for i in range(n):
        weight = n - i
        rest = sum(range(1, weight)) * 255
        b = min(255, need // weight)
        while need - b * weight > rest:
            b += 1
        prefix[i] = b
        need -= b * weight
    if need:
        raise RuntimeError("adler_edge: the prefix does not reach 65521")
    first = 288
    body = _fill_to(ADLER_BASE - 1 - sum(prefix), first - n, rng)
    second = _fill_to(ADLER_BASE, 261, rng)
    data = bytes(prefix) + body + second + bytes(96)
    tail = gen_cases._text(gen_cases._Xorshift(size), size)
    return (data + tail)[:size]


def adler_s1_zero(size: int, cut: int) -> bytes:
    """Text of ``size`` bytes whose first ``cut`` bytes have the Adler-32 first sum
    ``s1 = (1 + sum of bytes) mod 65521`` equal to 0: the last bytes before ``cut`` are
    changed to make the sum a multiple of 65521 less 1 (they stay printable where they can)."""
    data = bytearray(gen_cases._text(gen_cases._Xorshift(size + 19), size))
    if not 64 <= cut <= size:
        raise ValueError("adler_s1_zero: the cut must lie in 64 .. size")
    short = (-(1 + sum(data[:cut]))) % ADLER_BASE
    # Raise bytes before the cut (to at most 0x7E) until the sum is one below a multiple.
    i = cut - 1
    while short:
        room = min(0x7E - data[i], short) if data[i] < 0x7E else 0
        data[i] += room
        short -= room
        i -= 1
        if i < 0:
            raise RuntimeError("adler_s1_zero: no room to raise the sum")
    return bytes(data)


TIE_WORDS = (b"tie ", b"cost ", b"fixed ", b"dynamic ", b"bits ", b"block ", b"auto ")


def auto_tie(config, tries: int = 100000) -> bytes:
    """The first of a fixed sequence of short texts (40 to 400 bytes of a few words and
    letters, one token block) whose fixed and dynamic bit costs at level fast are equal and
    below the stored cost, by the reference model's tokenizer and costs
    (doc/compressed_output.rst, "Block cost and the auto choice")."""
    from ampmodel import huffman
    from ampmodel.tokenizer import tokenize_segment
    for k in range(1, tries):
        rng = gen_cases._Xorshift(k + 23)
        n = 40 + rng.below(360)
        data = bytearray()
        while len(data) < n:
            if rng.below(10) < 7:
                data += TIE_WORDS[rng.below(len(TIE_WORDS))]
            else:
                data.append(97 + rng.below(26))
        data = bytes(data[:n])
        tok_len, tok_val, _ = tokenize_segment(data, 0, 0, config)
        flit, fdist = huffman.block_histograms(tok_len, tok_val)
        fixed = huffman.fixed_cost(flit, fdist)
        if fixed == huffman.dynamic_cost(flit, fdist) and huffman.stored_cost(n, 0) > fixed:
            return data
    raise RuntimeError("auto_tie: no tie in the sequence")


def bin_records(size: int, seed: int = 273) -> bytes:
    """Records of a 4-byte little-endian counter (steps of 1 to 3), 6 to 15 random bytes and a
    run of one random byte value whose length is drawn from a length code chosen evenly among
    the 29, then evenly inside that code's range (the run's match is one shorter). At 4 KiB
    with the default seed, level fast, the server configuration's tokens use 247 literal
    values, the end-of-block code and 26 of the 29 length codes: 274 of the 286
    literal/length bins."""
    from ampmodel.deflate_enc import LENGTH_BASE
    # The length codes' bases (Deflate specification, section 3.2.5), then one past 258.
    bases = LENGTH_BASE + (MAX_MATCH + 1,)
    rng = gen_cases._Xorshift(seed)
    out = bytearray()
    count = rng.below(1 << 16)
    codes = len(LENGTH_BASE)
    while len(out) < size:
        count += 1 + rng.below(3)
        out += (count & 0xFFFFFFFF).to_bytes(4, "little")
        out += rng.raw(6 + rng.below(10))
        code = rng.below(codes)
        run = bases[code] + rng.below(bases[code + 1] - bases[code]) + 1
        out += bytes((rng.below(256),)) * run
    return bytes(out[:size])


def field_records(size: int, seed: int) -> bytes:
    """Records of fields: a 4-byte little-endian counter (steps of 1 to 3) and a flag byte (two
    high bits and the low bit drawn), one or two groups of 8 random bytes, a run of 1 to 40
    bytes of one random value, then 1 to 6 little-endian 16-bit values rising by 1 to 64 from
    a random start. At 4 KiB with seeds 1 to 20, level fast, the server configuration's tokens
    use 271 to 274 of the 286 literal/length bins: nearly every literal value and the length
    codes of matches up to 39 bytes (the runs' matches; none is longer)."""
    rng = gen_cases._Xorshift(seed)
    out = bytearray()
    count = rng.below(1 << 32)
    while len(out) < size:
        count = (count + 1 + rng.below(3)) & 0xFFFFFFFF
        out += count.to_bytes(4, "little")
        out.append(rng.below(4) << 6 | rng.below(2))
        out += rng.raw(8 * (1 + rng.below(2)))
        out += bytes((rng.below(256),)) * (1 + rng.below(40))
        value = rng.below(1 << 16)
        for _ in range(1 + rng.below(6)):
            value = (value + 1 + rng.below(64)) & 0xFFFF
            out += value.to_bytes(2, "little")
    return bytes(out[:size])


def litlen_bins(data: bytes, level: int, config) -> int:
    """Literal/length bins (of 286) that the model's tokens of ``data`` as one segment use at
    ``level`` (0 fast, 1 default), the end-of-block code counted."""
    from ampmodel.deflate_enc import END_OF_BLOCK, length_code
    from ampmodel.tokenizer import tokenize_segment
    tok_len, tok_val, _ = tokenize_segment(data, 0, level, config)
    used = {END_OF_BLOCK}
    for length, value in zip(tok_len, tok_val):
        used.add(length_code(length)[0] if length else value)
    return len(used)


def make_input(spec: str, config) -> bytes:
    """The bytes of one input spec (module docstring) for a configuration (ampmodel Config)."""
    kind, _, rest = spec.partition(":")
    if kind == "empty":
        return b""
    if kind == "one":
        return b"A"
    if kind == "zeros":
        return bytes(_size(rest))
    if kind == "random":
        n = _size(rest)
        return gen_cases._Xorshift(n + 7).raw(n)
    if kind == "text":
        n = _size(rest)
        return gen_cases._text(gen_cases._Xorshift(n + 11), n)
    if kind == "runs":
        n = _size(rest)
        return gen_cases._runs(gen_cases._Xorshift(n + 13), n)
    if kind == "period":
        period, _, count = rest.partition(":")
        pat = gen_cases._Xorshift(int(period)).raw(int(period))
        n = _size(count)
        return (pat * (n // len(pat) + 1))[:n]
    if kind == "literals":
        size, _, seed = rest.partition(":")
        return literals(_size(size), int(seed or 3))
    if kind == "case":
        return gen_cases.case_bytes(rest)
    if kind == "file":
        return Path(rest).read_bytes()
    if kind == "far258":
        return far_match(config.WIN, config.HE)
    if kind == "bank_updates":
        return bank_updates(_size(rest), config.W, config.NB, config.HE)
    if kind == "all256":
        return all_bytes(_size(rest))
    if kind == "mix":
        n = _size(rest)
        return gen_cases._mix(gen_cases._Xorshift(n + 17), n)
    if kind == "deep_code":
        return deep_code()
    if kind == "deep_cl_code":
        return deep_cl_code(*(int(x) for x in rest.split(":") if x))
    if kind == "auto_tie":
        return auto_tie(config)
    if kind == "adler_s1_zero":
        size, _, cut = rest.partition(":")
        return adler_s1_zero(_size(size), _size(cut))
    if kind == "adler_edge":
        return adler_edge(_size(rest))
    if kind == "three_codings":
        return three_codings(config, {"": 0, "default": 1}[rest])
    if kind == "bin_records":
        return bin_records(_size(rest))
    if kind == "field_records":
        size, _, seed = rest.partition(":")
        return field_records(_size(size), int(seed))
    raise ValueError(f"unknown input spec {spec!r}")
