"""Cycle bound of one dynamic block header and its table fill, from the formulas of
doc/units/inflate_lane.rst ("Dynamic block header", "Table fill"), computed on the header as
the Deflate specification defines it (DEFLATE Compressed Data Format Specification, section
3.2.7): the bound is the page's, the header's fields are read here, not by the design."""

from collections import Counter

CL_ORDER = (16, 17, 18, 0, 8, 7, 9, 6, 10, 5, 11, 4, 12, 3, 13, 2, 14, 1, 15)
LITLEN_ROOT = 9
DIST_ROOT = 6
LITLEN_SETUP = 6
DIST_SETUP = 9
PIPE = 4
# From the header's first bit to the controller's block-header cycle, the worst case: after a
# Huffman block's end-of-block code, the token stages' drain and the state change.
HANDOVER = 3
HEADER_BASE = 22
GROUP = 16
SINGLE_CODE_BAD = 64
# Root words per bank of the litlen table: a code of at most 7 bits writes four banks a cycle.
BANKED_BITS = 7
WORST = 884


class Bits:
    """LSB-first bit reader over a byte string from bit ``pos``."""

    def __init__(self, data: bytes, pos: int):
        self.data = data
        self.pos = pos

    def get(self, n: int) -> int:
        value = 0
        for k in range(n):
            byte = self.data[(self.pos + k) >> 3]
            value |= ((byte >> ((self.pos + k) & 7)) & 1) << k
        self.pos += n
        return value


def _canonical(lens):
    """(length, symbol, MSB-first code) of every non-zero length, in canonical order."""
    count = Counter(n for n in lens if n)
    code = 0
    first = {}
    for n in range(1, 16):
        code = (code + count.get(n - 1, 0)) << 1
        first[n] = code
    out = []
    for n in range(1, 16):
        for sym, m in enumerate(lens):
            if m == n:
                out.append((n, sym, first[n]))
                first[n] += 1
    return out


def _decode_cl(bits: Bits, codes: dict, maxlen: int) -> int:
    code = 0
    for n in range(1, maxlen + 1):
        code = (code << 1) | bits.get(1)
        if (n, code) in codes:
            return codes[(n, code)]
    raise ValueError("bad code-length code")


def parse_header(stream: bytes, start_bit: int) -> dict:
    """The fields of a dynamic block whose header (BFINAL) is at ``start_bit``: ``S`` (the
    code-length symbols, a repeat counting once), the literal/length and distance lengths."""
    bits = Bits(stream, start_bit)
    bits.get(3)
    nlen = bits.get(5) + 257
    ndist = bits.get(5) + 1
    ncode = bits.get(4) + 4
    cl_lens = [0] * 19
    for k in range(ncode):
        cl_lens[CL_ORDER[k]] = bits.get(3)
    codes = {(n, c): sym for n, sym, c in _canonical(cl_lens)}
    maxlen = max(cl_lens)
    lens = []
    symbols = 0
    while len(lens) < nlen + ndist:
        sym = _decode_cl(bits, codes, maxlen)
        symbols += 1
        if sym < 16:
            lens.append(sym)
        elif sym == 16:
            lens += [lens[-1]] * (3 + bits.get(2))
        elif sym == 17:
            lens += [0] * (3 + bits.get(3))
        else:
            lens += [0] * (11 + bits.get(7))
    return {"S": symbols, "lit": lens[:nlen], "dist": lens[nlen:]}


def _long_writes(codes, root: int) -> int:
    """Write cycles of the codes longer than ``root``: per code its second-level replicas,
    plus the prefix's SUB root entry for the first code of each prefix; the width of a
    prefix's table is the smallest that the codes from its first code fill (zlib's rule)."""
    remaining = Counter(n for n, _, _ in codes)
    maxlen = max(remaining) if remaining else 0
    prefix = None
    width = 0
    cycles = 0
    for n, _, code in codes:
        if n > root:
            p = code >> (n - root)
            if p != prefix:
                prefix = p
                curr = n - root
                left = 1 << curr
                while curr + root < maxlen:
                    left -= remaining[curr + root]
                    if left <= 0:
                        break
                    curr += 1
                    left <<= 1
                width = curr
                cycles += 1
            cycles += 1 << (width - (n - root))
        remaining[n] -= 1
    return cycles


def litlen_fill(lens, skip_zeros: bool = True) -> int:
    """Cycles of the litlen fill: set-up, symbol cycles (with the zero-length skip: the
    non-zero lengths plus one per group of 16 without any; without it: every symbol), each
    code's writes beyond its first, the pipeline."""
    n_sym = len(lens)
    nonzero = sum(1 for n in lens if n)
    if skip_zeros:
        empty = sum(1 for g in range(0, n_sym, GROUP) if not any(lens[g:g + GROUP]))
        symbol_cycles = min(nonzero + empty, n_sym)
    else:
        symbol_cycles = n_sym
    codes = _canonical(lens)
    extra = 0
    for n, _, _ in codes:
        if n <= BANKED_BITS:
            extra += (1 << (BANKED_BITS - n)) - 1
    long_codes = [c for c in codes if c[0] > LITLEN_ROOT]
    extra += _long_writes(codes, LITLEN_ROOT) - len(long_codes)
    if len(codes) == 1 and codes[0][0] == 1:
        extra += SINGLE_CODE_BAD
    return LITLEN_SETUP + symbol_cycles + extra + PIPE


def dist_fill(lens) -> int:
    """Cycles of the distance fill: set-up, one cycle a symbol, the long codes' writes beyond
    their first, the pipeline (a code of at most 6 bits writes every replica in one cycle)."""
    codes = _canonical(lens)
    long_codes = [c for c in codes if c[0] > DIST_ROOT]
    extra = _long_writes(codes, DIST_ROOT) - len(long_codes)
    return DIST_SETUP + len(lens) + extra + PIPE


def header_bound(stream: bytes, start_bit: int, skip_zeros: bool = True) -> dict:
    """The page's cycles from the block header's first bit to the decode start: the hand-over
    (3), the header parse ``22 + ceil(S / 2)``, then the longer of the two fills, plus one."""
    h = parse_header(stream, start_bit)
    parse = HEADER_BASE + (h["S"] + 1) // 2
    lit = litlen_fill(h["lit"], skip_zeros)
    dist = dist_fill(h["dist"])
    zeros = sum(1 for n in h["lit"] if n == 0)
    return {"bound": HANDOVER + parse + max(lit, dist) + 1, "parse": parse, "litlen": lit,
            "dist": dist,
            "litlen_zeros": zeros, "litlen_symbols": len(h["lit"])}
