"""Match search and match selection of one segment (doc/compressed_output.rst).

The segment's input ``buf`` is its priming bytes followed by its own bytes: positions
``0 .. P-1`` are priming, ``P .. E-1`` the segment, ``E = len(buf)``.

``match_search`` runs the hash table window by window and gives, for every position, ``len(q)``
and ``dist(q)`` as the page defines them (a three-byte hash at level fast and a four-byte hash at
level default, one owner per bank and window, shared reads of the owner's bucket), plus the
bank-drop count. ``select_tokens`` walks the
segment and emits the token list. Tokens are two parallel lists: ``tok_len`` (0 for a literal,
else the match length) and ``tok_val`` (the literal byte, or the match distance).
"""

import sys
from array import array

from .config import get_config

HASH_MULT = 0x9E3779B1
POS_BITS = 20
MIN_MATCH = 3
MAX_MATCH = 258
LEVEL_FAST = 0
LEVEL_DEFAULT = 1
# Bytes that the hash covers at each level: a position q is hashed when q + bytes <= E.
HASH_BYTES = {LEVEL_FAST: 3, LEVEL_DEFAULT: 4}


def hash_bytes(level: int) -> int:
    """The hash width in bytes at ``level`` (0 fast, 1 default)."""
    if level not in HASH_BYTES:
        raise ValueError(f"level {level} is neither fast (0) nor default (1)")
    return HASH_BYTES[level]


def window_values(buf: bytes, width: int) -> list:
    """The ``width`` bytes that start at every position of ``buf``, each as a little-endian
    integer (bytes at or past the end are zero), as a list indexed by position."""
    end = len(buf)
    code = {4: "I", 8: "Q"}[width]
    padded = bytes(buf) + bytes(2 * width)
    values = [0] * end
    for k in range(width):
        count = (end - k + width - 1) // width
        if count <= 0:
            continue
        words = array(code)
        words.frombytes(padded[k:k + count * width])
        if sys.byteorder != "little":
            words.byteswap()
        values[k::width] = words.tolist()
    return values


def hashed_count(end: int, *, level: int) -> int:
    """The number of hashed positions of a segment of ``end`` positions at ``level``
    (``q + 3 <= E`` at level fast, ``q + 4 <= E`` at level default)."""
    return max(0, end - (hash_bytes(level) - 1))


def hash_values(buf: bytes, config="server", values=None, *, level: int) -> list:
    """``h`` for every position ``q`` hashed at ``level``, as a list indexed by ``q``."""
    cfg = get_config(config)
    shift = 32 - (cfg.HE.bit_length() - 1)
    if values is None:
        values = window_values(buf, cfg.W)
    hashed = hashed_count(len(buf), level=level)
    mask = (1 << (8 * hash_bytes(level))) - 1
    return [((v & mask) * HASH_MULT & 0xFFFFFFFF) >> shift for v in values[:hashed]]


def match_search(buf: bytes, config="server", hashes=None, *, level: int, table=None):
    """Run the hash table over ``buf`` at ``level``; return ``(lens, dists, bank_drops)``.

    ``lens`` is a bytearray and ``dists`` a list, both of ``E`` entries; ``lens[q]`` is 0 where
    ``q`` has no match of 3 or more (dropped, not hashed, no candidate, or too short).
    With ``table`` (a dict), the table as it stands after the segment's last window is put
    in it: bucket ``h`` -> (slot 0 position, slot 1 position), -1 for an invalid slot, for
    every bucket with a valid slot 0 (``hash_table``).
    """
    cfg = get_config(config)
    width = cfg.W
    n_banks = cfg.NB
    n_entries = cfg.HE
    window = cfg.WIN
    end = len(buf)
    if end > (1 << POS_BITS):
        raise ValueError("segment positions exceed the 20-bit position field")
    hashed = hashed_count(end, level=level)
    # The W bytes that start at each position, as one little-endian integer; bytes at or past
    # E are zero.
    stored_at = window_values(buf, width)
    if hashes is None:
        hashes = hash_values(buf, cfg, stored_at, level=level)
    # Buckets are indexed by h: bank h mod NB and row h div NB name exactly one bucket.
    s0_pos = [-1] * n_entries
    s0_val = [0] * n_entries
    s1_pos = [-1] * n_entries
    s1_val = [0] * n_entries
    lens = bytearray(end)
    dists = [0] * end
    bank_mask = n_banks - 1
    drops = 0
    for w_start in range(0, hashed, width):
        w_end = min(w_start + width, hashed)
        # Owner of each bank in this window: bank -> (h, slot 0, slot 1 as read), the bucket
        # as it stood after the insertions of earlier windows.
        reads = {}
        for q in range(w_start, w_end):
            h = hashes[q]
            bank = h & bank_mask
            read = reads.get(bank)
            if read is None:
                read = (h, s0_pos[h], s0_val[h], s1_pos[h], s1_val[h])
                reads[bank] = read
                # Insertion: the owner goes to slot 0, the old slot 0 to slot 1. Later
                # positions of this window that share the bucket use `read`, not the table.
                s1_pos[h] = read[1]
                s1_val[h] = read[2]
                s0_pos[h] = q
                s0_val[h] = stored_at[q]
            elif read[0] != h:
                # Same bank, another row: dropped.
                drops += 1
                continue
            # Owner, or a position sharing the owner's read: its own candidates and length.
            _, p0, v0, p1, v1 = read
            if p0 < 0:
                continue
            val = stored_at[q]
            cap = end - q
            if cap > width:
                cap = width
            best = 0
            best_d = 0
            d = q - p0
            if d <= window:
                x = v0 ^ val
                n = width if x == 0 else ((x & -x).bit_length() - 1) >> 3
                best = n if n < cap else cap
                best_d = d
            if p1 >= 0:
                d = q - p1
                if d <= window:
                    x = v1 ^ val
                    n = width if x == 0 else ((x & -x).bit_length() - 1) >> 3
                    if n > cap:
                        n = cap
                    if n > best:
                        best = n
                        best_d = d
            if best >= MIN_MATCH:
                lens[q] = best
                dists[q] = best_d
    if table is not None:
        table.update((h, (s0_pos[h], s1_pos[h])) for h in range(n_entries) if s0_pos[h] >= 0)
    return lens, dists, drops


def hash_table(buf: bytes, config="server", *, level: int) -> dict:
    """The hash table of one lane after a segment of input ``buf`` (priming bytes first):
    bucket ``h`` (bank ``h mod NB``, row ``h div NB``) -> (slot 0 position, slot 1 position),
    -1 for an invalid slot, for every bucket the segment wrote; every other bucket is empty.
    A slot's bytes are those of ``buf`` from its position (0x00 at or past the end)."""
    table = {}
    match_search(buf, config, level=level, table=table)
    return table


def select_tokens(buf: bytes, prime: int, lens, dists, level: int, config="server"):
    """The match selector: return ``(tok_len, tok_val)`` for positions ``prime .. E-1``.

    ``level`` 0 is fast (greedy), 1 default (one-position lazy evaluation).
    """
    cfg = get_config(config)
    width = cfg.W
    end = len(buf)
    lazy = level == LEVEL_DEFAULT
    tok_len = []
    tok_val = []
    add_len = tok_len.append
    add_val = tok_val.append
    cur = prime
    while cur < end:
        length = lens[cur]
        dist = dists[cur]
        if lazy and MIN_MATCH <= length < width and cur + 1 < end:
            next_len = lens[cur + 1]
            if next_len > length:
                add_len(0)
                add_val(buf[cur])
                cur += 1
                length = next_len
                dist = dists[cur]
        if length >= MIN_MATCH:
            if length == width:
                # Full-window match: extend through the history.
                limit = min(MAX_MATCH, end - cur)
                src = cur - dist
                while length < limit and buf[cur + length] == buf[src + length]:
                    length += 1
            add_len(length)
            add_val(dist)
            cur += length
        else:
            add_len(0)
            add_val(buf[cur])
            cur += 1
    return tok_len, tok_val


def tokenize_segment(buf: bytes, prime: int, level: int, config="server"):
    """Tokens of one segment and its statistics.

    Returns ``(tok_len, tok_val, stats)`` where ``stats`` holds tokens, literals, matches,
    bank_drops, hashed (positions hashed) and matched_bytes.
    """
    lens, dists, drops = match_search(buf, config, level=level)
    tok_len, tok_val = select_tokens(buf, prime, lens, dists, level, config)
    matches = len(tok_len) - tok_len.count(0)
    stats = {
        "tokens": len(tok_len),
        "literals": len(tok_len) - matches,
        "matches": matches,
        "bank_drops": drops,
        "hashed": hashed_count(len(buf), level=level),
        "matched_bytes": sum(tok_len),
    }
    return tok_len, tok_val, stats
