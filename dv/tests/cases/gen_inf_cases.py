"""Inflate test streams: Deflate, zlib and gzip streams made from the project's own inputs.

Streams are made when a test asks for them (nothing is stored): by Python's zlib at every level
and strategy, by the Deflate writers that Debian packages (gzip, pigz, zopfli,
libdeflate-gzip), by a small bit writer for hand-made blocks (copies at chosen distances, codes
that are not valid), and by corrupting a valid stream (a flipped bit, a truncation, a bad
trailer or stored length). Inputs are slices of the cases of gen_cases.py.

``python gen_inf_cases.py OUTDIR`` writes the zlib matrix into OUTDIR, for a look with other
tools.
"""

import heapq
import json
import random
import shutil
import subprocess
import tempfile
import sys
import zlib
from pathlib import Path

import gen_cases
from ampmodel.deflate_enc import (DIST_BASE, DIST_EXTRA, FIXED_LITLEN_LENS, LENGTH_BASE,
                                  LENGTH_EXTRA)
from ampmodel.inflate import _Run
from ampmodel.records import ErrCode, Format

FORMATS = {"raw": Format.RAW, "zlib": Format.ZLIB, "gzip": Format.GZIP}
WBITS = {"raw": -15, "zlib": 15, "gzip": 31}
STRATEGIES = {"default": zlib.Z_DEFAULT_STRATEGY, "filtered": zlib.Z_FILTERED,
              "huffman": zlib.Z_HUFFMAN_ONLY, "rle": zlib.Z_RLE, "fixed": zlib.Z_FIXED}
LEVELS = tuple(range(10))
BTYPE_STORED = 0
BTYPE_FIXED = 1
BTYPE_DYNAMIC = 2

_CACHE = {}


def case(name: str) -> bytes:
    """One input of gen_cases.py, computed once per process."""
    if name not in _CACHE:
        _CACHE[name] = gen_cases.case_bytes(name)
    return _CACHE[name]


def text_binary_mix(size: int, start: int = 0) -> bytes:
    """``size`` bytes of the text-and-binary mix (mix512k.bin) from ``start``."""
    data = case("mix512k.bin")
    start %= len(data) - size
    return data[start:start + size]


def matrix_input(level: int, strategy: str, fmt: str, size: int = 600) -> bytes:
    """The input of one zlib-matrix stream: a slice of text, of the text-and-binary mix, of
    text with a few random bytes, or of runs of zeros between text, chosen by the stream's place
    in the matrix so that each strategy and format meets every kind."""
    index = level * 15 + list(STRATEGIES).index(strategy) * 3 + list(FORMATS).index(fmt)
    start = (index * 7919) % 50000
    text = case("text100000.txt")[start:start + size]
    kind = index % 4
    if kind == 0:
        return text
    if kind == 1:
        return text_binary_mix(size, start * 7)
    if kind == 2:
        return text[:size // 2] + case("random50000.bin")[start:start + 64] + text[size // 2:]
    return bytes(size // 4) + text[:size // 2] + bytes(size // 4)


def zlib_stream(data: bytes, level: int, strategy: str, fmt: str, mem_level: int = 8) -> bytes:
    """``data`` compressed by Python's zlib in format ``fmt`` (raw, zlib, gzip); a smaller
    ``mem_level`` makes shorter blocks (zlib ends a block after 2 ** (mem_level + 6)
    symbols)."""
    comp = zlib.compressobj(level, zlib.DEFLATED, WBITS[fmt], mem_level, STRATEGIES[strategy])
    return comp.compress(data) + comp.flush()


class _TypeRun(_Run):
    """The model's inflate, noting the type and the header's bit offset of each block whose
    header it starts to parse, and the bit offset where each Huffman block's symbols start."""

    def __init__(self, *args):
        super().__init__(*args)
        self.types = []
        self.starts = []
        self.symbols_at = []
        self._in_dynamic = False

    def stored_block(self):
        self.types.append(BTYPE_STORED)
        self.starts.append(self.pos - 3)
        return super().stored_block()

    def dynamic_header(self, header):
        self.types.append(BTYPE_DYNAMIC)
        self.starts.append(header)
        self._in_dynamic = True
        return super().dynamic_header(header)

    def huffman_block(self, *tables):
        if not self._in_dynamic:
            self.types.append(BTYPE_FIXED)
            self.starts.append(self.pos - 3)
        self._in_dynamic = False
        self.symbols_at.append(self.pos)
        return super().huffman_block(*tables)


def block_types(stream: bytes, fmt: str) -> list:
    """The BTYPE of every block of a stream, in order, as far as the model parses it."""
    run = _TypeRun(bytes(stream), FORMATS[fmt], None, b"")
    try:
        run.stream()
    except Exception:  # a bad stream: the types found up to the error
        pass
    return run.types


def block_layout(stream: bytes, fmt: str) -> list:
    """(BTYPE, header bit offset) of every block of a stream, as far as the model parses it."""
    run = _TypeRun(bytes(stream), FORMATS[fmt], None, b"")
    try:
        run.stream()
    except Exception:  # a bad stream: the blocks found up to the error
        pass
    return list(zip(run.types, run.starts))


def has_dynamic(stream: bytes, fmt: str) -> bool:
    return BTYPE_DYNAMIC in block_types(stream, fmt)


def zlib_matrix(size: int = 600):
    """Every (level, strategy, format) of Python's zlib: dicts with name, level, strategy, fmt,
    data, stream and dynamic (the stream has a dynamic Huffman block)."""
    out = []
    for strategy in STRATEGIES:
        for level in LEVELS:
            for fmt in FORMATS:
                data = matrix_input(level, strategy, fmt, size)
                stream = zlib_stream(data, level, strategy, fmt)
                out.append({"name": f"zlib_{strategy}_l{level}_{fmt}", "level": level,
                            "strategy": strategy, "fmt": fmt, "data": data, "stream": stream,
                            "dynamic": has_dynamic(stream, fmt)})
    return out


# Other Deflate writers ----------------------------------------------------------------------

TOOLS = {
    # name: (command line that writes the stream of the named file to stdout, format)
    "gzip": (["gzip", "-c", "-n", "-6"], "gzip"),
    "gzip_fast": (["gzip", "-c", "-n", "-1"], "gzip"),
    "pigz": (["pigz", "-c", "-n", "-6", "-p", "1"], "gzip"),
    "pigz_zlib": (["pigz", "-c", "-z", "-9", "-p", "1"], "zlib"),
    "pigz_fast": (["pigz", "-c", "-n", "-1", "-p", "1"], "gzip"),
    "zopfli": (["zopfli", "-c", "--i5", "--gzip"], "gzip"),
    "zopfli_zlib": (["zopfli", "-c", "--i5", "--zlib"], "zlib"),
    "zopfli_raw": (["zopfli", "-c", "--i5", "--deflate"], "raw"),
    "libdeflate": (["libdeflate-gzip", "-c", "-n", "-6"], "gzip"),
    "libdeflate_12": (["libdeflate-gzip", "-c", "-n", "-12"], "gzip"),
    "libdeflate_1": (["libdeflate-gzip", "-c", "-n", "-1"], "gzip"),
}


def tool_stream(tool: str, data: bytes, workdir: Path) -> bytes:
    """``data`` compressed by one of TOOLS. A missing program raises FileNotFoundError (the
    test fails: a check that cannot run is never skipped)."""
    argv, fmt = TOOLS[tool]
    if shutil.which(argv[0]) is None:
        raise FileNotFoundError(f"{argv[0]} is not installed (Debian packages gzip, pigz, "
                                f"zopfli, libdeflate-tools)")
    workdir.mkdir(parents=True, exist_ok=True)
    # A folder of its own per call: parallel test processes make the same streams at once.
    with tempfile.TemporaryDirectory(dir=workdir) as tmp:
        src = Path(tmp) / f"{tool}.in"
        src.write_bytes(data)
        res = subprocess.run(argv + [str(src)], capture_output=True, check=False, timeout=120)
    if res.returncode != 0 or not res.stdout:
        raise RuntimeError(f"{' '.join(argv)} failed ({res.returncode}): "
                           f"{res.stderr.decode(errors='replace')[:200]}")
    stream = res.stdout
    if zlib.decompress(stream, WBITS[fmt]) != data:
        raise RuntimeError(f"{tool}: Python's zlib does not inflate the stream to its input")
    return stream


# A bit writer for hand-made blocks ----------------------------------------------------------

class BitWriter:
    """Deflate bit order: values least significant bit first, Huffman codes most significant
    bit first (Deflate Compressed Data Format Specification, section 3.1.1)."""

    def __init__(self):
        self.value = 0
        self.nbits = 0

    def bits(self, value: int, n: int):
        self.value |= (value & ((1 << n) - 1)) << self.nbits
        self.nbits += n

    def code(self, code: int, n: int):
        rev = int(format(code, f"0{n}b")[::-1], 2) if n else 0
        self.bits(rev, n)

    def align(self):
        self.nbits = (self.nbits + 7) & ~7

    def getbytes(self) -> bytes:
        return self.value.to_bytes((self.nbits + 7) // 8, "little")


def fixed_litlen(w: BitWriter, sym: int):
    """One fixed-code literal/length symbol (section 3.2.6 of the same specification)."""
    if sym < 144:
        w.code(0x30 + sym, 8)
    elif sym < 256:
        w.code(0x190 + sym - 144, 9)
    elif sym < 280:
        w.code(sym - 256, 7)
    else:
        w.code(0xC0 + sym - 280, 8)


def fixed_length(w: BitWriter, length: int):
    idx = 28 if length == 258 else max(i for i in range(28) if LENGTH_BASE[i] <= length)
    fixed_litlen(w, 257 + idx)
    w.bits(length - LENGTH_BASE[idx], LENGTH_EXTRA[idx])


def fixed_distance(w: BitWriter, dist: int):
    idx = max(i for i in range(30) if DIST_BASE[i] <= dist)
    w.code(idx, 5)
    w.bits(dist - DIST_BASE[idx], DIST_EXTRA[idx])


def fixed_block(items, final: bool = True, w: BitWriter = None) -> BitWriter:
    """A fixed-Huffman block of ``items``: an int is a literal, (length, distance) a copy,
    ("sym", n) a raw literal/length symbol, ("dsym", n) a length-3 copy with distance symbol
    n and no extra bits."""
    w = w or BitWriter()
    w.bits(1 if final else 0, 1)
    w.bits(BTYPE_FIXED, 2)
    for item in items:
        if isinstance(item, int):
            fixed_litlen(w, item)
        elif item[0] == "sym":
            fixed_litlen(w, item[1])
        elif item[0] == "dsym":
            fixed_litlen(w, 257)
            w.code(item[1], 5)
        else:
            fixed_length(w, item[0])
            fixed_distance(w, item[1])
    fixed_litlen(w, 256)
    return w


def stored_block(data: bytes, final: bool = True, w: BitWriter = None) -> BitWriter:
    w = w or BitWriter()
    w.bits(1 if final else 0, 1)
    w.bits(BTYPE_STORED, 2)
    w.align()
    w.bits(len(data), 16)
    w.bits(len(data) ^ 0xFFFF, 16)
    for byte in data:
        w.bits(byte, 8)
    return w


def wrap(raw: bytes, data: bytes, fmt: str) -> bytes:
    """A raw Deflate stream with the zlib or gzip header and trailer of ``data``."""
    if fmt == "raw":
        return raw
    if fmt == "zlib":
        return b"\x78\x01" + raw + zlib.adler32(data).to_bytes(4, "big")
    return (b"\x1f\x8b\x08\x00\x00\x00\x00\x00\x00\xff" + raw
            + zlib.crc32(data).to_bytes(4, "little")
            + (len(data) & 0xFFFFFFFF).to_bytes(4, "little"))


def expand(items) -> bytes:
    """The output of fixed_block items (literals and (length, distance) copies)."""
    out = bytearray()
    for item in items:
        if isinstance(item, int):
            out.append(item)
        else:
            length, dist = item
            for _ in range(length):
                out.append(out[-dist])
    return bytes(out)


def overlap_copies() -> list:
    """(name, data, raw stream): for each distance 1 to 15, a fixed block of ``distance``
    literals and then copies at that distance of lengths 3 to 258 (overlapping whenever the
    length passes the distance)."""
    seed = b"0123456789abcdefXYZ"
    out = []
    for dist in range(1, 16):
        items = list(seed[:dist])
        for length in (3, 4, dist, dist + 1, 2 * dist + 3, 17, 31, 32, 33, 64, 100, 255, 258):
            if length >= 3:
                items.append((length, dist))
                items.append(ord("a") + dist)
        data = expand(items)
        out.append((f"overlap_d{dist}", data, fixed_block(items).getbytes()))
    return out


def far_copy_stream() -> tuple:
    """(data, raw stream): 32768 bytes in two stored blocks, then a fixed block of copies at
    distance exactly 32768 (lengths 258, 3 and 258 again), so each copy starts at the oldest
    byte of the history."""
    first = case("text100000.txt")[:32768]
    w = BitWriter()
    for i in range(0, len(first), 16384):
        stored_block(first[i:i + 16384], final=False, w=w)
    items = [(258, 32768), (3, 32768), ord("Z"), (258, 32768), ord("!")]
    fixed_block(items, final=True, w=w)
    return expand(list(first) + items), w.getbytes()


def flip_bit(stream: bytes, bit: int) -> bytes:
    data = bytearray(stream)
    data[bit // 8] ^= 1 << (bit % 8)
    return bytes(data)


# Dynamic Huffman blocks, valid and deliberately bad ------------------------------------------
# (Deflate Compressed Data Format Specification, sections 3.2.2 and 3.2.7.)

CL_ORDER = (16, 17, 18, 0, 8, 7, 9, 6, 10, 5, 11, 4, 12, 3, 13, 2, 14, 1, 15)
CL_EXTRA = {16: 2, 17: 3, 18: 7}
MAX_CODE_BITS = 15
MAX_CL_BITS = 7


def code_lengths(freqs, limit: int = MAX_CODE_BITS) -> list:
    """Huffman code lengths of ``freqs`` (a list; zero frequency gives length 0), at most
    ``limit`` bits, complete when two or more symbols are used; one used symbol gets length
    1 (a single code, which inflate accepts incomplete)."""
    used = [s for s, f in enumerate(freqs) if f]
    lengths = [0] * len(freqs)
    if not used:
        return lengths
    if len(used) == 1:
        lengths[used[0]] = 1
        return lengths
    heap = [(freqs[s], s, (s,)) for s in used]
    heapq.heapify(heap)
    tie = len(freqs)
    while len(heap) > 1:
        fa, _, a = heapq.heappop(heap)
        fb, _, b = heapq.heappop(heap)
        for s in a + b:
            lengths[s] += 1
        tie += 1
        heapq.heappush(heap, (fa + fb, tie, a + b))
    # Limit: clamp, then lengthen the deepest codes below the limit until the Kraft sum fits,
    # then shorten codes while the sum stays within one (the code is complete again).
    unit = 1 << limit
    for s in used:
        lengths[s] = min(lengths[s], limit)
    kraft = sum(unit >> lengths[s] for s in used)
    while kraft > unit:
        s = max((s for s in used if lengths[s] < limit), key=lambda x: (lengths[x], -freqs[x]))
        kraft -= unit >> (lengths[s] + 1)
        lengths[s] += 1
    for s in sorted(used, key=lambda x: -freqs[x]):
        while lengths[s] > 1 and kraft + (unit >> lengths[s]) <= unit:
            kraft += unit >> lengths[s]
            lengths[s] -= 1
    return lengths


def canonical(lengths) -> list:
    """The canonical code of each symbol (section 3.2.2); 0 for length 0."""
    count = [0] * (MAX_CODE_BITS + 2)
    for n in lengths:
        count[n] += 1
    count[0] = 0
    nxt = [0] * (MAX_CODE_BITS + 2)
    code = 0
    for bits in range(1, MAX_CODE_BITS + 1):
        code = (code + count[bits - 1]) << 1
        nxt[bits] = code
    out = []
    for n in lengths:
        out.append(nxt[n] if n else 0)
        if n:
            nxt[n] += 1
    return out


def rle_lengths(lengths) -> list:
    """Code-length symbols (sym, extra value) for ``lengths``: runs of zeros as 17 or 18, runs
    of one non-zero length as that length and then 16s."""
    out = []
    i = 0
    while i < len(lengths):
        value = lengths[i]
        run = 1
        while i + run < len(lengths) and lengths[i + run] == value:
            run += 1
        i += run
        if value == 0:
            while run >= 11:
                n = min(run, 138)
                out.append((18, n - 11))
                run -= n
            if run >= 3:
                out.append((17, run - 3))
                run = 0
            out += [(0, 0)] * run
            continue
        out.append((value, 0))
        run -= 1
        while run >= 3:
            n = min(run, 6)
            out.append((16, n - 3))
            run -= n
        out += [(value, 0)] * run
    return out


def _item_symbols(items):
    """(litlen symbol, distance symbol or None) of each item of a Huffman block."""
    for item in items:
        if isinstance(item, int):
            yield item, None
        elif item[0] == "sym":
            yield item[1], None
        elif item[0] == "dsym":
            yield 257, item[1]
        elif item[0] == "draw":
            yield 257, -1
        else:
            length, dist = item
            lidx = 28 if length == 258 else max(i for i in range(28) if LENGTH_BASE[i] <= length)
            yield 257 + lidx, max(i for i in range(30) if DIST_BASE[i] <= dist)


def dynamic_block(items, final: bool = True, w: BitWriter = None, lit_lens=None,
                  dist_lens=None, cl_syms=None, cl_lens=None, hlit=None, hdist=None,
                  hclen=None, eob: bool = True) -> BitWriter:
    """A dynamic-Huffman block of ``items`` (as for fixed_block, and ("draw", value, n): a
    length-3 symbol followed by ``n`` raw bits where its distance code goes). The codes are
    made from the items' symbol counts unless ``lit_lens`` / ``dist_lens`` give them (lists
    of 257 to 288 and 1 to 32 lengths). The header can be made wrong on purpose: ``cl_syms``
    replaces the code-length symbols (a list of (symbol, extra value)), ``cl_lens`` the 19
    code-length code lengths (in symbol order), ``hlit`` / ``hdist`` / ``hclen`` the counts
    written. A code-length, literal/length or distance symbol without a code is written as
    one 0 bit (the decoder has stopped before it). ``eob=False`` leaves out the end-of-block
    code."""
    w = w or BitWriter()
    syms = list(_item_symbols(items))
    if lit_lens is None:
        freqs = [0] * 286
        freqs[256] = 1
        for lsym, _ in syms:
            freqs[lsym] += 1
        top = max(i for i, f in enumerate(freqs) if f)
        lit_lens = code_lengths(freqs[:max(257, top + 1)])
    if dist_lens is None:
        freqs = [0] * 30
        for _, dsym in syms:
            if dsym is not None and dsym >= 0:
                freqs[dsym] += 1
        top = max([i for i, f in enumerate(freqs) if f] + [0])
        dist_lens = code_lengths(freqs[:top + 1])
    if cl_syms is None:
        cl_syms = rle_lengths(list(lit_lens) + list(dist_lens))
    if cl_lens is None:
        freqs = [0] * 19
        for sym, _ in cl_syms:
            freqs[sym] += 1
        cl_lens = code_lengths(freqs, MAX_CL_BITS)
    if hclen is None:
        hclen = max([i for i in range(19) if cl_lens[CL_ORDER[i]]] + [3]) + 1 - 4
    # Bit offsets of the header, of each code-length symbol and of each distance code.
    w.marks = {"header": w.nbits, "cl": [], "dist": []}
    w.bits(1 if final else 0, 1)
    w.bits(BTYPE_DYNAMIC, 2)
    w.bits(len(lit_lens) - 257 if hlit is None else hlit, 5)
    w.bits(len(dist_lens) - 1 if hdist is None else hdist, 5)
    w.bits(hclen, 4)
    for i in range(hclen + 4):
        w.bits(cl_lens[CL_ORDER[i]], 3)
    cl_codes = canonical(cl_lens)
    for sym, extra in cl_syms:
        w.marks["cl"].append(w.nbits)
        if cl_lens[sym]:
            w.code(cl_codes[sym], cl_lens[sym])
        else:
            w.bits(0, 1)
        if sym in CL_EXTRA:
            w.bits(extra, CL_EXTRA[sym])
    lit_codes = canonical(lit_lens)
    dist_codes = canonical(dist_lens)

    def lit(sym):
        if sym < len(lit_lens) and lit_lens[sym]:
            w.code(lit_codes[sym], lit_lens[sym])
        else:
            w.bits(0, 1)

    def dist(sym):
        w.marks["dist"].append(w.nbits)
        if sym < len(dist_lens) and dist_lens[sym]:
            w.code(dist_codes[sym], dist_lens[sym])
        else:
            w.bits(0, 1)

    for item, (lsym, dsym) in zip(items, syms):
        lit(lsym)
        if dsym is None:
            continue
        if isinstance(item, tuple) and item[0] == "dsym":
            dist(dsym)
            continue
        if isinstance(item, tuple) and item[0] == "draw":
            w.marks["dist"].append(w.nbits)
            w.bits(item[1], item[2])
            continue
        length, distance = item
        lidx = lsym - 257
        w.bits(length - LENGTH_BASE[lidx], LENGTH_EXTRA[lidx])
        dist(dsym)
        w.bits(distance - DIST_BASE[dsym], DIST_EXTRA[dsym])
    if eob:
        lit(256)
    return w


def long_code_lengths() -> tuple:
    """Literal/length and distance lengths with codes of every length 1 to 15: the literals
    'a'..'o' (lengths 1 to 14 and 15), end-of-block and length 3 at 15 bits; the distance code
    the same with distance codes 0 to 15."""
    lit = [0] * 258
    order = list(range(ord("a"), ord("a") + 13)) + [256, 257, ord("n")]
    for i, sym in enumerate(order):
        lit[sym] = min(i + 1, 15)
    # lengths 1..13 for 'a'..'m', 14 for EOB, 15 for 257 and 'n': complete.
    dist = [0] * 16
    for i in range(14):
        dist[i] = i + 1
    dist[14] = 15
    dist[15] = 15
    return lit, dist


# Codes per length (index 0 unused) of the literal/length code of 286 symbols with the most
# table entries for a 9-bit root, and of the distance code of 30 symbols for a 6-bit root.
ENOUGH_COUNTS = ((0, 1, 1, 1, 0, 0, 0, 0, 0, 0, 13, 193, 73, 1, 1, 2),
                 (0, 1, 1, 1, 0, 0, 0, 13, 5, 1, 0, 3, 1, 1, 1, 2))


def lengths_from_counts(counts, nsym: int, rng) -> list:
    """``nsym`` code lengths with ``counts[n]`` codes of n bits, on symbols in random order."""
    lens = [n for n, c in enumerate(counts) for _ in range(c)]
    lens += [0] * (nsym - len(lens))
    rng.shuffle(lens)
    return lens


def table_words(lengths, root: int) -> int:
    """Entries of a two-level table with a ``root``-bit root: the root, and for each root
    prefix of longer codes a second-level table as wide as its longest code needs."""
    codes = canonical(lengths)
    widest = {}
    for n, code in zip(lengths, codes):
        if n > root:
            prefix = code >> (n - root)
            widest[prefix] = max(widest.get(prefix, 0), n - root)
    return (1 << root) + sum(1 << w for w in widest.values())


def _wrap_raw(w: BitWriter, data, fmt: str) -> bytes:
    return wrap(w.getbytes(), data, fmt)


def dynamic_valid_set() -> list:
    """Valid dynamic blocks of unusual shape from the bit writer: codes of 15 bits (second
    level tables, long distance codes), the largest counts (HLIT 29, HDIST 29, HCLEN 15),
    a single literal/length code, a single distance code, no distance code, repeats that
    span the two code-length lists, several dynamic blocks with different codes, and dynamic
    blocks mixed with fixed and stored ones."""
    text = case("text100000.txt")
    out = []
    lit, dist = long_code_lengths()
    # Distances 97, 129 and 200 (codes 13 to 15, the last two of 15 bits) reach into a stored
    # block of 400 bytes before the dynamic one.
    items = [ord(c) for c in "abcnnmlk"] + [(3, 1), ord("n"), (3, 97), (3, 129), (3, 200)]
    items += [ord("a")] * 5 + [ord("n"), (3, 2)]
    w = BitWriter()
    stored_block(text[:400], final=False, w=w)
    dynamic_block(items, lit_lens=lit, dist_lens=dist, w=w)
    data = expand(list(text[:400]) + items)
    for fmt in FORMATS:
        out.append(entry(f"dyn_15bit_codes_{fmt}", fmt, _wrap_raw(w, data, fmt), data))
    # Every literal/length and distance symbol present (HLIT 29, HDIST 29), after a stored
    # history of 32768 bytes so that every distance is in reach.
    hist = text[50000:82768]
    items = list(range(256))
    for lidx in range(29):
        length = LENGTH_BASE[lidx] if lidx < 28 else 258
        items.append((length, DIST_BASE[lidx]))
    items += [(3, DIST_BASE[29] + 5), (258, 32768), (100, 32768 - 1000)]
    w = BitWriter()
    stored_block(hist[:16384], final=False, w=w)
    stored_block(hist[16384:], final=False, w=w)
    dynamic_block(items, w=w)
    data = expand(list(hist) + items)
    out.append(entry("dyn_all_symbols_raw", "raw", _wrap_raw(w, data, "raw"), data))
    # The same symbols with the codes of the largest two-level tables: 852 literal/length
    # entries for a 9-bit root and 592 distance entries for a 6-bit root, the bounds zlib
    # gives for these roots (lengths per bit count from ENOUGH_COUNTS, spread over the
    # symbols on a fixed seed).
    rng = random.Random(852)
    lit_lens = lengths_from_counts(ENOUGH_COUNTS[0], 286, rng)
    dist_lens = lengths_from_counts(ENOUGH_COUNTS[1], 30, rng)
    if (table_words(lit_lens, 9), table_words(dist_lens, 6)) != (852, 592):
        raise RuntimeError("the largest-table codes do not give 852 and 592 entries")
    w = BitWriter()
    stored_block(hist[:16384], final=False, w=w)
    stored_block(hist[16384:], final=False, w=w)
    dynamic_block(items, w=w, lit_lens=lit_lens, dist_lens=dist_lens)
    out.append(entry("dyn_largest_tables_gzip", "gzip", _wrap_raw(w, data, "gzip"), data))
    # A single literal/length code (end-of-block only, length 1), in a stream of 3 blocks.
    w = BitWriter()
    fixed_block(list(b"one "), final=False, w=w)
    dynamic_block([], final=False, w=w, lit_lens=[0] * 256 + [1], dist_lens=[0])
    dynamic_block(list(b"two"), final=True, w=w)
    out.append(entry("dyn_eob_only_code", "zlib", _wrap_raw(w, b"one two", "zlib"), b"one two"))
    # A single distance code of length 1 (symbol 3, distance 4) used several times.
    items = list(b"wxyz") + [(4, 4), (10, 4), (258, 4)]
    lens = [0] * 286
    for sym in list(b"wxyz") + [256, 257 + 1, 257 + 7, 257 + 28]:
        lens[sym] = 3  # 8 codes of 3 bits: complete
    w = dynamic_block(items, lit_lens=lens, dist_lens=[0, 0, 0, 1])
    out.append(entry("dyn_single_distance_code", "raw", w.getbytes(), expand(items)))
    # No distance code (HDIST 0, length 0): literals only.
    items = list(text[2000:2600])
    w = dynamic_block(items, dist_lens=[0])
    out.append(entry("dyn_no_distance_code", "gzip", _wrap_raw(w, text[2000:2600], "gzip"),
                     text[2000:2600]))
    # Runs of code lengths across the end of the literal/length lengths: a 16 that repeats
    # the last literal/length length into the distance lengths, and an 18 of zeros from one
    # list into the other.
    lit = _lens([(s, 5) for s in range(225, 257)], 257)
    dist = [5] * 28 + [4, 4]
    items = [225 + (i * 7) % 31 for i in range(300)]
    w = dynamic_block(items, lit_lens=lit, dist_lens=dist)
    out.append(entry("dyn_repeat16_spans_lists", "raw", w.getbytes(), bytes(items)))
    lit = _lens([(s, 5) for s in range(31)] + [(256, 5)], 286)
    dist = [0] * 10 + [4] * 12 + [5] * 8
    items = [(i * 11) % 31 for i in range(300)]
    w = dynamic_block(items, lit_lens=lit, dist_lens=dist)
    out.append(entry("dyn_repeat18_spans_lists", "zlib", _wrap_raw(w, bytes(items), "zlib"),
                     bytes(items)))
    # Three dynamic blocks with different codes, then fixed, stored, dynamic.
    w = BitWriter()
    parts = [text[3000:3400], case("random50000.bin")[:200] + text[100:300],
             bytes(300) + text[:50]]
    data = b""
    for part in parts:
        items = _lz_items(part, data)
        dynamic_block(items, final=False, w=w)
        data += part
    fixed_block(list(text[5000:5100]), final=False, w=w)
    stored_block(text[6000:6050], final=False, w=w)
    last = text[7000:7500]
    data += text[5000:5100] + text[6000:6050]
    dynamic_block(_lz_items(last, data), final=True, w=w)
    data += last
    for fmt in FORMATS:
        out.append(entry(f"dyn_blocks_mixed_{fmt}", fmt, _wrap_raw(w, data, fmt), data))
    for item in out:
        if zlib.decompress(item["stream"], WBITS[item["fmt"]]) != item["data"]:
            raise RuntimeError(f"{item['name']}: Python's zlib does not inflate the stream "
                               f"to its original")
    return out


def _lz_items(data: bytes, history: bytes) -> list:
    """Greedy LZ77 items of ``data`` (3-byte hash, one candidate, within 32 KiB)."""
    buf = history[-32768:] + data
    start = len(buf) - len(data)
    last = {}
    items = []
    for i in range(0, start - 2):
        last[buf[i:i + 3]] = i
    i = start
    while i < len(buf):
        key = buf[i:i + 3]
        cand = last.get(key) if len(key) == 3 else None
        if len(key) == 3:
            last[key] = i
        if cand is not None and i - cand <= 32768:
            n = 3
            while i + n < len(buf) and n < 258 and buf[cand + n] == buf[i + n]:
                n += 1
            items.append((n, i - cand))
            for j in range(i + 1, min(i + n, len(buf) - 2)):
                last[buf[j:j + 3]] = j
            i += n
        else:
            items.append(buf[i])
            i += 1
    return items


def model_inflate(stream: bytes, fmt: str, dst_cap=None) -> dict:
    from ampmodel.inflate import inflate
    return inflate(stream, FORMATS[fmt], dst_cap)


def _lens(pairs, size) -> list:
    """``size`` lengths, zero but for the (symbol, length) pairs."""
    out = [0] * size
    for sym, n in pairs:
        out[sym] = n
    return out


def dynamic_error_set() -> list:
    """Every dynamic-header error class, from the bit writer, as raw, zlib and gzip streams
    and after a first block (the error's offset is then not 0). Each entry carries
    ``want``: the error code the case is made for, which the model must give (checked by
    gen_inf_cases.check_wanted)."""
    text = case("text100000.txt")
    lits = list(b"abcdefgh")
    # A complete 4-bit literal/length code on 'a'..'o' and end-of-block.
    good_lit = _lens([(s, 4) for s in range(ord("a"), ord("a") + 15)] + [(256, 4)], 257)
    good_dist = _lens([(0, 1), (1, 1)], 2)
    cases = []

    def add(name, want, **kw):
        cases.append((name, want, kw))

    add("too_many_hlit30", ErrCode.TOO_MANY_SYMS, hlit=30, lit_lens=good_lit + [0] * 30,
        dist_lens=good_dist)
    add("too_many_hlit31", ErrCode.TOO_MANY_SYMS, hlit=31, lit_lens=good_lit + [0] * 31,
        dist_lens=good_dist)
    add("too_many_hdist30", ErrCode.TOO_MANY_SYMS, hdist=30, lit_lens=good_lit,
        dist_lens=good_dist + [0] * 29)
    add("too_many_hdist31", ErrCode.TOO_MANY_SYMS, hdist=31, lit_lens=good_lit,
        dist_lens=good_dist + [0] * 30)
    # Code-length code: over-subscribed, over by 2**-7, incomplete, one code of length 1.
    cl_over = [0] * 19
    for s in (4, 0, 16):
        cl_over[s] = 1
    add("cl_over_3x1", ErrCode.CL_SET, cl_lens=cl_over, lit_lens=good_lit,
        dist_lens=good_dist)
    cl_over7 = [0] * 19
    for s, n in ((4, 1), (0, 2), (18, 2), (1, 7)):
        cl_over7[s] = n
    add("cl_over_2pow-7", ErrCode.CL_SET, cl_lens=cl_over7, lit_lens=good_lit,
        dist_lens=good_dist)
    cl_inc = [0] * 19
    for s, n in ((4, 2), (0, 2), (18, 2)):
        cl_inc[s] = n
    add("cl_incomplete", ErrCode.CL_SET, cl_lens=cl_inc, lit_lens=good_lit,
        dist_lens=good_dist)
    cl_one = [0] * 19
    cl_one[4] = 1
    add("cl_single_code", ErrCode.CL_SET, cl_lens=cl_one, lit_lens=good_lit,
        dist_lens=good_dist)
    cl_7 = [0] * 19
    for s, n in ((4, 1), (0, 2), (18, 3), (1, 4), (2, 5), (3, 6), (5, 7)):
        cl_7[s] = n
    add("cl_incomplete_by_2pow-7", ErrCode.CL_SET, cl_lens=cl_7, lit_lens=good_lit,
        dist_lens=good_dist)
    # An all-zero code-length code decodes every length as 0: no end-of-block code.
    add("cl_all_zero", ErrCode.MISSING_EOB, cl_lens=[0] * 19, lit_lens=good_lit,
        dist_lens=good_dist, hclen=15, cl_syms=[(0, 0)] * 259)
    # Bit-length repeats: 16 first, and 16, 17, 18 past HLIT + HDIST lengths.
    body = rle_lengths(good_lit + good_dist)
    add("repeat16_first", ErrCode.BL_REPEAT, cl_syms=[(16, 0)] + body, lit_lens=good_lit,
        dist_lens=good_dist)
    add("repeat16_past_end", ErrCode.BL_REPEAT, cl_syms=body[:-2] + [(1, 0), (16, 3)],
        lit_lens=good_lit, dist_lens=good_dist)
    add("repeat17_past_end", ErrCode.BL_REPEAT, cl_syms=body[:-2] + [(17, 0)],
        lit_lens=good_lit, dist_lens=good_dist)
    add("repeat18_past_end", ErrCode.BL_REPEAT, cl_syms=body[:-2] + [(18, 127)],
        lit_lens=good_lit, dist_lens=good_dist)
    add("repeat18_past_end_by_1", ErrCode.BL_REPEAT,
        cl_syms=rle_lengths(good_lit)[:-1] + [(18, 0)], lit_lens=good_lit, dist_lens=[0] * 9)
    # No end-of-block code; literal/length code over-subscribed, incomplete, single code of
    # length 2; distance code over-subscribed and incomplete.
    add("missing_eob", ErrCode.MISSING_EOB,
        lit_lens=_lens([(s, 4) for s in range(ord("a"), ord("a") + 16)], 257),
        dist_lens=good_dist)
    add("litlen_over", ErrCode.LITLEN_SET, lit_lens=good_lit[:ord("z")] + [4] + good_lit[
        ord("z") + 1:], dist_lens=good_dist)
    add("litlen_over_2pow-15", ErrCode.LITLEN_SET,
        lit_lens=_lens([(ord("a"), 1), (ord("b"), 2), (256, 2), (ord("c"), 15)], 257),
        dist_lens=good_dist)
    add("litlen_incomplete", ErrCode.LITLEN_SET,
        lit_lens=_lens([(s, 4) for s in range(ord("a"), ord("a") + 14)] + [(256, 4)], 257),
        dist_lens=good_dist)
    add("litlen_single_len2", ErrCode.LITLEN_SET, lit_lens=_lens([(256, 2)], 257),
        dist_lens=good_dist)
    add("dist_over", ErrCode.DIST_SET, lit_lens=good_lit, dist_lens=[1, 1, 1])
    add("dist_incomplete", ErrCode.DIST_SET, lit_lens=good_lit, dist_lens=[1, 2])
    add("dist_single_len2", ErrCode.DIST_SET, lit_lens=good_lit, dist_lens=[0, 2])
    add("dist_incomplete_15bit", ErrCode.DIST_SET, lit_lens=good_lit,
        dist_lens=[1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15])
    # Symbols absent from an incomplete single code, and a distance with no distance code.
    add("litlen_code_absent", ErrCode.LITLEN_CODE, lit_lens=_lens([(256, 1)], 257),
        dist_lens=[0], items=[("sym", 300)])
    # A distance code of one symbol (1, code 0): the bit 1 is not a code.
    add("dist_code_absent", ErrCode.DIST_CODE, dist_lens=[0, 1], items=lits + [("draw", 1, 1)],
        lit_lens=_lens([(s, 4) for s in range(ord("a"), ord("a") + 14)] + [(256, 4), (257, 4)],
                       258))
    add("dist_code_empty", ErrCode.DIST_CODE, dist_lens=[0], items=lits + [("dsym", 0)])
    out = []
    for name, want, kw in cases:
        items = kw.pop("items", lits)
        for variant in ("raw", "zlib", "gzip_after_block"):
            w = BitWriter()
            fmt = variant
            if variant == "gzip_after_block":
                fmt = "gzip"
                fixed_block(lits, final=False, w=w)
            base = {"raw": 0, "zlib": 16, "gzip": 80}[fmt]
            if items and items[-1] == ("sym", 300):
                # the single code (0) is end-of-block: a bit 1 is not a code
                dynamic_block([], w=w, eob=False, **kw)
                at = w.nbits
                w.bits(1, 1)
                w.bits(0, 7)
            else:
                dynamic_block(items, w=w, **kw)
                if want == ErrCode.BL_REPEAT:
                    at = w.marks["cl"][0 if name == "repeat16_first" else -1]
                elif want == ErrCode.DIST_CODE:
                    at = w.marks["dist"][-1]
                else:
                    at = w.marks["header"]
            out.append(entry(f"dynerr_{name}_{variant}", fmt, wrap(w.getbytes(), b"", fmt),
                             want=int(want), want_offset=base + at))
    # Truncated headers: a valid dynamic stream cut inside HLIT/HDIST/HCLEN, the code-length
    # code lengths, the code-length symbols and the first symbol.
    part = text[9000:9400]
    w = dynamic_block(_lz_items(part, b""))
    raw = w.getbytes()
    for nbits in (3, 9, 16, 30, 45, 70, 100, 160, 240):
        cut = nbits // 8 + 1
        out.append(entry(f"dynerr_truncated_at_byte{cut}", "raw", raw[:cut],
                         want=int(ErrCode.INPUT_END), want_offset=8 * cut))
    return out


# zlib's message for each error class that a case can be made for (the zlib specification
# names no classes; these are zlib's own, see doc/descriptors.rst).
ZLIB_MESSAGES = {
    ErrCode.TOO_MANY_SYMS: "too many length or distance symbols",
    ErrCode.CL_SET: "invalid code lengths set",
    ErrCode.BL_REPEAT: "invalid bit length repeat",
    ErrCode.MISSING_EOB: "invalid code -- missing end-of-block",
    ErrCode.LITLEN_SET: "invalid literal/lengths set",
    ErrCode.DIST_SET: "invalid distances set",
    ErrCode.LITLEN_CODE: "invalid literal/length code",
    ErrCode.DIST_CODE: "invalid distance code",
    ErrCode.INPUT_END: "incomplete or truncated stream",
}


def check_wanted(items: list) -> list:
    """Entries made for an error (``want``, and ``want_offset`` where the writer knows the
    bit offset) that the model or Python's zlib does not answer as made: the model's code and
    offset, and zlib's message for the class."""
    bad = []
    for item in items:
        if "want" not in item:
            continue
        res = model_inflate(item["stream"], item["fmt"], item.get("dst_cap"))
        if res["err_code"] != item["want"]:
            bad.append(f"{item['name']}: the model gives 0x{res['err_code']:02x}, the case is "
                       f"made for 0x{item['want']:02x}")
        elif item.get("want_offset") is not None and res["err_bit_offset"] != item[
                "want_offset"]:
            bad.append(f"{item['name']}: the model gives bit offset {res['err_bit_offset']}, "
                       f"the case is made for {item['want_offset']}")
        try:
            zlib.decompress(item["stream"], WBITS[item["fmt"]])
            said = "no error"
        except zlib.error as err:
            said = str(err)
        if ZLIB_MESSAGES[ErrCode(item["want"])] not in said:
            bad.append(f"{item['name']}: Python's zlib says {said!r}")
    return bad


def corrupt_dynamic_set(count: int = 40, seed: int = 2027) -> list:
    """Dynamic-Huffman streams with random faults on a fixed seed: one to three flipped bits
    (half of them inside the first block's header), or a truncation (half inside the
    header). Bases: Python's zlib at levels 1, 6 and 9 (raw, zlib, gzip) and the bit
    writer's 15-bit-code stream. The expected result of each is the model's."""
    rng = random.Random(seed)
    text = case("text100000.txt")
    bases = [("z6raw", "raw", zlib_stream(text[11000:12500], 6, "default", "raw")),
             ("z1zlib", "zlib", zlib_stream(text_binary_mix(1200, 7000), 1, "default",
                                            "zlib")),
             ("z9gzip", "gzip", zlib_stream(text[30000:31000], 9, "filtered", "gzip")),
             ("zhuff", "raw", zlib_stream(text[40000:40800], 6, "huffman", "raw"))]
    bases.append(("long", "raw", dynamic_valid_set()[0]["stream"]))
    out = []
    for k in range(count):
        label, fmt, stream = bases[k % len(bases)]
        head = {"raw": 0, "zlib": 16, "gzip": 80}[fmt]
        head_end = head + 8 * min(len(stream) // 2, 70)
        if k % 4 == 3:
            cut_bit = rng.randrange(head, head_end) if k % 8 == 3 else rng.randrange(
                head, 8 * len(stream))
            cut = max(1, cut_bit // 8)
            out.append(entry(f"dyncorrupt_{k}_{label}_cut{cut}", fmt, stream[:cut]))
            continue
        data = stream
        flips = []
        for _ in range(1 + k % 3):
            bit = rng.randrange(head, head_end) if k % 2 == 0 else rng.randrange(
                head, 8 * len(stream))
            flips.append(bit)
            data = flip_bit(data, bit)
        out.append(entry(f"dyncorrupt_{k}_{label}_flip{'_'.join(map(str, flips))}", fmt,
                         data))
    return out


def symbols_of(stream: bytes, fmt: str) -> int:
    """The number of literal and length symbols (end-of-block not counted) in the Huffman
    blocks of a valid stream, counted by a decoder of its own (section 3.2.5 to 3.2.7)."""
    run = _Run(bytes(stream), FORMATS[fmt], None, b"")
    count = [0]
    orig = run.huffman_block

    def counting(ltab, lmax, dtab, dmax):
        start = run.pos
        orig(ltab, lmax, dtab, dmax)
        end = run.pos
        pos = start
        src = run.src
        while pos < end:
            peek = (int.from_bytes(src[pos >> 3:(pos >> 3) + 3], "little") >> (pos & 7)) & (
                (1 << lmax) - 1)
            ent = ltab[peek]
            pos += ent & 15
            sym = ent >> 4
            if sym == 256:
                break
            count[0] += 1
            if sym > 256:
                pos += LENGTH_EXTRA[sym - 257]
                peek = (int.from_bytes(src[pos >> 3:(pos >> 3) + 3], "little") >> (pos & 7)) & (
                    (1 << dmax) - 1)
                dent = dtab[peek]
                pos += (dent & 15) + DIST_EXTRA[dent >> 4]
    run.huffman_block = counting
    run.stream()
    return count[0]


def literal_heavy(size: int, seed: int) -> bytes:
    """``size`` bytes drawn independently from a skewed distribution over 256 values: Huffman
    coding pays, matches are rare, so zlib's level 6 writes dynamic blocks of mostly
    literals."""
    rng = random.Random(seed)
    weights = [1.0 / (1 + i) ** 1.1 for i in range(256)]
    perm = list(range(256))
    rng.shuffle(perm)
    return bytes(rng.choices(perm, weights, k=size))


# Stream sets of the top-level inflate tests -------------------------------------------------

FIXTURES_DIR = Path(__file__).resolve().parents[1] / "fixtures"
FIXTURE_FORMATS = {".raw": "raw", ".zlib": "zlib", ".gz": "gzip"}
TOOL_SET = ("gzip", "gzip_fast", "pigz", "pigz_zlib", "zopfli", "zopfli_raw", "libdeflate",
            "libdeflate_12")


def entry(name: str, fmt: str, stream: bytes, data: bytes = None, **extra) -> dict:
    """One stream of a set; ``data`` is the original (None: a stream that is not valid)."""
    item = {"name": name, "fmt": fmt, "stream": bytes(stream), "data": data}
    item.update(extra)
    item["dynamic"] = has_dynamic(item["stream"], fmt)
    return item


def basic_set() -> list:
    """A few small streams of each format with stored and fixed blocks only."""
    text = case("text100000.txt")
    mix = text_binary_mix(700, 90000)
    multi = BitWriter()
    stored_block(text[:100], final=False, w=multi)
    fixed_block(list(text[100:160]) + [(40, 30)], final=False, w=multi)
    stored_block(b"", final=False, w=multi)
    fixed_block(list(text[160:200]), final=True, w=multi)
    multi_data = text[:160] + expand(list(text[100:160]) + [(40, 30)])[60:] + text[160:200]
    return [
        entry("fixed_l6_raw", "raw", zlib_stream(text[:800], 6, "fixed", "raw"), text[:800]),
        entry("stored_zlib", "zlib", zlib_stream(mix, 0, "default", "zlib"), mix),
        entry("fixed_l1_gzip", "gzip", zlib_stream(text[3000:4500], 1, "fixed", "gzip"),
              text[3000:4500]),
        entry("stored_fixed_blocks_raw", "raw", multi.getbytes(), multi_data),
        entry("one_literal_zlib", "zlib", zlib_stream(b"A", 9, "fixed", "zlib"), b"A"),
        entry("empty_gzip", "gzip", zlib_stream(b"", 6, "fixed", "gzip"), b""),
    ]


def zlib_set(strategy: str) -> list:
    return [entry(m["name"], m["fmt"], m["stream"], m["data"], level=m["level"])
            for m in zlib_matrix() if m["strategy"] == strategy]


def tool_inputs() -> list:
    text = case("text100000.txt")
    return [("text", text[20000:23000]), ("mix", text_binary_mix(3000, 200000)),
            ("tiny", text[:40]), ("random", case("random50000.bin")[:700])]


def tools_set(workdir: Path) -> list:
    """Every writer of TOOL_SET on each input of tool_inputs(). Raises when a writer is
    missing."""
    out = []
    for tool in TOOL_SET:
        fmt = TOOLS[tool][1]
        for label, data in tool_inputs():
            out.append(entry(f"{tool}_{label}", fmt, tool_stream(tool, data, workdir), data))
    return out


def fixtures_set() -> list:
    """The streams of dv/tests/fixtures/ (README.rst there); the expected result is the
    model's (valid ones are also checked against Python's zlib)."""
    out = []
    for path in sorted(FIXTURES_DIR.iterdir()):
        fmt = FIXTURE_FORMATS.get(path.suffix)
        if fmt is None:
            continue
        stream = path.read_bytes()
        try:
            data = zlib.decompress(stream, WBITS[fmt])
        except zlib.error:
            data = None
        out.append(entry(path.stem, fmt, stream, data))
    return out


def copies_set() -> list:
    """Overlapping copies at distances 1 to 15 in each format, and copies at distance 32768."""
    out = []
    fmts = list(FORMATS)
    for i, (name, data, raw) in enumerate(overlap_copies()):
        fmt = fmts[i % 3]
        out.append(entry(f"{name}_{fmt}", fmt, wrap(raw, data, fmt), data))
    data, raw = far_copy_stream()
    for fmt in fmts:
        out.append(entry(f"dist32768_{fmt}", fmt, wrap(raw, data, fmt), data))
    return out


def gzip_header(flg: int = 0, fields: bytes = b"", hcrc: bool = False) -> bytes:
    """A gzip member header with flags ``flg`` and the optional ``fields`` after the fixed
    ten bytes; with ``hcrc`` the FHCRC flag and the right CRC16 are added."""
    head = b"\x1f\x8b\x08" + bytes((flg | (0x02 if hcrc else 0),)) + b"\x00" * 4 + b"\x00\xff"
    head += fields
    if hcrc:
        head += (zlib.crc32(head) & 0xFFFF).to_bytes(2, "little")
    return head


def header_set() -> list:
    """Valid gzip headers with every optional field, zlib headers with other FLEVEL values,
    and trailing bytes after a stream (not consumed)."""
    text = case("text100000.txt")[5000:5600]
    raw = zlib_stream(text, 6, "fixed", "raw")
    trailer = zlib.crc32(text).to_bytes(4, "little") + len(text).to_bytes(4, "little")
    out = []
    for label, flg, fields, hcrc in (
            ("fextra", 0x04, b"\x05\x00AB\x01\x00z", False),
            ("fname", 0x08, b"file.txt\x00", False),
            ("fcomment", 0x10, b"a comment\x00", False),
            ("fhcrc", 0, b"", True),
            ("all_fields", 0x1C, b"\x02\x00xy" + b"n\x00" + b"c\x00", True),
            ("ftext", 0x01, b"", False)):
        out.append(entry(f"gzip_{label}", "gzip", gzip_header(flg, fields, hcrc) + raw + trailer,
                         text))
    for cmf, flevel in ((0x78, 0), (0x78, 3), (0x28, 2)):
        flg = flevel << 6
        flg += 31 - ((cmf << 8) + flg) % 31 if ((cmf << 8) + flg) % 31 else 0
        out.append(entry(f"zlib_cmf{cmf:02x}_flg{flg:02x}", "zlib",
                         bytes((cmf, flg)) + raw + zlib.adler32(text).to_bytes(4, "big"), text))
    zs = zlib_stream(text, 6, "fixed", "zlib")
    gz = zlib_stream(text, 6, "fixed", "gzip")
    out.append(entry("zlib_trailing_bytes", "zlib", zs + b"trailing bytes", text))
    out.append(entry("gzip_trailing_bytes", "gzip", gz + bytes(40), text))
    out.append(entry("raw_trailing_bytes", "raw", raw + b"\xff" * 7, text))
    return out


def _zlib_hdr(cmf: int, flg: int) -> bytes:
    """Two zlib header bytes with FCHECK made right for ``cmf`` and ``flg``."""
    flg &= 0xE0
    rem = ((cmf << 8) + flg) % 31
    return bytes((cmf, flg + (31 - rem if rem else 0)))


def corrupt_set() -> list:
    """Streams that are not valid (or not wholly valid): flipped bits and truncations of
    streams with stored, fixed and dynamic blocks, bad trailers, bad stored lengths, codes that
    are not valid, header errors. The expected result of each is the model's."""
    text = case("text100000.txt")
    base_a = zlib_stream(text[8000:9000], 6, "fixed", "zlib")
    base_b = zlib_stream(text_binary_mix(800, 123456), 6, "fixed", "gzip")
    base_c = wrap(basic_set()[3]["stream"], basic_set()[3]["data"], "raw")
    base_d = zlib_stream(text[100:500], 0, "default", "gzip")
    out = []
    base_e = zlib_stream(text[20000:21000], 6, "default", "raw")
    bases = (("a", "zlib", base_a), ("b", "gzip", base_b), ("c", "raw", base_c),
             ("d", "gzip", base_d), ("e_dynamic", "raw", base_e))
    for label, fmt, stream in bases:
        nbits = 8 * len(stream)
        for bit in (3, 9, 17, 31):
            out.append(entry(f"flip_{label}_bit{bit}", fmt, flip_bit(stream, bit)))
        for frac in (250, 500, 750, 990):
            bit = nbits * frac // 1000 + frac % 7
            out.append(entry(f"flip_{label}_bit{bit}", fmt, flip_bit(stream, bit)))
        for cut in (2, len(stream) // 2, len(stream) - 4, len(stream) - 1):
            out.append(entry(f"trunc_{label}_{cut}", fmt, stream[:cut]))
    out.append(entry("bad_adler_a", "zlib", base_a[:-1] + bytes((base_a[-1] ^ 1,))))
    out.append(entry("bad_crc_b", "gzip", base_b[:-8] + bytes((base_b[-8] ^ 0x80,))
                     + base_b[-7:]))
    out.append(entry("bad_isize_b", "gzip", base_b[:-1] + bytes((base_b[-1] ^ 1,))))
    out.append(entry("bad_isize_d", "gzip", base_d[:-4] + b"\xff\xff\xff\xff"))
    # Stored block of base_d: header byte 10, LEN at 11..12, NLEN at 13..14.
    out.append(entry("bad_nlen_d", "gzip", base_d[:13] + bytes((base_d[13] ^ 4,))
                     + base_d[14:]))
    long_len = bytearray(base_d)
    long_len[11:15] = (700).to_bytes(2, "little") + (700 ^ 0xFFFF).to_bytes(2, "little")
    out.append(entry("stored_len_past_end_d", "gzip", bytes(long_len)))
    lits = list(b"invalid codes follow ")
    for name, items in (("litlen_286", lits + [("sym", 286)]),
                        ("litlen_287", lits + [("sym", 287)]),
                        ("dist_code_30", lits + [("dsym", 30)]),
                        ("dist_code_31", lits + [("dsym", 31)]),
                        ("dist_too_far", lits + [(3, len(lits) + 1)]),
                        ("dist_too_far_first", [(3, 1)]),
                        ("dist_32768_short", list(text[:300]) + [(258, 301)])):
        raw = fixed_block(items).getbytes()
        for fmt in ("raw", "zlib", "gzip"):
            out.append(entry(f"{name}_{fmt}", fmt, wrap(raw, expand(lits), fmt)))
    w = BitWriter()
    stored_block(text[:16384], final=False, w=w)
    stored_block(text[16384:32767], final=False, w=w)
    fixed_block([(258, 32768)], final=True, w=w)
    out.append(entry("dist_32768_of_32767", "raw", w.getbytes()))
    w = BitWriter()
    fixed_block(list(b"before the bad block "), final=False, w=w)
    w.bits(1, 1)
    w.bits(3, 2)
    w.bits(0, 13)
    out.append(entry("btype_3_raw", "raw", w.getbytes()))
    out.append(entry("btype_3_zlib", "zlib", _zlib_hdr(0x78, 0) + w.getbytes()))
    body = zlib_stream(text[:300], 6, "fixed", "raw")
    adler = zlib.adler32(text[:300]).to_bytes(4, "big")
    out.append(entry("zlib_fcheck", "zlib", b"\x78\x02" + body + adler))
    out.append(entry("zlib_cm7", "zlib", _zlib_hdr(0x77, 0) + body + adler))
    out.append(entry("zlib_cinfo8", "zlib", _zlib_hdr(0x88, 0) + body + adler))
    out.append(entry("zlib_fdict", "zlib", _zlib_hdr(0x78, 0x20) + b"\x00\x00\x00\x01" + body
                     + adler))
    gz_tail = body + zlib.crc32(text[:300]).to_bytes(4, "little") + (300).to_bytes(4, "little")
    out.append(entry("gzip_magic", "gzip", b"\x1f\x8c" + gzip_header()[2:] + gz_tail))
    out.append(entry("gzip_cm7", "gzip", b"\x1f\x8b\x07" + gzip_header()[3:] + gz_tail))
    for bit in (0x20, 0x40, 0x80):
        out.append(entry(f"gzip_flg{bit:02x}", "gzip", gzip_header(bit) + gz_tail))
    bad_hcrc = bytearray(gzip_header(0x08, b"name\x00", hcrc=True))
    bad_hcrc[-1] ^= 0x10
    out.append(entry("gzip_bad_hcrc", "gzip", bytes(bad_hcrc) + gz_tail))
    out.append(entry("gzip_fname_unterminated", "gzip", gzip_header(0x08, b"name")))
    out.append(entry("gzip_header_only", "gzip", gzip_header()))
    return out


def overflow_set() -> list:
    """Valid streams with a destination capacity below, at and above their output: the
    overflow falls in a literal, a copy, a stored block, or the first symbol (capacity 0)."""
    text = case("text100000.txt")
    fixed = zlib_stream(text[40000:42000], 6, "fixed", "zlib")
    stored = zlib_stream(text[1000:1800], 0, "default", "gzip")
    copies = fixed_block(list(b"abcdefgh") + [(200, 8)] + list(b"xyz") + [(100, 3)]).getbytes()
    copies_out = expand(list(b"abcdefgh") + [(200, 8)] + list(b"xyz") + [(100, 3)])
    out = []
    for cap in (0, 1, 100, 1000, 1999, 2000, 2001):
        out.append(entry(f"fixed_cap{cap}", "zlib", fixed, None if cap < 2000 else
                         text[40000:42000], dst_cap=cap))
    for cap in (0, 5, 400, 799, 800):
        out.append(entry(f"stored_cap{cap}", "gzip", stored, None if cap < 800 else
                         text[1000:1800], dst_cap=cap))
    for cap in (8, 9, 100, 207, 208, 209, 250, 310, len(copies_out)):
        out.append(entry(f"copy_cap{cap}", "raw", copies,
                         None if cap < len(copies_out) else copies_out, dst_cap=cap))
    return out


def named_set(name: str, workdir: Path) -> list:
    """A stream set by name: basic, zlib_<strategy>, tools (writers' outputs under
    ``workdir``), fixtures, copies, headers, corrupt_bits (flipped bits and truncations),
    corrupt_fields (trailers, stored lengths, codes, headers), overflow, dynamic_valid,
    table_reuse, dynamic_errors (every dynamic-header error class), dynamic_corrupt (random
    faults in dynamic streams)."""
    if name == "basic":
        return basic_set()
    if name.startswith("zlib_"):
        return zlib_set(name[5:])
    if name == "tools":
        return tools_set(workdir)
    if name == "fixtures":
        return fixtures_set()
    if name == "copies":
        return copies_set()
    if name == "headers":
        return header_set()
    if name == "corrupt_bits":
        return [i for i in corrupt_set() if i["name"].startswith(("flip_", "trunc_"))]
    if name == "corrupt_fields":
        return [i for i in corrupt_set() if not i["name"].startswith(("flip_", "trunc_"))]
    if name == "overflow":
        return overflow_set()
    if name == "dynamic_valid":
        return dynamic_valid_set()
    if name == "table_reuse":
        return table_reuse_set()
    if name == "dynamic_errors":
        return dynamic_error_set()
    if name == "dynamic_corrupt":
        return corrupt_dynamic_set()
    raise KeyError(f"no stream set {name}")


def table_reuse_set() -> list:
    """Jobs to run one after another on one lane, so that each starts with the tables the
    one before left: fixed after dynamic, dynamic after fixed, two dynamic jobs with
    different codes, a dynamic block whose code lengths are those of the fixed code (but
    for symbols 284 and 285, of 7 bits, as 286 codes cannot fill the fixed code's space),
    then a fixed block in the same job and a fixed job after it. Every item is one job."""
    text = case("text100000.txt")
    fixed_a = zlib_stream(text[100:600], 6, "fixed", "raw")
    dyn_a = zlib_stream(text[1000:1600], 6, "default", "raw")
    dyn_b = zlib_stream(text_binary_mix(700, 3000), 6, "huffman", "zlib")
    fixed_b = zlib_stream(text[2000:2300], 1, "fixed", "zlib")
    w = BitWriter()
    part = text[4000:4400]
    near_fixed = FIXED_LITLEN_LENS[:284] + [7, 7]
    dynamic_block(_lz_items(part, b""), final=False, w=w, lit_lens=near_fixed,
                  dist_lens=[5] * 28 + [4, 4])
    fixed_block(list(text[4400:4500]), final=True, w=w)
    as_fixed = w.getbytes()
    as_fixed_data = part + text[4400:4500]
    seq = [("fixed_a", "raw", fixed_a, text[100:600]),
           ("dyn_a", "raw", dyn_a, text[1000:1600]),
           ("fixed_a_again", "raw", fixed_a, text[100:600]),
           ("fixed_b", "zlib", fixed_b, text[2000:2300]),
           ("dyn_b", "zlib", dyn_b, text_binary_mix(700, 3000)),
           ("dyn_a_again", "raw", dyn_a, text[1000:1600]),
           ("dyn_fixed_lengths", "raw", as_fixed, as_fixed_data),
           ("fixed_b_again", "zlib", fixed_b, text[2000:2300]),
           ("dyn_b_again", "zlib", dyn_b, text_binary_mix(700, 3000))]
    return [entry(f"reuse_{i}_{name}", fmt, stream, data)
            for i, (name, fmt, stream, data) in enumerate(seq)]


def split(items: list, dynamic: bool) -> list:
    return [i for i in items if i["dynamic"] == dynamic]


def save_set(items: list, path: Path):
    path.parent.mkdir(parents=True, exist_ok=True)
    rows = [dict(i, stream=i["stream"].hex(), data=None if i["data"] is None
                 else i["data"].hex()) for i in items]
    path.write_text(json.dumps(rows))


def load_set(path) -> list:
    rows = json.loads(Path(path).read_text())
    return [dict(r, stream=bytes.fromhex(r["stream"]),
                 data=None if r["data"] is None else bytes.fromhex(r["data"])) for r in rows]


def main(argv) -> int:
    if len(argv) != 2:
        print("usage: gen_inf_cases.py OUTDIR", file=sys.stderr)
        return 2
    outdir = Path(argv[1])
    outdir.mkdir(parents=True, exist_ok=True)
    for item in zlib_matrix():
        (outdir / f"{item['name']}.{item['fmt']}").write_bytes(item["stream"])
        print(f"{item['name']}: {len(item['data'])} -> {len(item['stream'])} bytes, "
              f"blocks {block_types(item['stream'], item['fmt'])}")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
