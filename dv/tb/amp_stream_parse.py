"""A small Deflate stream walker for the compress tests: the blocks of a stream and what each
holds, parsed from the bytes alone (Deflate specification, sections 3.2.3 to 3.2.7; zlib
specification, section 2.2; gzip specification, section 2.3).

It is independent of the reference model: the tests use it to check that a stream really
holds the construct a case is built for (the block types that huff = auto chose, a code
length limited to 15 bits, a single distance code). It checks only what it needs to walk the
stream; Python's zlib is the inflate that judges validity.
"""

import heapq

# Deflate specification, section 3.2.5.
LENGTH_BASE = (3, 4, 5, 6, 7, 8, 9, 10, 11, 13, 15, 17, 19, 23, 27, 31, 35, 43, 51, 59, 67, 83,
               99, 115, 131, 163, 195, 227, 258)
LENGTH_EXTRA = (0, 0, 0, 0, 0, 0, 0, 0, 1, 1, 1, 1, 2, 2, 2, 2, 3, 3, 3, 3, 4, 4, 4, 4, 5, 5, 5,
                5, 0)
DIST_EXTRA = (0, 0, 0, 0, 1, 1, 2, 2, 3, 3, 4, 4, 5, 5, 6, 6, 7, 7, 8, 8, 9, 9, 10, 10, 11, 11,
              12, 12, 13, 13)
CL_ORDER = (16, 17, 18, 0, 8, 7, 9, 6, 10, 5, 11, 4, 12, 3, 13, 2, 14, 1, 15)
FIXED_LIT = [8] * 144 + [9] * 112 + [7] * 24 + [8] * 8
FIXED_DIST = [5] * 30
BTYPES = {0: "stored", 1: "fixed", 2: "dynamic"}
END_OF_BLOCK = 256


class StreamError(ValueError):
    """The bytes are not a stream this walker can follow."""


class Block:
    """One block: ``btype`` ("stored", "fixed", "dynamic"), ``final``, ``start_bit`` (from
    the start of the Deflate data), ``stored_len``; for Huffman blocks ``lit_hist`` (286
    counts, end-of-block included) and ``dist_hist`` (30); for dynamic blocks ``lit_lens``,
    ``dist_lens`` (as sent, HLIT and HDIST long) and ``cl_lens`` (19, by symbol)."""

    def __init__(self, btype: str, final: bool, start_bit: int):
        self.btype = btype
        self.final = final
        self.start_bit = start_bit
        self.stored_len = 0
        self.lit_hist = [0] * 286
        self.dist_hist = [0] * 30
        self.lit_lens = []
        self.dist_lens = []
        self.cl_lens = []
        self.cl_hist = [0] * 19

    @property
    def max_len(self) -> int:
        """The longest literal/length or distance code length of a dynamic block."""
        return max(self.lit_lens + self.dist_lens, default=0)

    def __repr__(self):
        return f"Block({self.btype}, final={self.final}, bit {self.start_bit})"


class _Bits:
    def __init__(self, data: bytes):
        self.data = data
        self.pos = 0

    def bits(self, count: int) -> int:
        value = 0
        for i in range(count):
            byte = self.pos >> 3
            if byte >= len(self.data):
                raise StreamError("stream ends inside a block")
            value |= ((self.data[byte] >> (self.pos & 7)) & 1) << i
            self.pos += 1
        return value

    def align(self):
        self.pos = (self.pos + 7) & ~7


def _decoder(lengths):
    """{(length, code): symbol} of a canonical code (Deflate specification, section 3.2.2)."""
    top = max(lengths, default=0)
    count = [0] * (top + 2)
    for n in lengths:
        if n:
            count[n] += 1
    code = 0
    first = [0] * (top + 2)
    for n in range(1, top + 1):
        code = (code + count[n - 1]) << 1
        first[n] = code
    table = {}
    for sym, n in enumerate(lengths):
        if n:
            table[(n, first[n])] = sym
            first[n] += 1
    return table


def _symbol(bits: _Bits, table) -> int:
    code = 0
    for n in range(1, 16):
        code = (code << 1) | bits.bits(1)
        if (n, code) in table:
            return table[(n, code)]
    raise StreamError(f"no code matches at bit {bits.pos}")


def kraft_complete(lengths) -> bool:
    """True when the non-zero lengths make a complete prefix code (Kraft sum exactly 1)."""
    return sum(2 ** (15 - n) for n in lengths if n) == 2 ** 15


def deflate_start(data: bytes, fmt: str) -> int:
    """The byte offset of the Deflate data in a raw, zlib or gzip stream."""
    if fmt == "raw":
        return 0
    if fmt == "zlib":
        return 2
    if fmt == "gzip":
        if len(data) < 10 or data[3] != 0:
            raise StreamError("gzip header with flags is not expected from this block")
        return 10
    raise ValueError(f"unknown format {fmt}")


def parse_blocks(data: bytes, fmt: str = "raw") -> list:
    """Every block of the stream up to and including the final one."""
    bits = _Bits(bytes(data[deflate_start(data, fmt):]))
    blocks = []
    while True:
        start = bits.pos
        final = bool(bits.bits(1))
        btype = bits.bits(2)
        if btype not in BTYPES:
            raise StreamError(f"block type 3 at bit {start}")
        blk = Block(BTYPES[btype], final, start)
        if btype == 0:
            bits.align()
            length = bits.bits(16)
            if bits.bits(16) != length ^ 0xFFFF:
                raise StreamError(f"stored block at bit {start}: NLEN is not ~LEN")
            blk.stored_len = length
            bits.pos += 8 * length
        else:
            if btype == 1:
                lit, dist = FIXED_LIT, FIXED_DIST
            else:
                lit, dist = _dynamic_header(bits, blk)
            _huffman_data(bits, blk, _decoder(lit), _decoder(dist))
        blocks.append(blk)
        if final:
            return blocks


def _dynamic_header(bits: _Bits, blk: Block):
    hlit = bits.bits(5) + 257
    hdist = bits.bits(5) + 1
    hclen = bits.bits(4) + 4
    cl = [0] * 19
    for sym in CL_ORDER[:hclen]:
        cl[sym] = bits.bits(3)
    table = _decoder(cl)
    seq = []
    while len(seq) < hlit + hdist:
        sym = _symbol(bits, table)
        blk.cl_hist[sym] += 1
        if sym < 16:
            seq.append(sym)
        elif sym == 16:
            if not seq:
                raise StreamError("repeat of the previous length with none before it")
            seq += [seq[-1]] * (3 + bits.bits(2))
        elif sym == 17:
            seq += [0] * (3 + bits.bits(3))
        else:
            seq += [0] * (11 + bits.bits(7))
    if len(seq) != hlit + hdist:
        raise StreamError("code lengths run past HLIT + HDIST")
    blk.cl_lens = cl
    blk.lit_lens = seq[:hlit]
    blk.dist_lens = seq[hlit:]
    return blk.lit_lens, blk.dist_lens


def _huffman_data(bits: _Bits, blk: Block, lit_table, dist_table):
    while True:
        sym = _symbol(bits, lit_table)
        blk.lit_hist[sym] += 1
        if sym == END_OF_BLOCK:
            return
        if sym > END_OF_BLOCK:
            bits.bits(LENGTH_EXTRA[sym - 257])
            dsym = _symbol(bits, dist_table)
            blk.dist_hist[dsym] += 1
            bits.bits(DIST_EXTRA[dsym])


def huffman_depth(freqs) -> int:
    """The depth of the deepest leaf of an unlimited Huffman tree over the non-zero
    frequencies (0 for fewer than two symbols)."""
    heap = [(f, i, 0) for i, f in enumerate(freqs) if f > 0]
    if len(heap) < 2:
        return 0
    heapq.heapify(heap)
    serial = len(freqs)
    while len(heap) > 1:
        f1, _, d1 = heapq.heappop(heap)
        f2, _, d2 = heapq.heappop(heap)
        heapq.heappush(heap, (f1 + f2, serial, max(d1, d2) + 1))
        serial += 1
    return heap[0][2]


def case_problems(blocks, want: dict) -> list:
    """What a stream's blocks lack of the checks in ``want`` (an empty list when nothing):
    ``btypes`` the exact list of block types; ``all`` one type for every block; ``deep`` a
    dynamic block whose histogram gives an unlimited Huffman code deeper than 15 bits, sent
    with codes of exactly 15 at most; ``deep_cl`` the same for the code-length code (deeper
    than 7 bits unlimited, sent with 7); ``dist_codes`` the number of distance symbols every
    dynamic block uses (0 or 1: its header then sends two distance codes of length 1);
    ``length_symbol`` a length symbol that some block uses. Every dynamic block must also
    send complete codes within 15 bits (7 for the code-length code)."""
    problems = []
    types = [b.btype for b in blocks]
    dyn = [b for b in blocks if b.btype == "dynamic"]
    for blk in dyn:
        if blk.max_len > 15 or max(blk.cl_lens) > 7:
            problems.append(f"{blk}: a code longer than 15 bits (7 for code lengths)")
        if not (kraft_complete(blk.lit_lens) and kraft_complete(blk.cl_lens)
                and kraft_complete(blk.dist_lens)):
            problems.append(f"{blk}: an incomplete code")
    if "btypes" in want and types != list(want["btypes"]):
        problems.append(f"block types {types}, want {list(want['btypes'])}")
    if "all" in want and set(types) != {want["all"]}:
        problems.append(f"block types {types}, want every block {want['all']}")
    if want.get("deep"):
        deep = [b for b in dyn
                if max(huffman_depth(b.lit_hist), huffman_depth(b.dist_hist)) > 15]
        if not deep:
            problems.append("no dynamic block whose unlimited Huffman code is deeper than 15 "
                            "bits")
        elif any(b.max_len != 15 for b in deep):
            problems.append("a block deeper than 15 bits unlimited is not sent with 15-bit "
                            "codes")
    if want.get("deep_cl"):
        deep = [b for b in dyn if huffman_depth(b.cl_hist) > 7]
        if not deep:
            problems.append("no dynamic block whose unlimited code-length code is deeper "
                            "than 7 bits")
        elif any(max(b.cl_lens) != 7 for b in deep):
            problems.append("a block whose code-length code is deeper than 7 bits unlimited "
                            "is not sent with 7-bit codes")
    if "dist_codes" in want:
        if not dyn:
            problems.append("no dynamic block")
        for blk in dyn:
            used = sum(1 for n in blk.dist_hist if n)
            sent = sorted(n for n in blk.dist_lens if n)
            if used != want["dist_codes"] or sent != [1, 1]:
                problems.append(f"{blk}: {used} distance symbols used, lengths {sent} sent; "
                                f"want {want['dist_codes']} used and [1, 1]")
    if "length_symbol" in want:
        sym = want["length_symbol"]
        if not any(b.lit_hist[sym] for b in blocks if b.btype != "stored"):
            problems.append(f"no block uses length symbol {sym}")
    return problems
