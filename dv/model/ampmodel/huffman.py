"""Dynamic codes, block costs and the auto choice (doc/compressed_output.rst, "Dynamic codes"
and "Block cost and the auto choice"), and the Huffman table builder's result beats for one
histogram request (rtl/if/amp_htab_if.sv).

``build(f, n, lmax)`` keeps every intermediate result of the page's procedure so that tests
can look at each step: the taken symbols, their sorted order, ``bits[]`` from the tree and
after the length limit, the lengths and the canonical codes.
"""

from dataclasses import dataclass, field

from .blocks import block_cuts
from .bitwriter import reverse_bits
from .deflate_enc import (CL_ORDER, DIST_EXTRA, FIXED_LITLEN_LENS, LENGTH_EXTRA, RLE_EXTRA_BITS,
                          canonical_codes, dist_code, length_code, rle_code_lengths)

LIT_SYMS = 286
DIST_SYMS = 30
CL_SYMS = 19
HIST_BINS = LIT_SYMS + DIST_SYMS
LIT_LMAX = 15
CL_LMAX = 7
MAX_DEPTH = 31
END_OF_BLOCK = 256
STORED_PIECE = 65535

# Codings, numbered as amp_pkg::amp_huff_e.
STORED = 0
FIXED = 1
DYNAMIC = 2
AUTO = 3
# Beat kinds of a code-table result, as amp_pkg::amp_htab_kind_e.
HTAB_INFO = 0
HTAB_CODE = 1
HTAB_HDR = 2


@dataclass
class Code:
    """The result of ``build`` and its intermediate steps."""

    n: int
    lmax: int
    taken: list  # step 1: the taken symbols, ascending symbol number, padding included
    order: list  # step 2: a[0] .. a[m-1], ascending (f[s], s)
    bits_tree: list  # step 3: bits[0..31], leaves per depth of the Huffman tree
    bits: list  # step 4: bits[0..31] after the length limit
    limit_steps: int  # how many Annex K.3 steps step 4 made
    lengths: list  # step 5: n lengths, 0 for a symbol not taken
    codes: list  # step 6: n canonical codes (0 where the length is 0)


def _tree_depths(weights):
    """Leaf depths of the two-queue Huffman tree over leaves sorted by weight (step 3)."""
    m = len(weights)
    # Nodes 0 .. m-1 are the leaves, m .. 2m-2 the internal nodes in the order made.
    weight = list(weights)
    parent = [-1] * (2 * m - 1)
    front_a = 0
    queue_b = []
    front_b = 0

    def take():
        nonlocal front_a, front_b
        a_ok = front_a < m
        b_ok = front_b < len(queue_b)
        if a_ok and (not b_ok or weight[front_a] <= weight[queue_b[front_b]]):
            front_a += 1
            return front_a - 1
        front_b += 1
        return queue_b[front_b - 1]

    for _ in range(m - 1):
        first = take()
        second = take()
        node = len(weight)
        weight.append(weight[first] + weight[second])
        parent[first] = node
        parent[second] = node
        queue_b.append(node)
    depth = [0] * (2 * m - 1)
    for node in range(2 * m - 3, -1, -1):  # parents are made after their children
        depth[node] = depth[parent[node]] + 1
    return depth[:m]


def limit_lengths(bits, lmax):
    """Step 4 (ITU-T T.81, Annex K.3 without reserving the all-ones code): returns the new
    bits[] and the number of steps made."""
    bits = list(bits)
    steps = 0
    for i in range(MAX_DEPTH, lmax, -1):
        while bits[i] > 0:
            j = i - 2
            while j > 0 and bits[j] == 0:
                j -= 1
            if bits[j] == 0:
                raise ValueError("length limit: no shorter leaf to split")
            bits[i] -= 2
            bits[i - 1] += 1
            bits[j + 1] += 2
            bits[j] -= 1
            steps += 1
    return bits, steps


def build(f, n, lmax) -> Code:
    """``build(f, n, Lmax)`` of the page: a length-limited canonical code over ``n`` symbols."""
    f = list(f)
    if len(f) != n:
        raise ValueError(f"{len(f)} frequencies for {n} symbols")
    taken = [s for s in range(n) if f[s] > 0]
    while len(taken) < 2:
        extra = next(s for s in range(n) if s not in taken)
        taken = sorted(taken + [extra])
    order = sorted(taken, key=lambda s: (f[s], s))
    depths = _tree_depths([f[s] for s in order])
    if max(depths) > MAX_DEPTH:
        raise ValueError(f"tree depth {max(depths)} beyond {MAX_DEPTH}")
    bits_tree = [0] * (MAX_DEPTH + 1)
    for d in depths:
        bits_tree[d] += 1
    bits, steps = limit_lengths(bits_tree, lmax)
    lengths = [0] * n
    walk = list(reversed(order))  # a[m-1] first: the most frequent
    pos = 0
    for length in range(1, lmax + 1):
        for _ in range(bits[length]):
            lengths[walk[pos]] = length
            pos += 1
    if pos != len(order):
        raise ValueError("bits[] does not cover the taken symbols")
    codes = canonical_codes(lengths)
    return Code(n, lmax, taken, order, bits_tree, bits, steps, lengths, codes)


# ------------------------------------------------------------------------------------------
# Histograms of a token block
# ------------------------------------------------------------------------------------------


def block_histograms(tok_len, tok_val):
    """(flit[286], fdist[30]) of a token block, flit[256] = 1 for the end-of-block code."""
    flit = [0] * LIT_SYMS
    fdist = [0] * DIST_SYMS
    for length, val in zip(tok_len, tok_val):
        if length:
            flit[length_code(length)[0]] += 1
            fdist[dist_code(val)[0]] += 1
        else:
            flit[val] += 1
    flit[END_OF_BLOCK] = 1
    return flit, fdist


def extra_bits(flit, fdist):
    """``X``: the extra bits of the block's length and distance symbols."""
    x = sum(flit[257 + i] * LENGTH_EXTRA[i] for i in range(29))
    x += sum(fdist[i] * DIST_EXTRA[i] for i in range(DIST_SYMS))
    return x


# ------------------------------------------------------------------------------------------
# Dynamic header
# ------------------------------------------------------------------------------------------


@dataclass
class DynamicCodes:
    """The three codes of a dynamic block and its header after BTYPE."""

    lit: Code
    dist: Code
    cl: Code
    nlit: int
    ndist: int
    ncl: int
    rle: list  # (symbol, extra value) pairs of the run-length coding
    fcl: list  # uses of each code-length symbol
    hdr_value: int = 0  # the header bits after BTYPE, first bit in bit 0
    hdr_nbits: int = 0
    fields: list = field(default_factory=list)  # (value, nbits) as written, in order

    @property
    def hlit(self):
        return self.nlit - 257

    @property
    def hdist(self):
        return self.ndist - 1

    @property
    def hclen(self):
        return self.ncl - 4


def dynamic_codes(flit, fdist) -> DynamicCodes:
    """The codes of a dynamic block and its header bits (HLIT .. run-length symbols)."""
    lit = build(flit, LIT_SYMS, LIT_LMAX)
    dist = build(fdist, DIST_SYMS, LIT_LMAX)
    nlit = max([257] + [s + 1 for s in range(LIT_SYMS) if lit.lengths[s]])
    ndist = max([2] + [s + 1 for s in range(DIST_SYMS) if dist.lengths[s]])
    seq = lit.lengths[:nlit] + dist.lengths[:ndist]
    rle = rle_code_lengths(seq)
    fcl = [0] * CL_SYMS
    for sym, _ in rle:
        fcl[sym] += 1
    cl = build(fcl, CL_SYMS, CL_LMAX)
    ncl = max([4] + [i + 1 for i, s in enumerate(CL_ORDER) if cl.lengths[s]])
    fields = [(nlit - 257, 5), (ndist - 1, 5), (ncl - 4, 4)]
    fields += [(cl.lengths[s], 3) for s in CL_ORDER[:ncl]]
    for sym, extra in rle:
        fields.append((reverse_bits(cl.codes[sym], cl.lengths[sym]), cl.lengths[sym]))
        if sym >= 16:
            fields.append((extra, RLE_EXTRA_BITS[sym]))
    value = 0
    nbits = 0
    for val, width in fields:
        value |= val << nbits
        nbits += width
    return DynamicCodes(lit, dist, cl, nlit, ndist, ncl, rle, fcl, value, nbits, fields)


# ------------------------------------------------------------------------------------------
# Block costs and the auto choice
# ------------------------------------------------------------------------------------------


def stored_cost(blk_bytes, p):
    """Stored coding of ``blk_bytes`` source bytes starting at output bit position ``p``."""
    first = min(STORED_PIECE, blk_bytes)
    cost = 3 + (5 - p) % 8 + 32 + 8 * first
    rest = blk_bytes - first
    while rest > 0:
        piece = min(STORED_PIECE, rest)
        cost += 3 + 5 + 32 + 8 * piece
        rest -= piece
    return cost


def fixed_cost(flit, fdist):
    return (3 + sum(flit[s] * FIXED_LITLEN_LENS[s] for s in range(LIT_SYMS))
            + 5 * sum(fdist) + extra_bits(flit, fdist))


def dynamic_cost(flit, fdist, codes: DynamicCodes = None):
    if codes is None:
        codes = dynamic_codes(flit, fdist)
    return (3 + codes.hdr_nbits
            + sum(flit[s] * codes.lit.lengths[s] for s in range(LIT_SYMS))
            + sum(fdist[s] * codes.dist.lengths[s] for s in range(DIST_SYMS))
            + extra_bits(flit, fdist))


def choose(costs):
    """The auto choice from {STORED: c, FIXED: c, DYNAMIC: c}: stored when at most both
    others, else fixed when at most dynamic, else dynamic."""
    s, f, d = costs[STORED], costs[FIXED], costs[DYNAMIC]
    if s <= f and s <= d:
        return STORED
    if f <= d:
        return FIXED
    return DYNAMIC


@dataclass
class BlockPlan:
    """How one token block is coded: the choice, its cost and all three costs."""

    choice: int
    cost: int
    costs: dict
    codes: DynamicCodes
    flit: list
    fdist: list
    p: int
    blk_bytes: int


def plan_block(flit, fdist, mode, p, blk_bytes) -> BlockPlan:
    """The coding of one token block under ``mode`` (DYNAMIC or AUTO) at bit position ``p``."""
    codes = dynamic_codes(flit, fdist)
    costs = {STORED: stored_cost(blk_bytes, p), FIXED: fixed_cost(flit, fdist),
             DYNAMIC: dynamic_cost(flit, fdist, codes)}
    if mode == DYNAMIC:
        choice = DYNAMIC
    elif mode == AUTO:
        choice = choose(costs)
    else:
        raise ValueError(f"block plan for mode {mode}")
    return BlockPlan(choice, costs[choice], costs, codes, flit, fdist, p, blk_bytes)


# ------------------------------------------------------------------------------------------
# The table builder's result beats (rtl/if/amp_htab_if.sv)
# ------------------------------------------------------------------------------------------


def htab_beats(plan: BlockPlan, k: int = 8) -> list:
    """The result beats of one request, each a dict with ``kind``, ``last`` and the fields of
    its kind: HtabInfo (``choice``, ``cost``), HtabCode (``code_rev``, ``code_len``: K entries
    in bin order, bins past 315 zero), HtabHdr (``hdr_bits``, ``hdr_nbits``)."""
    dynamic = plan.choice == DYNAMIC
    beats = [{"kind": HTAB_INFO, "choice": plan.choice, "cost": plan.cost,
              "last": int(not dynamic)}]
    if not dynamic:
        return beats
    codes = plan.codes
    lens = codes.lit.lengths + codes.dist.lengths
    vals = codes.lit.codes + codes.dist.codes
    rev = [reverse_bits(c, n) for c, n in zip(vals, lens)]
    nbeats = -(-HIST_BINS // k)
    pad = nbeats * k - HIST_BINS
    lens = lens + [0] * pad
    rev = rev + [0] * pad
    for i in range(nbeats):
        beats.append({"kind": HTAB_CODE, "code_rev": rev[i * k:(i + 1) * k],
                      "code_len": lens[i * k:(i + 1) * k], "last": 0})
    value = codes.hdr_value
    left = codes.hdr_nbits
    while left > 0:
        width = min(32, left)
        beats.append({"kind": HTAB_HDR, "hdr_bits": value & ((1 << width) - 1),
                      "hdr_nbits": width, "last": int(left == width)})
        value >>= 32
        left -= width
    return beats


class HtabLaneModel:
    """One lane's sequence of requests to the builder. The bit position ``p`` restarts at 0
    on a request with ``blk_first`` and otherwise is the previous position plus the previous
    block's chosen cost (the page, "Block cost and the auto choice")."""

    def __init__(self, k: int = 8):
        self.k = k
        self.p = 0

    def request(self, freqs, mode, blk_first, blk_bytes):
        """Expected beats and the plan of one request of 316 bin frequencies (bin 256 as the
        token buffer sends it, 1 for the end-of-block code)."""
        if len(freqs) != HIST_BINS:
            raise ValueError(f"{len(freqs)} bins, not {HIST_BINS}")
        if blk_first:
            self.p = 0
        plan = plan_block(list(freqs[:LIT_SYMS]), list(freqs[LIT_SYMS:]), mode, self.p,
                          blk_bytes)
        self.p += plan.cost
        return htab_beats(plan, self.k), plan


# ------------------------------------------------------------------------------------------
# Segments coded dynamic or auto
# ------------------------------------------------------------------------------------------


def write_planned_block(bw, plan: BlockPlan, tok_len, tok_val, src: bytes, final: bool):
    """Write one token block as ``plan`` chose; ``src`` is the block's source bytes."""
    from . import deflate_enc
    if plan.choice == STORED:
        pieces = [src[i:i + STORED_PIECE] for i in range(0, len(src), STORED_PIECE)] or [b""]
        for i, piece in enumerate(pieces):
            deflate_enc.write_stored_block(bw, piece, final and i == len(pieces) - 1)
    elif plan.choice == FIXED:
        deflate_enc.write_fixed_block(bw, tok_len, tok_val, final)
    else:
        codes = plan.codes
        deflate_enc.write_block_header(bw, final, deflate_enc.BTYPE_DYNAMIC)
        bw.write(codes.hdr_value, codes.hdr_nbits)
        deflate_enc.write_tokens(bw, tok_len, tok_val,
                                 deflate_enc.make_encode_tables(codes.lit.lengths,
                                                                codes.dist.lengths))


def encode_huffman_segment(bw, own: bytes, tok_len, tok_val, tb: int, last_segment: bool,
                           mode: int, bounds=()) -> list:
    """Blocks of at most ``tb`` tokens coded under ``mode`` (DYNAMIC or AUTO); ``own`` is the
    segment's bytes and ``bounds`` its tail boundaries (blocks.tail_boundaries; none for a
    whole job). A segment with no tokens (an empty job) is one block of only the
    end-of-block code. Returns one dict per block: choice, cost, costs, p, bytes, tokens,
    first (the index of its first token)."""
    from . import deflate_enc
    cuts = block_cuts(tok_len, tb, bounds)
    nblocks = len(cuts)
    seg_start = bw.bit_length
    src_pos = 0
    blocks = []
    for i, (first, end) in enumerate(cuts):
        blk_len = tok_len[first:end]
        blk_val = tok_val[first:end]
        blk_bytes = sum(ln if ln else 1 for ln in blk_len)
        flit, fdist = block_histograms(blk_len, blk_val)
        p = bw.bit_length - seg_start
        plan = plan_block(flit, fdist, mode, p, blk_bytes)
        final = last_segment and i == nblocks - 1
        write_planned_block(bw, plan, blk_len, blk_val, own[src_pos:src_pos + blk_bytes], final)
        if bw.bit_length - seg_start != p + plan.cost:
            raise AssertionError(f"block {i}: wrote {bw.bit_length - seg_start - p} bits, "
                                 f"cost {plan.cost}")
        blocks.append({"choice": plan.choice, "cost": plan.cost, "costs": plan.costs, "p": p,
                       "bytes": blk_bytes, "tokens": len(blk_len), "first": first})
        src_pos += blk_bytes
    if src_pos != len(own):
        raise AssertionError(f"blocks cover {src_pos} of {len(own)} segment bytes")
    if last_segment:
        bw.align()
    else:
        deflate_enc.write_empty_stored(bw, final=False)
    return blocks
