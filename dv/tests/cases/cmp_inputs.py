"""Compress-test inputs by name: sizes, kinds and the crafted corner cases.

``make_input(spec, config)`` returns the bytes of one input. A spec is ``kind:size`` or a
name:

* ``empty``, ``one`` (one byte), ``zeros:N``, ``random:N``, ``text:N`` (text-like words),
  ``runs:N`` (byte runs), ``period:P:N`` (a P-byte pattern repeated to N bytes);
* ``case:NAME``: a case of gen_cases.py (e.g. ``case:mix512k.bin``);
* ``file:PATH``: the bytes of a file;
* ``literals:N``: N bytes in which no three-byte string repeats, so every level gives
  exactly N literal tokens (block boundaries at the token-buffer size);
* ``far258``: a match of length 258 at distance exactly WIN (the configuration's window) in
  one segment (see ``far_match``);
* ``bank_updates:N``: windows whose first positions hit one hash bank in consecutive windows,
  same and different rows (see ``bank_updates``).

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


def _hash(b0: int, b1: int, b2: int, hash_entries: int) -> int:
    """The bucket index ``h`` of a position whose first three bytes are b0, b1, b2
    (doc/compressed_output.rst, "Hash table")."""
    shift = 32 - (hash_entries.bit_length() - 1)
    x = b0 | b1 << 8 | b2 << 16
    return ((x * HASH_MULT) & 0xFFFFFFFF) >> shift


def far_match(window: int, hash_entries: int, seed: int = 258) -> bytes:
    """``window`` random bytes, then their first 258 + 8 bytes again.

    Position ``window`` repeats position 0, so its best match is length 258 at distance
    ``window`` exactly, provided position 0's bucket still holds position 0 then. Filler bytes
    whose position hashes into that bucket are redrawn until no position from 1 to
    ``window - 1`` does (the repeat's copy of the head is kept equal to the head)."""
    rng = gen_cases._Xorshift(seed)
    tail = MAX_MATCH + 8
    full = bytearray(rng.raw(window))
    full += full[:tail]
    h0 = _hash(full[0], full[1], full[2], hash_entries)
    for _ in range(256):
        clash = [q for q in range(1, window)
                 if _hash(full[q], full[q + 1], full[q + 2], hash_entries) == h0]
        if not clash:
            return bytes(full)
        for q in clash:
            # Redraw a byte of the clashing trigram that is not byte 0 (it must stay).
            pos = q if q < window else q - 1
            full[pos] = rng.below(256)
            if pos < tail:
                full[window + pos] = full[pos]
        h0 = _hash(full[0], full[1], full[2], hash_entries)
    raise RuntimeError("far_match: could not clear the bucket of position 0")


def bank_updates(size: int, width: int, banks: int, hash_entries: int,
                 seed: int = 16) -> bytes:
    """Windows of ``width`` bytes whose first position (which always owns its bank) hashes to
    bank 0, with rows chosen so that a window reads bank 0 while the insertions of the two
    windows before it, into the same row or another row, are still in flight. The rest of each
    window repeats a few earlier windows' bytes, so the forwarded entries give matches."""
    rng = gen_cases._Xorshift(seed)
    rows = hash_entries // banks
    by_row = {}
    while len(by_row) < min(rows, 8):
        tri = (rng.below(256), rng.below(256), rng.below(256))
        h = _hash(*tri, hash_entries)
        if h % banks == 0:
            by_row.setdefault(h // banks, tri)
    row_list = sorted(by_row)
    # Row per window: the same row three times, alternating rows, new rows.
    pattern = [0, 0, 0, 1, 0, 1, 2, 2, 3, 0, 3, 4, 5, 4, 5, 6, 7, 6]
    tails = [rng.raw(width - 3) for _ in range(4)]
    out = bytearray()
    k = 0
    while len(out) < size:
        row = row_list[pattern[k % len(pattern)] % len(row_list)]
        tail = tails[(k // 3) % len(tails)] if k % 5 else rng.raw(width - 3)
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
        return literals(_size(rest))
    if kind == "case":
        return gen_cases.case_bytes(rest)
    if kind == "file":
        return Path(rest).read_bytes()
    if kind == "far258":
        return far_match(config.WIN, config.HE)
    if kind == "bank_updates":
        return bank_updates(_size(rest), config.W, config.NB, config.HE)
    raise ValueError(f"unknown input spec {spec!r}")
