"""Zstandard test frames, written at test time ("Zstandard Compression Format", version 0.4.3).

Valid frames come from two independent writers: the zstandard package (python-zstandard) and
the Debian ``zstd`` tool. Hand-made frames (``FrameBuilder``) cover block and section types that
the writers choose rarely, and the error set corrupts a frame at a known field: each error
case carries the code and byte offset that doc/descriptors.rst (section "Zstandard frames")
gives for that field, and the content that stays written before it, worked out here from the
frame's layout, not by the reference model.

Run ``python gen_zstd_cases.py OUTDIR`` to write the valid set and the error set as files (a
frame a file, ``.zst``) for inspection; the tests call the functions directly.
"""

import shutil
import subprocess
import sys
import tempfile
from functools import lru_cache
from pathlib import Path

import zstandard

import gen_cases

ZSTD_MAGIC = 0xFD2FB528
SKIPPABLE_MAGIC = 0x184D2A50
BLOCK_RAW = 0
BLOCK_RLE = 1
BLOCK_COMPRESSED = 2
BLOCK_RESERVED = 3
MAX_BLOCK = 128 << 10



@lru_cache(maxsize=None)
def case(name: str) -> bytes:
    """One input of gen_cases.py, computed once per process."""
    return gen_cases.case_bytes(name)


def mix(size: int, start: int = 0) -> bytes:
    """``size`` bytes of the 512 KiB text-and-binary mix from ``start``."""
    data = case("mix512k.bin")
    start %= max(1, len(data) - size)
    return data[start:start + size]


def text(size: int) -> bytes:
    return case("text100000.txt")[:size] if size <= 100000 else (
        case("text100000.txt") * (size // 100000 + 1))[:size]


# Writers ------------------------------------------------------------------------------------

def package_frame(data: bytes, level: int = 3, checksum: bool = True, content_size: bool = True,
                  window_log: int = 0, streamed: bool = False) -> bytes:
    """A frame from the zstandard package. ``window_log`` 0 keeps the level's window;
    ``streamed`` writes through the streaming interface, so no content size is known."""
    if window_log:
        params = zstandard.ZstdCompressionParameters.from_level(
            level, window_log=window_log, write_checksum=int(checksum),
            write_content_size=int(content_size))
        comp = zstandard.ZstdCompressor(compression_params=params)
    else:
        comp = zstandard.ZstdCompressor(level=level, write_checksum=checksum,
                                        write_content_size=content_size)
    if streamed:
        obj = comp.compressobj()
        frame = obj.compress(data) + obj.flush()
    else:
        frame = comp.compress(data)
    return frame


def package_decompress(frames: bytes) -> bytes:
    """The package's content of every frame of ``frames`` (skippable frames passed over)."""
    dctx = zstandard.ZstdDecompressor(max_window_size=1 << 31)
    return dctx.decompressobj(read_across_frames=True).decompress(frames)


def package_content(frames: bytes):
    """The package's content of a source, frame by frame: ``(content, complete)``, where
    ``complete`` says that the source ends at the end of a frame. Raises zstandard.ZstdError
    on a frame the package rejects."""
    dctx = zstandard.ZstdDecompressor(max_window_size=1 << 31)
    content = bytearray()
    rest = frames
    while rest:
        dobj = dctx.decompressobj()
        content += dobj.decompress(rest)
        if not dobj.eof:
            return bytes(content), False
        rest = dobj.unused_data
    return bytes(content), True


def tool_frame(data: bytes, args, workdir: Path) -> bytes:
    """A frame from the ``zstd`` program with ``args`` (e.g. ``["-19"]``, ``["--fast=5"]``).
    A missing program raises FileNotFoundError: the test fails, it is not skipped."""
    if shutil.which("zstd") is None:
        raise FileNotFoundError("zstd is not installed (Debian package zstd)")
    workdir.mkdir(parents=True, exist_ok=True)
    with tempfile.TemporaryDirectory(dir=workdir) as tmp:
        src = Path(tmp) / "in.bin"
        src.write_bytes(data)
        res = subprocess.run(["zstd", "-q", "-c", "--no-progress"] + list(args) + [str(src)],
                             capture_output=True, check=False, timeout=120)
    if res.returncode != 0 or not res.stdout:
        raise RuntimeError(f"zstd {' '.join(args)} failed ({res.returncode}): "
                           f"{res.stderr.decode(errors='replace')[:200]}")
    return res.stdout


def skippable(payload: bytes, nibble: int = 0) -> bytes:
    return ((SKIPPABLE_MAGIC | nibble).to_bytes(4, "little") + len(payload).to_bytes(4, "little")
            + payload)


# Hand-made frames ---------------------------------------------------------------------------

def window_descriptor(exponent: int, mantissa: int = 0) -> int:
    return (exponent << 3) | mantissa


class FrameBuilder:
    """A frame put together field by field; ``layout`` records each field's byte offset."""

    def __init__(self, window_desc=0x00, content_size=None, fcs_bytes=None, single=False,
                 checksum=False, dict_id=None, did_bytes=0, reserved=False):
        self.out = bytearray(ZSTD_MAGIC.to_bytes(4, "little"))
        self.layout = {"magic": 0, "blocks": []}
        self.content = bytearray()
        self.checksum = checksum
        if content_size is not None and fcs_bytes is None:
            fcs_bytes = 1 if single and content_size < 256 else (
                2 if 256 <= content_size < 65792 else (4 if content_size < 1 << 32 else 8))
        fcs_bytes = fcs_bytes or 0
        fcs_flag = {0: 0, 1: 0, 2: 1, 4: 2, 8: 3}[fcs_bytes]
        if fcs_bytes == 1 and not single:
            raise ValueError("a one-byte content size needs the single-segment flag")
        did_flag = {0: 0, 1: 1, 2: 2, 4: 3}[did_bytes]
        fhd = (fcs_flag << 6) | (int(single) << 5) | (int(reserved) << 3) | (
            int(checksum) << 2) | did_flag
        self.layout["descriptor"] = len(self.out)
        self.out.append(fhd)
        if not single:
            self.layout["window"] = len(self.out)
            self.out.append(window_desc)
        if did_bytes:
            self.layout["dict_id"] = len(self.out)
            self.out += (dict_id or 0).to_bytes(did_bytes, "little")
        if fcs_bytes:
            self.layout["content_size"] = len(self.out)
            value = content_size - 256 if fcs_bytes == 2 else content_size
            self.out += value.to_bytes(fcs_bytes, "little")

    def block(self, block_type: int, body: bytes, size=None, last=False, regenerated=b""):
        """A block: ``size`` defaults to the body's length (RLE: the regenerated length)."""
        if size is None:
            size = len(regenerated) if block_type == BLOCK_RLE else len(body)
        self.layout["blocks"].append(len(self.out))
        self.out += ((size << 3) | (block_type << 1) | int(last)).to_bytes(3, "little")
        self.out += body
        self.content += regenerated
        return self

    def raw(self, data: bytes, last=False):
        return self.block(BLOCK_RAW, data, last=last, regenerated=data)

    def rle(self, byte: int, count: int, last=False):
        return self.block(BLOCK_RLE, bytes((byte,)), last=last, regenerated=bytes((byte,)) * count)

    def compressed(self, body: bytes, regenerated: bytes, last=False):
        return self.block(BLOCK_COMPRESSED, body, last=last, regenerated=regenerated)

    def end(self, checksum_value=None) -> bytes:
        if self.checksum:
            self.layout["checksum"] = len(self.out)
            if checksum_value is None:
                import xxhash
                checksum_value = xxhash.xxh64_intdigest(bytes(self.content)) & 0xFFFFFFFF
            self.out += checksum_value.to_bytes(4, "little")
        return bytes(self.out)


def raw_literals_header(count: int) -> bytes:
    """Literals_Section_Header of raw literals (type 0) with the shortest size format."""
    if count < 32:
        return bytes((count << 3,))
    if count < 4096:
        return ((count << 4) | (1 << 2)).to_bytes(2, "little")
    return ((count << 4) | (3 << 2)).to_bytes(3, "little")


def rle_literals_header(count: int) -> bytes:
    return bytes((raw_literals_header(count)[0] | 1,)) + raw_literals_header(count)[1:]


def compressed_literals_header(lit_type: int, size_format: int, regenerated: int,
                               compressed: int) -> bytes:
    """Literals_Section_Header of Huffman literals (type 2 or 3)."""
    bits = (10, 10, 14, 18)[size_format]
    nbytes = (3, 3, 4, 5)[size_format]
    value = lit_type | (size_format << 2) | (regenerated << 4) | (compressed << (4 + bits))
    return value.to_bytes(nbytes, "little")


def direct_tree(weights) -> bytes:
    """A Huffman_Tree_Description with the listed weights in the direct (4-bit) form."""
    count = len(weights)
    body = bytearray()
    for i in range(0, count, 2):
        high = weights[i]
        low = weights[i + 1] if i + 1 < count else 0
        body.append((high << 4) | low)
    return bytes((127 + count,)) + bytes(body)


def two_symbol_tree(sym_a: int, sym_b: int) -> bytes:
    """The tree of two literals ``sym_a < sym_b`` with one-bit codes (sym_a 0, sym_b 1)."""
    weights = [0] * sym_b
    weights[sym_a] = 1
    return direct_tree(weights)


def one_bit_stream(bits) -> bytes:
    """A backward stream of one-bit codes: ``bits`` in decoding order, then the padding bit."""
    value = 1
    for bit in bits:
        value = (value << 1) | bit
    return value.to_bytes((value.bit_length() + 7) // 8, "little")


def sequences_rle(count: int, ll_code: int, of_code: int, ml_code: int, extra) -> bytes:
    """A sequences section in RLE mode for all three types: the header, the three symbol
    bytes and a backward bitstream. ``extra`` holds ``(offset_bits, ml_bits, ll_bits)`` per
    sequence as ``(value, nbits)`` pairs, read in that order; state updates read no bits."""
    header = bytes((count,)) if count < 128 else (((count >> 8) + 0x80).to_bytes(1, "little")
                                                  + bytes((count & 0xFF,)))
    modes = (1 << 6) | (1 << 4) | (1 << 2)
    value = 1
    for fields in extra:
        for field_value, nbits in fields:
            value = (value << nbits) | field_value
    stream = value.to_bytes((value.bit_length() + 7) // 8, "little")
    return header + bytes((modes, ll_code, of_code, ml_code)) + stream


def ncount_description(norm, accuracy_log: int) -> bytes:
    """An FSE table description of the normalized counts ``norm`` (-1 for "less than 1"), the
    inverse of section "FSE Table Description"."""
    value = accuracy_log - 5
    nbits_out = 4
    remaining = 1 << accuracy_log
    index = 0
    while remaining > 0:
        prob = norm[index]
        max_value = remaining + 1
        nbits = max_value.bit_length()
        low_count = (1 << nbits) - 1 - max_value
        code = prob + 1
        if code < low_count:
            value |= code << nbits_out
            nbits_out += nbits - 1
        else:
            if code >= 1 << (nbits - 1):
                code += low_count
            value |= code << nbits_out
            nbits_out += nbits
        remaining -= 1 if prob < 0 else prob
        index += 1
        if prob == 0:
            run = 0
            while index + run < len(norm) and norm[index + run] == 0:
                run += 1
            index += run
            while True:
                step = min(run, 3)
                value |= step << nbits_out
                nbits_out += 2
                run -= step
                if step != 3:
                    break
    return value.to_bytes((nbits_out + 7) // 8, "little")


def sequence_fields(of_code: int, of_extra: int, ml_bits: int = 0, ml_extra: int = 0,
                    ll_bits: int = 0, ll_extra: int = 0):
    """One sequence's extra-bit fields in reading order (offset, match length, literals
    length), for ``sequences_rle``."""
    return ((of_extra, of_code), (ml_extra, ml_bits), (ll_extra, ll_bits))


# Offset_Value 4 (offset 1) from offset code 2 with extra bits 0; code 2 extra 1 is offset 2.
OFFSET_1 = sequence_fields(2, 0)
OFFSET_2 = sequence_fields(2, 1)
LL_CODE_1 = 1            # literals length 1, no extra bits
LL_CODE_0 = 0            # literals length 0
ML_CODE_3 = 0            # match length 3, no extra bits
ML_CODE_515 = 45         # match length 515 plus 9 extra bits
ML_515_BITS = 9


def sequence_block(literals: bytes, count: int, ll_code: int, of_code: int, ml_code: int,
                   fields) -> bytes:
    """A compressed block body: raw literals, then an all-RLE sequences section."""
    return (raw_literals_header(len(literals)) + literals
            + sequences_rle(count, ll_code, of_code, ml_code, fields))


# The valid hand-made set ----------------------------------------------------------------------

def handmade_valid():
    """``(name, frames, content)`` of hand-made valid frames (the package decodes each to the
    same content: test_zstd_model checks it)."""
    cases = []
    data = text(300)

    fb = FrameBuilder(content_size=300, fcs_bytes=2, checksum=True)
    fb.raw(data[:100]).rle(0x41, 100).raw(data[100:200], last=True)
    cases.append(("raw_rle_blocks", fb.end(), bytes(fb.content)))

    fb = FrameBuilder(single=True, content_size=0)
    fb.raw(b"", last=True)
    cases.append(("empty_raw_block", fb.end(), b""))

    fb = FrameBuilder(window_desc=window_descriptor(13), did_bytes=4, dict_id=0, checksum=True)
    fb.raw(data[:64], last=True)
    cases.append(("window_8m_dict_id_0", fb.end(), bytes(fb.content)))

    # Unused_bit (descriptor bit 4) is not interpreted.
    fb = FrameBuilder(checksum=True)
    fb.out[fb.layout["descriptor"]] |= 0x10
    fb.raw(data[:30]).rle(0x2E, 20, last=True)
    cases.append(("unused_bit_set", fb.end(), bytes(fb.content)))

    lits = data[:40]
    fb = FrameBuilder()
    fb.compressed(raw_literals_header(len(lits)) + lits + b"\x00", lits, last=True)
    cases.append(("literal_only_raw", fb.end(), lits))

    fb = FrameBuilder(checksum=True)
    fb.compressed(rle_literals_header(300) + b"z" + b"\x00", b"z" * 300, last=True)
    cases.append(("literal_only_rle", fb.end(), b"z" * 300))

    tree = two_symbol_tree(ord("a"), ord("b"))
    stream = one_bit_stream([0, 1, 1, 0])
    body = compressed_literals_header(2, 0, 4, len(tree) + len(stream)) + tree + stream
    fb = FrameBuilder(checksum=True)
    fb.compressed(body + b"\x00", b"abba")
    body = compressed_literals_header(3, 0, 2, 1) + one_bit_stream([1, 0])
    fb.compressed(body + b"\x00", b"ba", last=True)
    cases.append(("huffman_one_stream_then_treeless", fb.end(), bytes(fb.content)))

    stream = one_bit_stream([0, 1])
    jump = (1).to_bytes(2, "little") * 3
    body = compressed_literals_header(2, 1, 8, len(tree) + 6 + 4) + tree + jump + stream * 4
    fb = FrameBuilder()
    fb.compressed(body + b"\x00", b"ab" * 4, last=True)
    cases.append(("huffman_four_streams", fb.end(), b"ab" * 4))

    fb = FrameBuilder(checksum=True)
    fb.compressed(sequence_block(b"abcd", 1, LL_CODE_1, 2, ML_CODE_3, [OFFSET_1]),
                  b"aaaabcd", last=True)
    cases.append(("sequences_rle_modes", fb.end(), b"aaaabcd"))

    # An offset of exactly the 1 KiB window (Offset_Value 1027: offset code 10, extra 3).
    fb = FrameBuilder(window_desc=window_descriptor(0))
    first = mix(1000, 5000)
    second = mix(1000, 9000)
    fb.raw(first).raw(second)
    whole = first + second + b"x"
    match = whole[len(whole) - 1024:len(whole) - 1024 + 3]
    fb.compressed(sequence_block(b"x", 1, LL_CODE_1, 10, ML_CODE_3, [sequence_fields(10, 3)]),
                  b"x" + match, last=True)
    cases.append(("offset_equal_to_window", fb.end(), bytes(fb.content)))
    return cases


def package_valid():
    """``(name, frames, content)`` of package frames: levels, checksum and content size on and
    off, empty and one-byte content, windows 1 KiB to 8 MiB, far matches, several frames and
    skippable frames."""
    cases = []
    sample = mix(96 * 1024, 12345)
    for level in (-7, -3, -1) + tuple(range(1, 20)):
        cases.append((f"level{level}", package_frame(sample, level), sample))
    words = text(60000)
    for level in (1, 3, 19):
        cases.append((f"text_level{level}", package_frame(words, level), words))
    for checksum in (False, True):
        for content_size in (False, True):
            name = f"checksum{int(checksum)}_size{int(content_size)}"
            cases.append((name, package_frame(sample[:20000], 3, checksum, content_size),
                          sample[:20000]))
    cases.append(("streamed", package_frame(sample, 3, streamed=True), sample))
    cases.append(("empty", package_frame(b""), b""))
    cases.append(("one_byte", package_frame(b"A"), b"A"))
    cases.append(("zeros", package_frame(bytes(70000), 3), bytes(70000)))
    # Blocks after the first that hold one byte value are RLE blocks.
    runs = bytes(300 * 1024)
    cases.append(("rle_blocks", package_frame(runs, 3), runs))
    noise = gen_cases._Xorshift(77).raw(20000)
    cases.append(("random", package_frame(noise, 3), noise))
    for window_log in range(10, 24):
        piece = mix(24 * 1024 if window_log < 20 else 48 * 1024, window_log * 1000)
        cases.append((f"window_log{window_log}",
                      package_frame(piece, 3, content_size=False, window_log=window_log,
                                    streamed=True),
                      piece))
    cases.append(("far_matches", package_frame(far_match_input(), 3, window_log=20),
                  far_match_input()))
    large = mix(300 * 1024, 0)
    cases.append(("three_blocks", package_frame(large, 1), large))
    first, second = sample[:5000], words[:7000]
    frames = package_frame(first, 3) + package_frame(second, 19, checksum=False)
    cases.append(("two_frames", frames, first + second))
    frames = (skippable(b"meta", 0) + package_frame(first, 1) + skippable(b"", 15)
              + package_frame(second, 5) + skippable(bytes(300), 7))
    cases.append(("skippable_between", frames, first + second))
    cases.append(("skippable_only", skippable(b"only metadata", 3), b""))
    return cases


def far_match_input() -> bytes:
    """A 40 KiB random piece, 60 KiB of text, then the piece again: its matches reach 100 KiB
    back, past the inflate lane's 32 KiB of history."""
    piece = gen_cases._Xorshift(4242).raw(40 * 1024)
    return piece + text(60 * 1024) + piece


FAR_LITERALS = 33000
FAR_MATCHES = ((0, 2500), (100, 1000))  # (source position in the literals, length)


def far_two_match_frame():
    """``(frame, content, block_at)``: a frame from the zstandard package (window 128 KiB, no
    content size) of 33,000 random bytes followed by two copies from their start, a match of
    2,500 bytes 33,000 back, then one of 1,000 bytes 35,400 back: both reach past the inflate
    lane's 32 KiB of history. The package writes one compressed block (header at
    ``block_at``) of raw literals (the random bytes) and two sequences; that layout is
    checked here, so that a change of the package's choices fails the case, not the test."""
    lits = gen_cases._Xorshift(3300).raw(FAR_LITERALS)
    content = lits + b"".join(lits[at:at + n] for at, n in FAR_MATCHES)
    frame = package_frame(content, 3, window_log=17, content_size=False, streamed=True)
    block_at = single_block_at(frame)
    header = int.from_bytes(frame[block_at:block_at + 3], "little")
    lit_header = int.from_bytes(frame[block_at + 3:block_at + 6], "little")
    seq_at = block_at + 6 + FAR_LITERALS
    layout = {"window descriptor": (frame[5], window_descriptor(7)),
              "block type and last": (header & 7, (BLOCK_COMPRESSED << 1) | 1),
              "block size": (header >> 3, len(frame) - block_at - 3 - 4),
              "literals type and size format": (lit_header & 15, 3 << 2),
              "literals size": (lit_header >> 4, FAR_LITERALS),
              "sequences": (frame[seq_at], len(FAR_MATCHES))}
    for what, (got, want) in layout.items():
        if got != want:
            raise AssertionError(f"far_two_match_frame: {what} {got}, want {want}")
    if package_decompress(frame) != content:
        raise AssertionError("far_two_match_frame: the package's content differs")
    return frame, content, block_at


TOOL_ARGS = (("-1",), ("-3",), ("-9",), ("-19",), ("--fast=1",), ("--fast=5",),
             ("-3", "--no-check"), ("-6", "--no-check", "--no-content-size"))


def tool_valid(workdir: Path):
    """``(name, frames, content)`` of frames from the zstd program."""
    sample = mix(80 * 1024, 777)
    cases = []
    for args in TOOL_ARGS:
        name = "zstd" + "".join(a.replace("-", "_").replace("=", "") for a in args)
        cases.append((name, tool_frame(sample, args, workdir), sample))
    return cases


# The error set --------------------------------------------------------------------------------

def _err(name, frames, code, at, content=b"", cap=None, package_rejects=True, last=b"",
         prefix=False):
    """An error case: ``code`` (an ErrCode name) at byte ``at``; ``content`` is what stays
    written (with ``prefix``, the written bytes are only known to be a start of it, no longer
    than ``cap``); ``last`` is the content of the last frame whose blocks were all
    regenerated, whose checksum the record carries (no bytes when there is none)."""
    return {"name": name, "frames": frames, "code": code, "at": at, "content": content,
            "cap": cap, "package_rejects": package_rejects, "last": last, "prefix": prefix}


def error_set():
    """Frames corrupted on purpose at a known field, with the code and offset of the
    specification's rule for that field (doc/descriptors.rst, "Zstandard frames")."""
    cases = []
    data = text(4000)
    good = FrameBuilder(checksum=True)
    good.raw(data[:100], last=True)
    good_frame = good.end()
    header_end = 6       # magic, descriptor, window descriptor

    bad = bytearray(good_frame)
    bad[0] ^= 0x01
    cases.append(_err("magic_first", bytes(bad), "ZSTD_MAGIC", 0))
    cases.append(_err("magic_second", good_frame + bytes(bad), "ZSTD_MAGIC", len(good_frame),
                      data[:100], last=data[:100]))
    skip = skippable(b"abc", 9)
    cases.append(_err("magic_after_skippable", skip + bytes(bad), "ZSTD_MAGIC", len(skip)))

    fb = FrameBuilder(reserved=True)
    fb.raw(data[:10], last=True)
    cases.append(_err("reserved_bit", fb.end(), "ZSTD_RESERVED", 4))

    for name, desc in (("window_16m", window_descriptor(14)),
                       ("window_9m", window_descriptor(13, 1))):
        fb = FrameBuilder(window_desc=desc)
        fb.raw(data[:10], last=True)
        cases.append(_err(name, fb.end(), "ZSTD_WINDOW", 5, package_rejects=False))
    fb = FrameBuilder(single=True, content_size=(8 << 20) + 1, fcs_bytes=4)
    fb.raw(data[:10], last=True)
    cases.append(_err("window_single_segment", fb.end(), "ZSTD_WINDOW", 5))
    fb = FrameBuilder(single=True, content_size=(8 << 20) + 1, fcs_bytes=4, did_bytes=2,
                      dict_id=300)
    fb.raw(data[:10], last=True)
    cases.append(_err("dict_before_content_size", fb.end(), "ZSTD_DICT", 5))
    fb = FrameBuilder(window_desc=window_descriptor(14), did_bytes=1, dict_id=5)
    fb.raw(data[:10], last=True)
    cases.append(_err("window_before_dict", fb.end(), "ZSTD_WINDOW", 5))
    for did_bytes in (1, 2, 4):
        fb = FrameBuilder(did_bytes=did_bytes, dict_id=0x8001 if did_bytes == 4 else 7)
        fb.raw(data[:10], last=True)
        cases.append(_err(f"dict_id_{did_bytes}", fb.end(), "ZSTD_DICT", 6))

    fb = FrameBuilder()
    fb.block(BLOCK_RESERVED, data[:10], last=True)
    cases.append(_err("block_type_first", fb.end(), "ZSTD_BLOCK_TYPE", header_end))
    fb = FrameBuilder()
    fb.raw(data[:30]).block(BLOCK_RESERVED, data[:10], last=True)
    cases.append(_err("block_type_second", fb.end(), "ZSTD_BLOCK_TYPE", fb.layout["blocks"][1],
                      data[:30]))

    # Block maximum: min(Window_Size, 128 KiB).
    fb = FrameBuilder(window_desc=window_descriptor(0))
    fb.raw(data[:1025], last=True)
    cases.append(_err("raw_over_window", fb.end(), "ZSTD_BLOCK_SIZE", header_end))
    fb = FrameBuilder(window_desc=window_descriptor(0))
    fb.raw(data[:1024]).rle(0x20, 1025, last=True)
    cases.append(_err("rle_over_window", fb.end(), "ZSTD_BLOCK_SIZE", fb.layout["blocks"][1],
                      data[:1024]))
    fb = FrameBuilder(window_desc=window_descriptor(10))
    fb.rle(0x20, MAX_BLOCK + 1, last=True)
    cases.append(_err("rle_over_128k", fb.end(), "ZSTD_BLOCK_SIZE", header_end))
    fb = FrameBuilder(window_desc=window_descriptor(0))
    fb.compressed(raw_literals_header(1022) + data[:1022] + b"\x00", b"", last=True)
    frame = bytearray(fb.end())
    frame[header_end:header_end + 3] = ((1025 << 3) | (BLOCK_COMPRESSED << 1) | 1).to_bytes(
        3, "little")
    cases.append(_err("compressed_over_window", bytes(frame) + bytes(2), "ZSTD_BLOCK_SIZE",
                      header_end))
    fb = FrameBuilder()
    fb.compressed(raw_literals_header(20) + data[:20], b"", last=True)
    cases.append(_err("no_sequences_header", fb.end(), "ZSTD_BLOCK_SIZE", header_end))

    body_at = header_end + 3
    fb = FrameBuilder()
    fb.compressed(raw_literals_header(40) + data[:10], b"", last=True)
    cases.append(_err("raw_literals_past_block", fb.end(), "ZSTD_LITERALS", body_at))
    fb = FrameBuilder(window_desc=window_descriptor(0))
    fb.compressed(rle_literals_header(2000) + b"q" + b"\x00", b"", last=True)
    cases.append(_err("literals_over_maximum", fb.end(), "ZSTD_LITERALS", body_at))
    fb = FrameBuilder()
    fb.compressed(b"", b"", last=True)
    # The format gives every compressed block a literals section header; the package
    # accepts an empty one.
    cases.append(_err("empty_compressed_block", fb.end(), "ZSTD_LITERALS", body_at,
                      package_rejects=False))
    tree = two_symbol_tree(ord("a"), ord("b"))
    fb = FrameBuilder()
    fb.compressed(compressed_literals_header(2, 0, 4, 200) + tree + b"\x16" + b"\x00",
                  b"", last=True)
    cases.append(_err("huffman_size_past_block", fb.end(), "ZSTD_LITERALS", body_at))
    fb = FrameBuilder()
    fb.compressed(compressed_literals_header(2, 1, 8, len(tree) + 4) + tree + bytes(4)
                  + b"\x00", b"", last=True)
    cases.append(_err("jump_table_past_section", fb.end(), "ZSTD_LITERALS", body_at))
    stream = one_bit_stream([0, 1])
    jump = (1).to_bytes(2, "little") * 3
    body = compressed_literals_header(2, 1, 8, len(tree) + 6 + 3) + tree + jump + stream * 3
    fb = FrameBuilder()
    fb.compressed(body + b"\x00", b"", last=True)
    cases.append(_err("stream4_empty", fb.end(), "ZSTD_LITERALS", body_at))
    body = compressed_literals_header(2, 1, 5, len(tree) + 6 + 4) + tree + jump + stream * 4
    fb = FrameBuilder()
    fb.compressed(body + b"\x00", b"", last=True)
    cases.append(_err("four_streams_five_literals", fb.end(), "ZSTD_LITERALS", body_at))

    tree_at = body_at + 3
    for name, weights in (("tree_not_power_of_2", [3, 1]),
                          ("tree_max_bits_12", [11, 11]),
                          ("tree_weight_12", [12, 1]),
                          ("tree_no_weight_1", [2, 2])):
        tree_bytes = direct_tree(weights)
        body = compressed_literals_header(2, 0, 1, len(tree_bytes) + 1) + tree_bytes + b"\x01"
        fb = FrameBuilder()
        fb.compressed(body + b"\x00", b"", last=True)
        cases.append(_err(name, fb.end(), "ZSTD_HUF_TREE", tree_at))
    body = compressed_literals_header(2, 0, 1, 10) + bytes((255,)) + bytes(9)
    fb = FrameBuilder()
    fb.compressed(body + b"\x00", b"", last=True)
    cases.append(_err("tree_past_literals", fb.end(), "ZSTD_HUF_TREE", tree_at))
    body = compressed_literals_header(2, 0, 1, 2) + b"\x00" + b"\x01"
    fb = FrameBuilder()
    fb.compressed(body + b"\x00", b"", last=True)
    cases.append(_err("tree_no_weights", fb.end(), "ZSTD_HUF_TREE", tree_at))
    weights_table = ncount_description([16, 16], 5)
    for name, stream_bytes in (("tree_fse_no_padding", b"\x35\x00"),
                               ("tree_fse_no_states", b"\x01")):
        tree_bytes = bytes((len(weights_table) + len(stream_bytes),)) + weights_table + (
            stream_bytes)
        body = compressed_literals_header(2, 0, 1, len(tree_bytes) + 1) + tree_bytes + b"\x01"
        fb = FrameBuilder()
        fb.compressed(body + b"\x00", b"", last=True)
        cases.append(_err(name, fb.end(), "ZSTD_HUF_TREE", tree_at))
    tree_bytes = bytes((3,)) + bytes((0x02,)) + b"\xff\x01"
    body = compressed_literals_header(2, 0, 1, len(tree_bytes) + 1) + tree_bytes + b"\x01"
    fb = FrameBuilder()
    fb.compressed(body + b"\x00", b"", last=True)
    cases.append(_err("tree_fse_accuracy_7", fb.end(), "ZSTD_FSE_TABLE", tree_at + 1))

    stream_at = tree_at + len(tree)
    for name, count, stream in (("huf_stream_short", 5, one_bit_stream([0, 1, 1, 0])),
                                ("huf_stream_bits_left", 3, one_bit_stream([0, 1, 1, 0])),
                                ("huf_stream_no_padding", 4, b"\x06\x00")):
        body = compressed_literals_header(2, 0, count, len(tree) + len(stream)) + tree + stream
        fb = FrameBuilder()
        fb.compressed(body + b"\x00", b"", last=True)
        cases.append(_err(name, fb.end(), "ZSTD_HUF_STREAM", stream_at))
    stream = one_bit_stream([0, 1])
    # The third stream, 0x0d, holds three bits for its two one-bit literals.
    body = (compressed_literals_header(2, 1, 8, len(tree) + 6 + 4) + tree + jump + stream * 2
            + b"\x0d" + stream)
    fb = FrameBuilder()
    fb.raw(data[:7])
    fb.compressed(body + b"\x00", b"", last=True)
    third_at = fb.layout["blocks"][1] + 3 + 3 + len(tree) + 6 + 2
    cases.append(_err("huf_stream_third_of_four", fb.end(), "ZSTD_HUF_STREAM", third_at,
                      data[:7]))

    fb = FrameBuilder()
    fb.compressed(compressed_literals_header(3, 0, 2, 1) + one_bit_stream([1, 0]) + b"\x00",
                  b"", last=True)
    cases.append(_err("treeless_first", fb.end(), "ZSTD_TREELESS", body_at))

    lits = b"abcd"
    seq_at = body_at + 1 + len(lits)
    for name, modes in (("seq_reserved_bits", 0x55), ("seq_repeat_first_block", 0x30)):
        section = bytes((1, modes, LL_CODE_1, 2, ML_CODE_3)) + b"\x01"
        fb = FrameBuilder()
        fb.compressed(raw_literals_header(len(lits)) + lits + section, b"", last=True)
        cases.append(_err(name, fb.end(), "ZSTD_SEQ_HEADER", seq_at))
    tables_at = seq_at + 2
    for name, modes, tables in (
            ("ll_accuracy_10", 0x80, bytes((0x05,))),
            ("of_accuracy_9", 0x60, bytes((LL_CODE_1, 0x04))),
            ("ll_rle_symbol_36", 0x40, bytes((36,))),
            ("ml_rle_symbol_53", 0x54, bytes((LL_CODE_1, 2, 53))),
            ("ll_counts_past_alphabet", 0x80, ncount_description([0] * 36 + [64], 6)),
            ("ll_description_past_block", 0x80, b"\x01")):
        section = bytes((1, modes)) + tables
        fb = FrameBuilder()
        fb.compressed(raw_literals_header(len(lits)) + lits + section, b"", last=True)
        at = tables_at + (len(tables) - 1 if name in ("of_accuracy_9", "ml_rle_symbol_53")
                          else 0)
        cases.append(_err(name, fb.end(), "ZSTD_FSE_TABLE", at))

    stream_at = seq_at + 5
    cases_seq = (
        ("seq_stream_no_padding", 1, [], b"\x00", b""),
        ("seq_stream_bits_left", 1, [OFFSET_1, ((1, 1),)], None, b"aaaa"),
        ("seq_stream_bits_missing", 2, [OFFSET_1], None, b"aaaa"),
    )
    for name, count, fields, stream, content in cases_seq:
        fb = FrameBuilder()
        section = sequences_rle(count, LL_CODE_1, 2, ML_CODE_3, fields)
        if stream is not None:
            section = section[:5] + stream
        fb.compressed(raw_literals_header(len(lits)) + lits + section, b"", last=True)
        cases.append(_err(name, fb.end(), "ZSTD_SEQ_STREAM", stream_at, content))
    one = b"a"
    stream_at_one = body_at + 1 + len(one) + 5
    fb = FrameBuilder()
    fb.compressed(sequence_block(one, 2, LL_CODE_1, 2, ML_CODE_3, [OFFSET_1, OFFSET_1]), b"",
                  last=True)
    cases.append(_err("literals_overrun", fb.end(), "ZSTD_LIT_OVERRUN", stream_at_one,
                      b"aaaa"))
    fb = FrameBuilder()
    fb.compressed(sequence_block(one, 1, LL_CODE_1, 2, ML_CODE_3, [OFFSET_2]), b"", last=True)
    cases.append(_err("offset_before_frame", fb.end(), "ZSTD_OFFSET", stream_at_one))
    fb = FrameBuilder()
    fb.raw(data[:50])
    fb.compressed(sequence_block(one, 1, LL_CODE_0, 1, ML_CODE_3, [sequence_fields(1, 1)]),
                  b"", last=True)
    at = fb.layout["blocks"][1] + 3 + 1 + len(one) + 5
    cases.append(_err("repeat_offset_zero", fb.end(), "ZSTD_OFFSET", at, data[:50]))
    fb = FrameBuilder(window_desc=window_descriptor(0))
    fb.raw(data[:1000]).raw(data[1000:2000])
    fb.compressed(sequence_block(b"x", 1, LL_CODE_1, 10, ML_CODE_3, [sequence_fields(10, 79)]),
                  b"", last=True)
    at = fb.layout["blocks"][2] + 3 + 1 + 1 + 5
    # The package does not hold a frame to its window inside the frame's own content.
    cases.append(_err("offset_past_window", fb.end(), "ZSTD_OFFSET", at, data[:2000],
                      package_rejects=False))
    first_1k = FrameBuilder(window_desc=window_descriptor(0))
    two = b"aa"
    fields = [sequence_fields(2, 0, ML_515_BITS, 0)] * 2
    first_1k.compressed(sequence_block(two, 2, LL_CODE_1, 2, ML_CODE_515, fields), b"",
                        last=True)
    cases.append(_err("block_output_over_maximum", first_1k.end(), "ZSTD_BLOCK_OUTPUT",
                      header_end, b"a" * 516))

    sample = mix(20000, 3000)
    frame = bytearray(package_frame(sample, 3, checksum=True))
    frame[-1] ^= 0x80
    cases.append(_err("checksum_mismatch", bytes(frame), "ZSTD_CHECKSUM", len(frame) - 4,
                      sample, last=sample))
    fb = FrameBuilder(checksum=True)
    fb.raw(data[:100]).rle(0x41, 100, last=True)
    frame = fb.end(checksum_value=0x12345678)
    cases.append(_err("checksum_mismatch_raw", frame, "ZSTD_CHECKSUM", fb.layout["checksum"],
                      bytes(fb.content), last=bytes(fb.content)))
    for name, size in (("content_size_larger", 301), ("content_size_smaller", 299)):
        fb = FrameBuilder(content_size=size, fcs_bytes=2)
        fb.raw(data[:100]).rle(0x41, 100).raw(data[100:200], last=True)
        cases.append(_err(name, fb.end(), "ZSTD_CONTENT_SIZE", fb.layout["blocks"][2],
                          bytes(fb.content), last=bytes(fb.content)))

    # Output capacity: a raw or RLE block whose size passes the room left is not written at
    # all, and the offset is its header; in a compressed block the sequence that does not fit
    # is not written.
    fb = FrameBuilder()
    fb.raw(data[:100]).rle(0x41, 50).raw(data[100:200], last=True)
    frame = fb.end()
    blocks = fb.layout["blocks"]
    ends = (0, 100, 150)
    for cap, block in ((0, 0), (60, 0), (120, 1), (150, 2), (249, 2)):
        cases.append(_err(f"cap{cap}_handmade", frame, "OUT_OVERFLOW", blocks[block],
                          bytes(fb.content[:ends[block]]), cap=cap, package_rejects=False))
    # The RLE block's header passes the room before its byte is read: OUT_OVERFLOW, not
    # INPUT_END.
    cases.append(_err("cap120_rle_byte_cut", frame[:blocks[1] + 3], "OUT_OVERFLOW", blocks[1],
                      data[:100], cap=120, package_rejects=False))
    frame = package_frame(sample, 3)
    for cap in (1, 10000, len(sample) - 1):
        cases.append(_err(f"cap{cap}_package", frame, "OUT_OVERFLOW", single_block_at(frame),
                          sample, cap=cap, package_rejects=False, prefix=True))
    return cases


def walk_to_compressed(source: bytes):
    """Walk a source's frames by their structural fields alone (magic numbers, the header's
    flags, block headers, skippable sizes) to the first compressed block whose header is whole
    in the source. Returns ``(offset, content, last)``: the block header's offset (None when
    the walk meets no such block), the content of the raw and RLE blocks before it, and the
    content of the last frame whose blocks all came before it (None when there is none)."""
    size = len(source)
    pos = 0
    content = bytearray()
    last = None
    while pos + 5 <= size:
        magic = int.from_bytes(source[pos:pos + 4], "little")
        if magic & 0xFFFFFFF0 == SKIPPABLE_MAGIC:
            if pos + 8 > size:
                break
            pos += 8 + int.from_bytes(source[pos + 4:pos + 8], "little")
            continue
        if magic != ZSTD_MAGIC:
            break
        fhd = source[pos + 4]
        single = (fhd >> 5) & 1
        pos += 5 + (1 - single) + (0, 1, 2, 4)[fhd & 3] + (single, 2, 4, 8)[fhd >> 6]
        start = len(content)
        while pos + 3 <= size:
            header = int.from_bytes(source[pos:pos + 3], "little")
            block_type = (header >> 1) & 3
            block_size = header >> 3
            if block_type == BLOCK_COMPRESSED:
                return pos, bytes(content), last
            if block_type == BLOCK_RESERVED or pos + 4 > size:
                return None, bytes(content), last
            if block_type == BLOCK_RAW:
                content += source[pos + 3:pos + 3 + block_size]
                pos += 3 + block_size
            else:
                content += source[pos + 3:pos + 4] * block_size
                pos += 4
            if header & 1:
                last = bytes(content[start:])
                pos += 4 if fhd & 0x04 else 0
                break
        else:
            break
    return None, bytes(content), last


def single_block_at(frame: bytes) -> int:
    """The first block header of a frame (after the frame header), from the header's flags."""
    fhd = frame[4]
    single = (fhd >> 5) & 1
    fcs_bytes = (single, 2, 4, 8)[fhd >> 6]
    return 5 + (0 if single else 1) + (0, 1, 2, 4)[fhd & 3] + fcs_bytes


def main(argv) -> int:
    if len(argv) != 2:
        print("usage: gen_zstd_cases.py OUTDIR", file=sys.stderr)
        return 2
    outdir = Path(argv[1])
    outdir.mkdir(parents=True, exist_ok=True)
    valid = handmade_valid() + package_valid() + tool_valid(outdir / "tool")
    for name, frames, content in valid:
        (outdir / f"{name}.zst").write_bytes(frames)
        print(f"{name}.zst: {len(frames)} bytes, content {len(content)}")
    for item in error_set():
        (outdir / f"err_{item['name']}.zst").write_bytes(item["frames"])
        print(f"err_{item['name']}.zst: {item['code']} at byte {item['at']}")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
