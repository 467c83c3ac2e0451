"""Requests for the builder tests: (freqs, mode, blk_first, blk_bytes, label) tuples.

Histograms come from dv/tests/cases/huff_hists.py. Where a case needs a property of the
result (a code-length code past 7 bits, a stored choice at a given bit position, a tie), the
inputs are picked by asking the reference model; the expected beats still come from the
model's HtabLaneModel in the scoreboard, and the property is checked again after the run.
"""

import random

import huff_hists as hh
from ampmodel import huffman

DYN = huffman.DYNAMIC
AUTO = huffman.AUTO
TIE_SEARCH_SEED = 151


def literal_hist(rng, count, alphabet=256, base=0):
    hist = hh.empty()
    for _ in range(count):
        hist[base + rng.randrange(alphabet)] += 1
    return hist


def corner_hists(rng, tb):
    """The hard cases, each as (histogram, blk_bytes, label)."""
    maxlen = tb.bit_length() - 1
    out = [(hh.empty(), 0, "only end-of-block"),
           (hh.one_literal(65, 1), 1, "two symbols: one literal"),
           (hh.one_literal(0, 300), 300, "two symbols: literal 0"),
           (hh.single_distance(0), 29, "single distance code 0"),
           (hh.single_distance(1, 285), 1300, "single distance code 1"),
           (hh.single_distance(29, 257), 24, "single distance code 29"),
           (hh.all_equal(1), 286 + 29 * 10, "all 286 and all 30 equal"),
           (literal_hist(rng, 3000), 3000, "no distance code, 256 literals"),
           (hh.fibonacci_litlen(21, tb), 0, "Fibonacci literal/length, one match"),
           (hh.fibonacci_litlen(21, tb, matches=False), 0, "Fibonacci literals only"),
           (hh.fibonacci_dist(tb), 0, "Fibonacci distances"),
           (hh.one_literal(0, tb), tb, "one literal, a full block"),
           (hh.long_extras(tb), tb * 227, "longest extra bits, a full block")]
    found = 0
    while found < 3:
        hist = hh.dyadic(rng, maxlen)
        if huffman.dynamic_codes(hist[:286], hist[286:]).cl.limit_steps:
            out.append((hist, hh.block_bytes(hist), f"code-length code past 7 bits #{found}"))
            found += 1
    out.append((hh.dyadic(rng, maxlen), 0, "random complete code"))
    fixed = []
    for hist, nbytes, label in out:
        fixed.append((hist, nbytes or hh.block_bytes(hist), label))
    return fixed


def cost_mod8_prefix(rng, target, tb):
    """A Huffman-coded block (text-like, chosen dynamic or fixed under auto at p = 0) whose
    cost is ``target`` mod 8, so that the next block starts at that bit position."""
    while True:
        hist = hh.random_block(rng, rng.randrange(50, min(tb, 2000)), match_share=0.3,
                               alphabet=40)
        nbytes = hh.block_bytes(hist, rng)
        plan = huffman.plan_block(hist[:286], hist[286:], AUTO, 0, nbytes)
        if plan.choice != huffman.STORED and plan.cost % 8 == target:
            return hist, nbytes


def stored_at_each_p(rng, tb):
    """Per bit position p mod 8: a first block that ends at p, then a block of random
    literals that the auto choice codes stored there. Returns request tuples."""
    reqs = []
    for p in range(8):
        hist, nbytes = cost_mod8_prefix(rng, p, tb)
        reqs.append((hist, AUTO, 1, nbytes, f"prefix to p = {p}"))
        while True:
            count = rng.randrange(40, min(tb, 1500))
            lit = literal_hist(rng, count)
            plan = huffman.plan_block(lit[:286], lit[286:], AUTO, p, count)
            if plan.choice == huffman.STORED:
                break
        reqs.append((lit, AUTO, 0, count, f"stored at p = {p}"))
    return reqs


def ties(rng, tb):
    """Literal blocks whose costs tie (stored = fixed, stored = dynamic, fixed = dynamic, all
    three) at some p, each after a prefix block that brings the lane to that p. The search
    runs on its own generator, seeded where it finds all four ties within 300 blocks (a tie
    of fixed and dynamic is rare: about one block in 10,000 from other seeds)."""
    found = {}
    search = random.Random(TIE_SEARCH_SEED)
    while len(found) < 4:
        n = search.randrange(1, 200)
        alpha = search.randrange(2, 257)
        hist = literal_hist(search, n, alpha, 256 - alpha)
        fc = huffman.fixed_cost(hist[:286], hist[286:])
        dc = huffman.dynamic_cost(hist[:286], hist[286:])
        for p in range(8):
            sc = huffman.stored_cost(n, p)
            key = ("SFD" if sc == fc == dc else "SF" if sc == fc < dc else
                   "SD" if sc == dc < fc else "FD" if fc == dc < sc else None)
            if key and key not in found:
                found[key] = (hist, n, p)
    reqs = []
    for key, (hist, n, p) in sorted(found.items()):
        if p == 0:
            reqs.append((hist, AUTO, 1, n, f"tie {key} at p = 0"))
            continue
        pre, pre_bytes = cost_mod8_prefix(rng, p, tb)
        reqs.append((pre, AUTO, 1, pre_bytes, f"prefix to p = {p}"))
        reqs.append((hist, AUTO, 0, n, f"tie {key} at p = {p}"))
    return reqs


def around_stored_split(rng, tb):
    """Blocks of 65,534 .. 65,537 and 131,070 .. 131,071 source bytes under auto: long
    matches (a plausible histogram for that many bytes), every p from the previous block."""
    reqs = []
    for nbytes in (65534, 65535, 65536, 65537, 131070, 131071):
        tokens = min(tb, max(300, nbytes // 40))
        hist = hh.random_block(rng, tokens, match_share=0.9)
        reqs.append((hist, AUTO, int(nbytes == 65534), nbytes, f"{nbytes} bytes under auto"))
    return reqs


def random_requests(rng, tb, count):
    """Random token blocks of 1 .. tb tokens, random modes, blk_first on the first and on a
    quarter of the rest; a fifth are random-literal blocks (stored candidates)."""
    reqs = []
    for i in range(count):
        if rng.random() < 0.2:
            n = rng.randrange(1, min(tb, 4000))
            hist = literal_hist(rng, n)
            nbytes = n
        else:
            n = rng.choice((rng.randrange(1, 200), rng.randrange(1, tb + 1)))
            hist = hh.random_block(rng, n)
            nbytes = hh.block_bytes(hist, rng)
        first = int(i == 0 or rng.random() < 0.25)
        reqs.append((hist, rng.choice((DYN, AUTO)), first, nbytes, f"random #{i}"))
    return reqs


def block_of_128_symbols(rng, tokens=2000):
    """A block that uses about 128 of the 316 bins: 96 literals, 20 length and 12 distance
    symbols."""
    hist = hh.empty()
    lits = rng.sample(range(256), 96)
    lens = rng.sample(range(257, 286), 20)
    dists = rng.sample(range(30), 12)
    matches = tokens // 4
    for i in range(tokens - matches):
        hist[lits[i % 96] if i < 96 else rng.choice(lits)] += 1
    for i in range(matches):
        hist[lens[i % 20] if i < 20 else rng.choice(lens)] += 1
        hist[286 + (dists[i % 12] if i < 12 else rng.choice(dists))] += 1
    return hist
