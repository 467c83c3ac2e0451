"""Inflate test streams: Deflate, zlib and gzip streams made from the project's own inputs.

Streams are made when a test asks for them (nothing is stored): by Python's zlib at every level
and strategy, by the Deflate writers that Debian packages (gzip, pigz, zopfli,
libdeflate-gzip), by a small bit writer for hand-made blocks (copies at chosen distances, codes
that are not valid), and by corrupting a valid stream (a flipped bit, a truncation, a bad
trailer or stored length). Inputs are slices of the cases of gen_cases.py.

``python gen_inf_cases.py OUTDIR`` writes the zlib matrix into OUTDIR, for a look with other
tools.
"""

import json
import shutil
import subprocess
import tempfile
import sys
import zlib
from pathlib import Path

import gen_cases
from ampmodel.deflate_enc import DIST_BASE, DIST_EXTRA, LENGTH_BASE, LENGTH_EXTRA
from ampmodel.inflate import _Run
from ampmodel.records import Format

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


def zlib_stream(data: bytes, level: int, strategy: str, fmt: str) -> bytes:
    """``data`` compressed by Python's zlib in format ``fmt`` (raw, zlib, gzip)."""
    comp = zlib.compressobj(level, zlib.DEFLATED, WBITS[fmt], 8, STRATEGIES[strategy])
    return comp.compress(data) + comp.flush()


class _TypeRun(_Run):
    """The model's inflate, noting the type of each block whose header it starts to parse."""

    def __init__(self, *args):
        super().__init__(*args)
        self.types = []
        self._in_dynamic = False

    def stored_block(self):
        self.types.append(BTYPE_STORED)
        return super().stored_block()

    def dynamic_header(self, header):
        self.types.append(BTYPE_DYNAMIC)
        self._in_dynamic = True
        return super().dynamic_header(header)

    def huffman_block(self, *tables):
        if not self._in_dynamic:
            self.types.append(BTYPE_FIXED)
        self._in_dynamic = False
        return super().huffman_block(*tables)


def block_types(stream: bytes, fmt: str) -> list:
    """The BTYPE of every block of a stream, in order, as far as the model parses it."""
    run = _TypeRun(bytes(stream), FORMATS[fmt], None, b"")
    try:
        run.stream()
    except Exception:  # a bad stream: the types found up to the error
        pass
    return run.types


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
    corrupt_fields (trailers, stored lengths, codes, headers), overflow."""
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
    raise KeyError(f"no stream set {name}")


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
