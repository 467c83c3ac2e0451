"""Histogram inputs for the Huffman table builder's tests (model and unit testbench).

A histogram is 316 bin frequencies in read-out order: literal/length symbols 0..285, then
distance symbols 0..29, with bin 256 (end of block) 1 as the token buffer sends it. Every
generator takes a ``random.Random`` and keeps the literal/length total at most ``tb + 1`` (a
block of at most ``tb`` tokens and its end-of-block code).
"""

LIT = 286
DIST = 30
BINS = LIT + DIST
EOB = 256


def fibonacci(count):
    seq = [1, 1]
    while len(seq) < count:
        seq.append(seq[-1] + seq[-2])
    return seq[:count]


def empty():
    """Only the end-of-block code: one literal/length symbol, no distance symbol."""
    hist = [0] * BINS
    hist[EOB] = 1
    return hist


def one_literal(sym=65, count=1):
    hist = empty()
    hist[sym] = count
    return hist


def single_distance(dist_sym=0, len_sym=260, count=5, literals=(97, 98, 99)):
    """A few literals and ``count`` matches of one length symbol and one distance symbol."""
    hist = empty()
    for sym in literals:
        hist[sym] += 3
    hist[len_sym] = count
    hist[LIT + dist_sym] = count
    return hist


def all_equal(value=1):
    """All 286 literal/length bins and all 30 distance bins equal."""
    return [value] * BINS


def all_bins_random(rng, tokens=16384):
    """A full block that uses every bin: all 286 literal/length symbols and all 30 distance
    symbols at least once, the rest of ``tokens`` tokens spread at random (a third of them
    matches), end-of-block 1."""
    hist = [1] * BINS
    matches = max(0, tokens // 3 - DIST)
    rest = tokens - (LIT - 1) - matches
    for sym in rng.choices(range(EOB), k=max(0, rest)):
        hist[sym] += 1
    for sym in rng.choices(range(EOB + 1, LIT), k=matches):
        hist[sym] += 1
    for sym in rng.choices(range(DIST), k=matches + (LIT - EOB - 1) - DIST):
        hist[LIT + sym] += 1
    return hist


def fibonacci_litlen(count=21, tb=16384, matches=True):
    """Literal/length frequencies 1, 1, 2, 3, 5, ...: the first 1 on bin 256, the second on
    length symbol 257 (one match, at distance symbol 0) with ``matches`` or else on literal 0,
    the rest on literals. The tree is a chain of depth ``count - 1``, past 15 for
    ``count >= 17``; the longest sequence whose sum fits ``tb + 1`` is used."""
    while sum(fibonacci(count)) > tb + 1:
        count -= 1
    hist = [0] * BINS
    syms = [EOB] + ([257] if matches else []) + list(range(count))
    for sym, freq in zip(syms, fibonacci(count)):
        hist[sym] = freq
    if matches:
        hist[LIT] = 1
    return hist


def fibonacci_dist(tb=16384):
    """Distance frequencies 1, 1, 2, 3, ... on distance symbols 0, 1, 2, ... (as many as fit
    ``tb`` matches, at most 30), all matches of length symbol 257: a distance tree of depth
    one less than the symbol count, past 15 from 17 symbols (server blocks)."""
    count = DIST
    while sum(fibonacci(count)) > tb:
        count -= 1
    hist = empty()
    for sym, freq in enumerate(fibonacci(count)):
        hist[LIT + sym] = freq
    hist[257] = sum(fibonacci(count))
    return hist


def long_extras(tokens):
    """``tokens`` matches of length symbol 284 (5 extra bits) at distance symbol 29 (13 extra
    bits): the largest extra-bit count a block can have."""
    hist = empty()
    hist[284] = tokens
    hist[LIT + 29] = tokens
    return hist


def random_code_lengths(rng, leaves, maxlen):
    """Depths of a random complete binary tree of ``leaves`` leaves, none deeper than
    ``maxlen``: leaves are split at random until there are enough."""
    depths = [0]
    while len(depths) < leaves:
        pick = rng.choice([i for i, d in enumerate(depths) if d < maxlen])
        depth = depths.pop(pick)
        depths += [depth + 1, depth + 1]
    return depths


def dyadic(rng, maxlen):
    """Frequencies 2**(maxlen - length) of a random complete code (sum 2**maxlen), on random
    symbols, the end-of-block code among the longest. Such histograms spread the code lengths
    over 1..maxlen in no order, so the run-length coding uses many code-length symbols with
    uneven counts; some need the 7-bit limit of the code-length code."""
    while True:
        depths = random_code_lengths(rng, rng.randrange(120, LIT + 1), maxlen)
        if maxlen in depths:
            break
    depths.remove(maxlen)
    hist = [0] * BINS
    hist[EOB] = 1
    syms = rng.sample([s for s in range(LIT) if s != EOB], len(depths))
    for sym, depth in zip(syms, depths):
        hist[sym] = 1 << (maxlen - depth)
    ddepths = random_code_lengths(rng, rng.randrange(2, DIST + 1), maxlen)
    for sym, depth in zip(rng.sample(range(DIST), len(ddepths)), ddepths):
        hist[LIT + sym] = 1 << (maxlen - depth)
    return hist


def random_block(rng, tokens, match_share=None, alphabet=None):
    """A plausible token block: ``tokens`` tokens, a share of them matches with random
    length and distance symbols (as many distance symbols as length symbols)."""
    share = rng.random() if match_share is None else match_share
    alpha = alphabet or rng.randrange(2, 257)
    base = rng.randrange(0, 257 - alpha)
    hist = empty()
    lit_weights = [rng.random() ** 3 for _ in range(alpha)]
    len_syms = rng.sample(range(257, LIT), rng.randrange(1, 30))
    dist_syms = rng.sample(range(DIST), rng.randrange(1, DIST + 1))
    matches = sum(1 for _ in range(tokens) if rng.random() < share)
    for sym in rng.choices(range(base, base + alpha), lit_weights, k=tokens - matches):
        hist[sym] += 1
    for sym in rng.choices(len_syms, k=matches):
        hist[sym] += 1
    for sym in rng.choices(dist_syms, [rng.random() for _ in dist_syms], k=matches):
        hist[LIT + sym] += 1
    return hist


def block_bytes(hist, rng=None):
    """A source byte count that the histogram could cover: literals count 1 each and each
    length symbol its shortest length (plus a random part of its extra range)."""
    from ampmodel.deflate_enc import LENGTH_BASE, LENGTH_EXTRA
    total = sum(hist[:EOB])
    for i in range(29):
        count = hist[257 + i]
        extra = (1 << LENGTH_EXTRA[i]) - 1
        for _ in range(count if rng and extra else 0):
            total += rng.randrange(extra + 1)
        total += count * LENGTH_BASE[i]
    return total
