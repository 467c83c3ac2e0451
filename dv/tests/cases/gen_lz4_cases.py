"""LZ4 block test sources (format-4 decompress jobs, doc/descriptors.rst, section "LZ4 blocks"):
blocks that Python's lz4.block writes from the project's inputs, and blocks that a small block
writer here builds sequence by sequence from "LZ4 Block Format Description" (section
"Compressed block format"): every class of literal and match length, chosen offsets, and
invalid blocks, each with the code, offset and output that the specification gives for it,
worked out here from the block's layout. Nothing is stored: the sources are made when a test
asks for them.

``python gen_lz4_cases.py OUTDIR`` writes the hand-made blocks into OUTDIR, for a look with
other tools.
"""

import sys
from pathlib import Path

import lz4.block

import gen_cases

TOKEN_FIELD_MAX = 15
MIN_MATCH = 4
# A literal length or a match length minus 4 of 15 or more is 15 in its token field, then
# bytes of 255 while 255 or more is left, then the rest (0 to 254).
EXTRA_STEP = 255
# The last sequence of a block the writer ends: at least this many literals, so that the
# format's end-of-block conditions hold (the last 5 bytes are literals, the last match starts
# at least 12 bytes before the end) and lz4.block takes the block.
END_LITERALS = 12
LANE_HISTORY = 32768
# Modes of lz4.block.compress: (mode, keyword arguments).
PACKAGE_MODES = {
    "default": ("default", {}),
    "fast8": ("fast", {"acceleration": 8}),
    "hc9": ("high_compression", {"compression": 9}),
    "hc12": ("high_compression", {"compression": 12}),
}


def length_field(value: int) -> tuple:
    """(token field, extra bytes) of a length value (a literal length, or a match length
    minus 4)."""
    if value < TOKEN_FIELD_MAX:
        return value, b""
    rest = value - TOKEN_FIELD_MAX
    return TOKEN_FIELD_MAX, b"\xff" * (rest // EXTRA_STEP) + bytes((rest % EXTRA_STEP,))


def sequence(literals: bytes, offset: int = None, match_len: int = None) -> bytes:
    """One sequence: token, literal length's extra bytes, literals and, unless ``offset`` is
    None (a last sequence), the 2-byte offset and the match length's extra bytes."""
    lit_field, lit_extra = length_field(len(literals))
    if offset is None:
        return bytes((lit_field << 4,)) + lit_extra + literals
    match_field, match_extra = length_field(match_len - MIN_MATCH)
    return (bytes((lit_field << 4 | match_field,)) + lit_extra + literals
            + offset.to_bytes(2, "little") + match_extra)


class BlockWriter:
    """Builds a block and the bytes it decodes to, sequence by sequence; ``at`` is the source
    offset where the next sequence starts, ``content`` what the sequences so far give and
    ``literal_ends`` the source offsets right after each sequence's literals (where a source
    cut there ends the block)."""

    def __init__(self):
        self.block = bytearray()
        self.content = bytearray()
        self.literal_ends = []

    @property
    def at(self) -> int:
        return len(self.block)

    def seq(self, literals: bytes, offset: int, match_len: int) -> "BlockWriter":
        self.literal_ends.append(self.at + len(sequence(literals)))
        self.block += sequence(literals, offset, match_len)
        self.content += literals
        if not 0 < offset <= len(self.content):
            raise ValueError(f"offset {offset} with {len(self.content)} bytes before it")
        for _ in range(match_len):
            self.content.append(self.content[-offset])
        return self

    def end(self, literals: bytes) -> tuple:
        """The block closed by a sequence of ``literals`` only: (block, content)."""
        self.literal_ends.append(self.at + len(sequence(literals)))
        self.block += sequence(literals)
        self.content += literals
        return bytes(self.block), bytes(self.content)


def inputs(kind: str, size: int, seed: int = 1) -> bytes:
    """``size`` bytes of one kind of the project's inputs: "text", "records" (binary records),
    "random", "runs", "mix" (the text-and-binary mix) or "far" (random bytes whose first
    40,000 come back 40,000 bytes later and 33,000 bytes later again, so that a compressor
    finds offsets past 32 KiB)."""
    rng = gen_cases._Xorshift(seed)
    if kind == "text":
        return gen_cases._text(rng, size)
    if kind == "records":
        return gen_cases._records(rng, size)
    if kind == "random":
        return rng.raw(size)
    if kind == "runs":
        return gen_cases._runs(rng, size)
    if kind == "mix":
        return gen_cases._mix(rng, size)
    if kind == "far":
        head = rng.raw(40000)
        out = bytearray(head + gen_cases._text(rng, 1000) + head)
        while len(out) < size:
            out += gen_cases._text(rng, 2000) + out[-33000:-32000]
        return bytes(out[:size])
    raise KeyError(kind)


def package_block(data: bytes, mode: str = "default") -> bytes:
    """One block of ``data`` by lz4.block (no size prefix), in a mode of PACKAGE_MODES."""
    name, kwargs = PACKAGE_MODES[mode]
    return lz4.block.compress(data, mode=name, store_size=False, **kwargs)


def package_decompress(block: bytes, size: int) -> bytes:
    """lz4.block's decoding of ``block`` into at most ``size`` bytes."""
    return lz4.block.decompress(block, uncompressed_size=max(size, 1))


def _filler(n: int, seed: int) -> bytes:
    return gen_cases._Xorshift(seed).raw(n)


def _end_bytes(seed: int) -> bytes:
    return _filler(END_LITERALS, 1000 + seed)


def literal_length_blocks() -> list:
    """(name, block, content): a first sequence of each literal length class (0 to 14, 15,
    15 + 255 k and 15 + 255 k + r, 270 and 271), a match of 4 at offset 1 after it (offset 1
    needs a byte before it: a length-0 run follows a 1-byte one), the last literals."""
    out = []
    lengths = list(range(15)) + [15, 16, 254, 269, 270, 271, 524, 525, 15 + 255 * 3,
                                 15 + 255 * 3 + 100, 15 + 255 * 20 + 254]
    for n in lengths:
        w = BlockWriter()
        if n == 0:
            w.seq(b"Q", 1, 4)
        w.seq(_filler(n, n), 1, 4)
        block, content = w.end(_end_bytes(n))
        out.append((f"lit_len_{n}", block, content))
    # The last sequence's own literal length classes.
    for n in (15, 269, 270, 15 + 255 * 2):
        w = BlockWriter()
        block, content = w.seq(b"abcd", 4, 8).end(_filler(n, 500 + n))
        out.append((f"last_lit_len_{n}", block, content))
    return out


def match_length_blocks() -> list:
    """(name, block, content): matches of each length class (4 to 18, 19, 19 + 255 k, 19 +
    255 k + r, 273 and 274) at offset 7 after 7 literals."""
    out = []
    lengths = list(range(4, 19)) + [19, 20, 273, 274, 275, 19 + 255 * 2, 19 + 255 * 2 + 77,
                                    19 + 255 * 40 + 254]
    for n in lengths:
        w = BlockWriter()
        w.seq(b"0123456", 7, n)
        block, content = w.end(_end_bytes(n))
        out.append((f"match_len_{n}", block, content))
    return out


def offset_blocks() -> list:
    """(name, block, content): overlapping matches at offsets 1 to 15 (length 40, longer than
    the offset), offset 16 (length 16, not overlapping), each equal to the bytes written, and
    offsets 32768 (the lane's history), 32769 (one past it), 40000 and 65535 (the largest)
    after as many literals."""
    out = []
    for off in list(range(1, 17)):
        w = BlockWriter()
        w.seq(_filler(off, 2000 + off), off, 40 if off < 16 else 16)
        w.seq(b"x", off + 1, 5)
        block, content = w.end(_end_bytes(off))
        out.append((f"offset_{off}", block, content))
    for off, length in ((32768, 300), (32769, 300), (40000, 19), (65535, 1000)):
        w = BlockWriter()
        w.seq(_filler(off, 3000 + off), off, length)
        w.seq(b"tail", off - 17, 20)
        block, content = w.end(_end_bytes(off))
        out.append((f"offset_{off}", block, content))
    return out


def edge_blocks() -> list:
    """(name, block, content): the empty block (the single byte 0), blocks of literals only,
    a last token whose match nibble is set (the source ends after its literals), a block of
    many short sequences, and blocks that break the format's end-of-block conditions 2 and 3
    (not checked by this block: they decode as their sequences say)."""
    out = [("empty", b"\x00", b""), ("one_literal", b"\x10Z", b"Z"),
           ("last_token_match_nibble", b"\x5fhello", b"hello"),
           ("token_only_match_nibble", b"\x0f", b"")]
    w = BlockWriter()
    w.seq(b"abcdef", 6, 4)
    for k in range(300):
        w.seq(bytes((65 + k % 26,)) * (k % 3), 1 + k % 5, 4 + k % 17)
    out.append(("many_sequences",) + w.end(_end_bytes(7)))
    w = BlockWriter()
    out.append(("end_after_one_literal",) + w.seq(b"abcdefgh", 8, 30).end(b"z"))
    w = BlockWriter()
    out.append(("end_with_empty_literals",) + w.seq(b"abcdefgh", 3, 5).end(b""))
    return out


def cut_blocks() -> list:
    """(name, block, content, literal ends) of a few blocks to cut at every byte: long
    literal and match lengths, many short sequences, an overlapping match."""
    out = []
    w = BlockWriter()
    w.seq(_filler(15 + 255 * 3, 41), 3, 19 + 255 * 2 + 9).seq(b"", 700, 4)
    out.append(("long_lengths",) + w.end(_end_bytes(41)) + (w.literal_ends,))
    w = BlockWriter()
    w.seq(b"abcdef", 6, 4)
    for k in range(60):
        w.seq(bytes((65 + k % 26,)) * (k % 4), 1 + k % 5, 4 + k % 17)
    out.append(("short_sequences",) + w.end(b"last literals") + (w.literal_ends,))
    w = BlockWriter()
    w.seq(b"xyz", 2, 40)
    out.append(("overlap",) + w.end(_end_bytes(42)) + (w.literal_ends,))
    return out


def valid_blocks() -> list:
    """Every hand-made valid block: (name, block, content)."""
    return literal_length_blocks() + match_length_blocks() + offset_blocks() + edge_blocks()


def _case(name, block, code, at, content, cap=None, gather=False) -> dict:
    """An invalid block: ``code`` (an ErrCode name) at source byte ``at`` (None: at src_len)
    with ``content`` the bytes written before it."""
    return {"name": name, "block": bytes(block), "code": code,
            "at": len(block) if at is None else at, "content": bytes(content), "cap": cap,
            "gather": gather}


def invalid_blocks() -> list:
    """Invalid blocks and jobs, each with its expected code, offset and output."""
    out = []
    head = b"abcdefgh"
    # Offset 0, and offsets past the bytes written (8 literals; then 8 + a match of 10).
    out.append(_case("offset_0", sequence(head, 0, 4), "LZ4_OFFSET", 9, head))
    out.append(_case("offset_past_output", sequence(head, 9, 4), "LZ4_OFFSET", 9, head))
    w = BlockWriter().seq(head, 8, 10)
    blk = w.block + sequence(b"", 19, 4)
    out.append(_case("offset_past_output_second", blk, "LZ4_OFFSET", w.at + 1, w.content))
    blk = w.block + sequence(b"ij", 21, 4)
    out.append(_case("offset_past_output_by_one", blk, "LZ4_OFFSET", w.at + 3,
                     w.content + b"ij"))
    # Offset 0 with a match length whose extra bytes the source cuts: the offset field comes
    # first in the stream.
    blk = bytes((0x8F,)) + head + b"\x00\x00\xff"
    out.append(_case("offset_0_then_cut_length", blk, "LZ4_OFFSET", 9, head))
    # The source ends inside the literal length's extra bytes.
    out.append(_case("cut_lit_length_token", b"\xf0", "INPUT_END", None, b""))
    out.append(_case("cut_lit_length_255", b"\xf0\xff\xff", "INPUT_END", None, b""))
    blk = w.block + b"\xf4\xff"
    out.append(_case("cut_lit_length_second", blk, "INPUT_END", None, w.content))
    # Inside the literals: the bytes that the source holds are written.
    out.append(_case("cut_literals", b"\x50abc", "INPUT_END", None, b"abc"))
    out.append(_case("cut_literals_one_short", b"\x50abcd", "INPUT_END", None, b"abcd"))
    blk = w.block + bytes((0xF0, 40)) + b"0123456789"
    out.append(_case("cut_literals_long_run", blk, "INPUT_END", None,
                     w.content + b"0123456789"))
    out.append(_case("cut_literals_after_token", w.block + b"\x30", "INPUT_END", None,
                     w.content))
    # Inside the offset field, and right after it with a match length still to come.
    out.append(_case("cut_offset_one_byte", bytes((0x84,)) + head + b"\x03", "INPUT_END",
                     None, head))
    out.append(_case("cut_match_length_none", bytes((0x8F,)) + head + b"\x03\x00",
                     "INPUT_END", None, head))
    out.append(_case("cut_match_length_255", bytes((0x8F,)) + head + b"\x03\x00\xff\xff",
                     "INPUT_END", None, head))
    # Ending right after a match: the match is written, then INPUT_END.
    out.append(_case("end_after_match", w.block, "INPUT_END", None, w.content))
    w2 = BlockWriter().seq(head, 1, 300)
    out.append(_case("end_after_long_match", w2.block, "INPUT_END", None, w2.content))
    # Room: a literal run longer than the room left (at its token), a match longer than the
    # room left (at its offset field); a run that fits exactly, then a match one byte too
    # long.
    out.append(_case("room_literals_first", sequence(head), "OUT_OVERFLOW", 0, b"", cap=7))
    blk = w.block + sequence(b"0123456789abcdef")
    out.append(_case("room_literals_second", blk, "OUT_OVERFLOW", w.at, w.content,
                     cap=len(w.content) + 15))
    blk = sequence(head, 8, 20) + sequence(b"tail")
    out.append(_case("room_match", blk, "OUT_OVERFLOW", 9, head, cap=27))
    first = sequence(head, 2, 4)
    blk = first + sequence(b"ab", 3, 30) + sequence(b"end")
    out.append(_case("room_match_second", blk, "OUT_OVERFLOW", len(first) + 1 + 2,
                     head + b"ghgh" + b"ab", cap=8 + 4 + 2 + 29))
    # A cut literal run longer than the room: OUT_OVERFLOW at its token comes first.
    out.append(_case("room_before_cut", b"\x90abc", "OUT_OVERFLOW", 0, b"", cap=8))
    # A long match length (1,000 extra bytes of 255) past a modest room.
    blk = bytes((0x8F,)) + head + b"\x01\x00" + b"\xff" * 1000 + b"\x07" + sequence(b"end")
    out.append(_case("room_long_match_length", blk, "OUT_OVERFLOW", 9, head, cap=4096))
    # Gather jobs: offsets past the lane's 32 KiB history are LZ4_HISTORY; an offset past
    # the output too is LZ4_OFFSET.
    far = _filler(33000, 77)
    at = len(sequence(far))
    blk = sequence(far, 32769, 100) + sequence(_end_bytes(3))
    out.append(_case("gather_offset_32769", blk, "LZ4_HISTORY", at, far, gather=True))
    blk = sequence(far, 33001, 100) + sequence(_end_bytes(3))
    out.append(_case("gather_offset_past_output", blk, "LZ4_OFFSET", at, far, gather=True))
    return out


def corrupt_blocks(count: int, seed: int) -> list:
    """(name, block, dst_cap) of ``count`` blocks of lz4.block (text and records, 300 to
    4,000 bytes, default and high compression) each changed at random by a fixed seed: one to
    three bytes replaced, the block cut short, or a destination smaller than the output, or two
    of these. Their expected results are the model's (no hand-made expectation): the set
    reaches the codes at places and in orders that the hand-made blocks do not."""
    rng = gen_cases._Xorshift(seed)
    out = []
    for n in range(count):
        kind = ("text", "records")[n % 2]
        data = inputs(kind, 300 + rng.below(3700), seed=seed + n)
        block = bytearray(package_block(data, ("default", "hc9")[rng.below(2)]))
        cap = None
        what = []
        for change in {rng.below(3), rng.below(3)}:
            if change == 0:
                for _ in range(1 + rng.below(3)):
                    at = rng.below(len(block))
                    block[at] = rng.below(256)
                what.append("bytes")
            elif change == 1:
                del block[1 + rng.below(len(block) - 1):]
                what.append("cut")
            else:
                cap = rng.below(len(data))
                what.append(f"cap{cap}")
        out.append((f"corrupt_{n}_{'_'.join(what)}", bytes(block), cap))
    return out


def saturating_blocks() -> list:
    """Lengths past ``2**32 - 1`` (OUT_OVERFLOW whatever the room): a literal length and a
    match length of 16,843,010 extra bytes of 255 (about 16 MiB each); the model's tests
    only."""
    count = ((1 << 32) - TOKEN_FIELD_MAX) // EXTRA_STEP + 1
    lit = b"\xf0" + b"\xff" * count + b"\x00" + b"abc"
    match = bytes((0x8F,)) + b"abcdefgh" + b"\x01\x00" + b"\xff" * count + b"\x00" + b"\x50end"
    return [_case("saturate_literal_length", lit, "OUT_OVERFLOW", 0, b"", cap=(1 << 32) - 1),
            _case("saturate_match_length", match, "OUT_OVERFLOW", 9, b"abcdefgh",
                  cap=(1 << 32) - 1)]


def main(argv) -> int:
    if len(argv) != 2:
        print("usage: gen_lz4_cases.py OUTDIR", file=sys.stderr)
        return 2
    outdir = Path(argv[1])
    outdir.mkdir(parents=True, exist_ok=True)
    for name, block, content in valid_blocks():
        (outdir / f"{name}.lz4b").write_bytes(block)
        print(f"{name}: {len(block)} -> {len(content)} bytes")
    for case in invalid_blocks():
        (outdir / f"{case['name']}.lz4b").write_bytes(case["block"])
        print(f"{case['name']}: {len(case['block'])} bytes, {case['code']} at {case['at']}")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
