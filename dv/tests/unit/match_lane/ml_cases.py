"""Input bytes for the lane tests, built from the definition in doc/compressed_output.rst.

Each function returns a list of ``(buf, prime, label)``: the bytes from the first priming byte,
the priming length P and a name. Where a case must contain a construct (a 258-byte match at
the window distance, bank conflicts, overlapping matches), the test checks with the reference
model that the expected tokens contain it, so a case that misses its target fails rather than
passing without testing it. Every case runs at both levels, so where a construct depends on
the hash (three bytes at level fast, four at level default) it is built for both widths.
"""

from ampmodel.tokenizer import LEVEL_DEFAULT, LEVEL_FAST, hash_values

LEVELS = (LEVEL_FAST, LEVEL_DEFAULT)

WORDS = ("the of and to in is that for it as with was on be by this are at from or an which "
         "have not but had they you were their one all we can her has there been if more when "
         "will would who so no deflate window match length distance literal block huffman "
         "segment lane bank hash table history offset stream engine server").split()


def rand_bytes(rng, n):
    return bytes(rng.getrandbits(8) for _ in range(n))


def low_entropy(rng, n, alphabet=4):
    syms = rand_bytes(rng, alphabet)
    return bytes(rng.choice(syms) for _ in range(n))


def text_like(rng, n):
    out = bytearray()
    while len(out) < n:
        word = rng.choice(WORDS)
        if rng.random() < 0.1:
            word = word.capitalize()
        out += word.encode()
        out += rng.choice((b" ", b" ", b" ", b", ", b". ", b"\n"))
    return bytes(out[:n])


def binary_like(rng, n):
    """Binary-like bytes: little-endian 32-bit records with small, slowly varying fields,
    runs of zeros and stretches of random bytes."""
    out = bytearray()
    base = rng.getrandbits(16)
    while len(out) < n:
        kind = rng.random()
        if kind < 0.5:
            for _ in range(rng.randrange(4, 64)):
                base = (base + rng.randrange(0, 9)) & 0xFFFFFF
                out += base.to_bytes(4, "little")
        elif kind < 0.7:
            out += bytes(rng.randrange(4, 80))
        else:
            out += rand_bytes(rng, rng.randrange(16, 200))
    return bytes(out[:n])


def text_binary_mix(rng, n, chunk=2048):
    """A text-and-binary mix: chunks of about ``chunk`` bytes, alternately text-like and
    binary-like, with now and then a copy of an earlier chunk (long matches)."""
    out = bytearray()
    text = True
    while len(out) < n:
        size = rng.randrange(chunk // 2, 3 * chunk // 2)
        if len(out) > chunk and rng.random() < 0.15:
            start = rng.randrange(0, len(out) - chunk // 2)
            out += out[start:start + size]
        else:
            out += text_like(rng, size) if text else binary_like(rng, size)
            text = not text
    return bytes(out[:n])


def head_hashes(quad, cfg):
    """Hash values h of the position at the start of four bytes, at level fast and default."""
    return [hash_values(bytes(quad), cfg, level=level)[0] for level in LEVELS]


def pair_string(rng, cfg, k, same_row):
    """``k + 4`` bytes whose positions 0 and ``k`` hash to one bank at both levels: to one
    bucket (the same four bytes, period ``k``) when ``same_row``, else to two rows of the
    bank."""
    if same_row:
        unit = rand_bytes(rng, k)
        return (unit * (k + 4))[:k + 4]
    nb = cfg.NB
    for _ in range(100 * nb * nb):
        s = rand_bytes(rng, k + 4)
        if all(h0 % nb == hk % nb and h0 != hk
               for h0, hk in zip(head_hashes(s[:4], cfg), head_hashes(s[k:], cfg))):
            return s
    raise RuntimeError("pair_string: no two rows of one bank found")


def mix(rng, cfg):
    """Random, text-like, all-zero, low-entropy, short and around-W segments, and empty ones."""
    w = cfg.W
    cases = []
    for n in (300, 1500):
        cases.append((rand_bytes(rng, n), 0, f"random {n}"))
        cases.append((text_like(rng, n), 0, f"text {n}"))
    cases.append((text_like(rng, 2000), 64 + 3, "text primed 67"))
    cases.append((bytes(700), 0, "zeros 700"))
    cases.append((bytes(600), 40, "zeros primed 40"))
    cases.append((low_entropy(rng, 900, 2), 0, "two symbols 900"))
    cases.append((low_entropy(rng, 900, 5), 17, "five symbols primed 17"))
    for n in range(1, 21):
        prime = rng.choice((0, 0, rng.randrange(1, 3 * w + 1)))
        gen = rng.choice((rand_bytes, low_entropy, text_like))
        cases.append((gen(rng, prime + n), prime, f"short {n} primed {prime}"))
    for k in (1, 2, 3, 5, 16):
        for delta in (-1, 0, 1):
            n = k * w + delta
            if n <= 0:
                continue
            for prime in (0, w, w + 1 + rng.randrange(w - 1)):
                cases.append((low_entropy(rng, prime + n, 3), prime,
                              f"length {k}W{delta:+d} primed {prime}"))
    cases.append((b"", 0, "empty"))
    cases.append((text_like(rng, 2 * w + 3), 2 * w + 3, "priming only"))
    return cases


def window_match(rng, cfg, p0, dist, xlen, attempts=40):
    """A segment primed with P = WIN bytes whose position ``q = p0 + dist`` (in the segment)
    repeats the ``xlen`` bytes at ``p0`` (in the priming bytes). The bytes between are random,
    adjusted so that, at both levels, no position between p0 and q uses p0's bucket and p0 and
    q own their banks, so the bucket still holds p0 when q reads it."""
    win = cfg.WIN
    nb = cfg.NB
    w = cfg.W
    prime = win
    q = p0 + dist
    end = q + xlen + 40
    for _ in range(attempts):
        x = rand_bytes(rng, xlen)
        buf = bytearray(rand_bytes(rng, end))
        buf[p0:p0 + xlen] = x
        buf[q:q + xlen] = x
        if xlen < 258 + 1 and q + xlen < end:
            # The byte after the copy differs, so the match ends exactly at xlen.
            buf[q + xlen] = buf[p0 + xlen] ^ 0x5A
        heads = head_hashes(x[:4], cfg)
        protected = set(range(p0, p0 + xlen + 1)) | set(range(q, q + xlen + 1))
        ok = False
        for _ in range(200):
            bad = []
            for level, ht in zip(LEVELS, heads):
                bt = ht % nb
                hashes = hash_values(bytes(buf), cfg, level=level)
                bad += [j for j in range(p0 + 1, q) if hashes[j] == ht]
                bad += [j for j in range(p0 - p0 % w, p0) if hashes[j] % nb == bt]
                bad += [j for j in range(q - q % w, q) if hashes[j] % nb == bt]
            if not bad:
                ok = True
                break
            fixed = False
            for j in bad:
                for m in (j + 2, j + 1, j):
                    if m not in protected:
                        buf[m] = rng.getrandbits(8)
                        fixed = True
                        break
            if not fixed:
                break
        if ok:
            return bytes(buf), prime
    raise RuntimeError("could not build the window-distance case")


def bank_conflicts(rng, cfg, n_windows=160):
    """Windows with two positions of one bank: in two rows (the later one is dropped) and in
    one bucket (the later one shares the owner's read); a bucket written by window k-1 and read
    by window k, alone, with a second position of window k sharing that read, or with a second
    position of that bank dropped; a bucket read again at distance W. The bytes between are
    random (more conflicts of every kind)."""
    w = cfg.W
    buf = bytearray(rand_bytes(rng, (n_windows + 4) * w))

    def put(pos, s):
        buf[pos:pos + len(s)] = s

    k = 1
    construct = 0
    while k < n_windows:
        kind = construct % 5
        construct += 1
        base = k * w
        gap = rng.randrange(1, w)
        off = rng.randrange(w - gap)
        if kind in (0, 1):
            # Two positions of window k, `gap` apart: two rows of one bank, or one bucket.
            put(base + off, pair_string(rng, cfg, gap, kind == 1))
        elif kind in (2, 3):
            # Window k writes the first string's bucket at a random offset; window k+1 reads
            # it at `off` while the position `gap` later shares the read or is dropped.
            s = pair_string(rng, cfg, gap, kind == 2)
            put(base + rng.randrange(max(1, w + off - 3)), s[:4])
            put(base + w + off, s)
            k += 1
        else:
            # Written by window k, read by window k+1 at the same offset: distance W.
            o = rng.randrange(w)
            a = rand_bytes(rng, 4)
            put(base + o, a)
            put(base + w + o, a)
            k += 1
        # A window of random bytes after each construct: its strings may reach 3 bytes into
        # the next window.
        k += 2
    return [(bytes(buf), 0, "bank conflicts"),
            (bytes(buf), 3 * w + 1, "bank conflicts primed")]


def period_w(rng, cfg):
    """Data of period W: every window reads the bucket the window before wrote."""
    w = cfg.W
    pat = rand_bytes(rng, w)
    return [(pat * 90, 0, "period W"), (rand_bytes(rng, 5) + pat * 70, 2, "period W primed")]


def overlaps(rng, cfg):
    """For each distance 1 to 15: a run of a repeated d-byte pattern (overlapping copies)."""
    cases = []
    for d in range(1, 16):
        pat = rand_bytes(rng, d)
        run = (pat * (300 // d + 2))[:rng.randrange(40, 300)]
        pre = rand_bytes(rng, rng.randrange(0, 2 * cfg.W + 3))
        post = rand_bytes(rng, rng.randrange(0, 20))
        prime = rng.choice((0, len(pre)))
        cases.append((pre + run + post, prime, f"overlap distance {d}"))
    return cases


def runs(rng, cfg):
    """Runs where several positions of a window share the owner's bucket: 100,000 bytes of one
    value, and runs of period 2, 3, W - 1 and W + 1 at every start offset within a window,
    primed and not, between random bytes."""
    w = cfg.W
    cases = [(b"a" * 100000, 0, "run of 100000 a")]
    for period in (2, 3, w - 1, w + 1):
        for start in range(w):
            unit = rand_bytes(rng, period)
            run = (unit * (400 // period + 2))[:rng.randrange(3 * w, 400)]
            pre = rand_bytes(rng, w + start)
            post = rand_bytes(rng, rng.randrange(0, 2 * w))
            prime = rng.choice((0, rng.randrange(1, len(pre) + 1)))
            cases.append((pre + run + post, prime, f"run period {period} at offset {start}"))
    return cases


def near_three(rng, cfg, plants=40):
    """Random bytes in which ``plants`` positions repeat the first three bytes of an earlier
    position with a different fourth byte, at distances from 1 to 200 (and WIN), so that a
    three-byte match exists in the bytes: at level default, by the four-byte hash, the two
    positions never meet in one bucket; at level fast they share one (a match of length 3
    unless the later position is dropped). Returns the case and the planted positions (in the
    segment's coordinates)."""
    w = cfg.W
    buf = bytearray(rand_bytes(rng, 64 + plants * 260))
    planted = []
    pos = 16
    for i in range(plants):
        dist = cfg.WIN if i == plants - 1 else rng.randrange(4, 200)
        if pos + dist + 8 > len(buf):
            buf += rand_bytes(rng, pos + dist + 8 - len(buf))
        head = rand_bytes(rng, 3)
        buf[pos:pos + 3] = head
        buf[pos + dist:pos + dist + 3] = head
        buf[pos + dist + 3] = buf[pos + 3] ^ (1 + rng.randrange(255))
        planted.append(pos + dist)
        pos += dist + 8 + rng.randrange(w)
    return (bytes(buf), 0, "three-byte repeats, fourth byte differs"), planted


def exact_three(rng, cfg, attempts=50):
    """A segment of random bytes in which position ``q`` repeats the three bytes at ``q - d``
    (``d`` from 5 to 40) with a different fourth byte and no other three-byte string repeats:
    at level fast the model gives exactly one match, of length 3 (length code 257) at
    distance ``d``; at level default only literals. Returns ``(buf, prime, label, kind)``
    with kind ``exact3``, and ``q``."""
    from ampmodel.tokenizer import tokenize_segment
    w = cfg.W
    for _ in range(attempts):
        dist = rng.randrange(5, 41)
        q = rng.randrange(2 * w, 4 * w) + dist
        buf = bytearray(rand_bytes(rng, q + 3 * w + rng.randrange(w)))
        buf[q:q + 3] = buf[q - dist:q - dist + 3]
        if buf[q + 3] == buf[q - dist + 3]:
            buf[q + 3] ^= 0x5A
        trigrams = [bytes(buf[j:j + 3]) for j in range(len(buf) - 2)]
        if len(set(trigrams)) != len(trigrams) - 1:
            continue
        fast = tokenize_segment(bytes(buf), 0, LEVEL_FAST, cfg)[:2]
        default = tokenize_segment(bytes(buf), 0, LEVEL_DEFAULT, cfg)[0]
        if fast[0] == [0] * q + [3] + [0] * (len(buf) - q - 3) and fast[1][q] == dist \
                and default == [0] * len(buf):
            return (bytes(buf), 0, f"exact 3-byte match at distance {dist}", "exact3"), q
    raise RuntimeError("exact_three: no case with one 3-byte match at level fast")


def segment_tails(rng, cfg, attempts=50):
    """For every residue of E mod W: a segment whose last three bytes repeat the first three
    bytes of an earlier position followed by 0x00 (a lane that hashed the unhashed last
    positions with zero padding would find a match there at level default, or one longer than
    the 3 bytes that remain at level fast), and a segment whose last four bytes repeat an
    earlier four-byte string (a 4-byte match at ``E - 4``, the last position hashed at level
    default, found by the model at both levels). Returns ``(buf, prime, label, kind)`` with
    kind ``trap`` or ``last4``."""
    from ampmodel.tokenizer import tokenize_segment
    w = cfg.W
    cases = []
    for residue in range(w):
        size = 12 * w + residue
        head = rand_bytes(rng, 3)
        buf = bytearray(rand_bytes(rng, size))
        buf[w + 1:w + 5] = head + b"\x00"
        buf[size - 3:] = head
        cases.append((bytes(buf), 0, f"unhashed tail, E mod W = {residue}", "trap"))
        for _ in range(attempts):
            buf = bytearray(rand_bytes(rng, size))
            quad = rand_bytes(rng, 4)
            src = rng.randrange(w, 5 * w)
            buf[src:src + 4] = quad
            buf[src + 4] = rng.getrandbits(8)
            buf[size - 4:] = quad
            if buf[src - 1] == buf[size - 5]:
                continue
            ends = [tokenize_segment(bytes(buf), 0, level, cfg)[:2] for level in LEVELS]
            if all(t_len[-1] == 4 and t_val[-1] == size - 4 - src for t_len, t_val in ends):
                cases.append((bytes(buf), 0, f"match at E - 4, E mod W = {residue}",
                              "last4"))
                break
        else:
            raise RuntimeError("segment_tails: no case with a match at E - 4")
    return cases
