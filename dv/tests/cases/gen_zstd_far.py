"""Zstandard frames with one far match (an offset past the inflate lane's 32 KiB of history),
for gather jobs ("Zstandard Compression Format", version 0.4.3; doc/descriptors.rst, section
"Zstandard frames": in a gather job such a match ends the job with ``ZSTD_HISTORY``).

Each frame is written field by field with gen_zstd_cases.FrameBuilder: window 128 KiB, no
content size, no content checksum. Its compressed block has raw literals and one sequence in
RLE mode for all three symbol types (state updates read no bits), so the sequence's fields are
the extra bits of its codes. The frame's layout (the sequence bitstream's byte offset) is
taken from the builder, not from the reference model; the zstandard package decodes each
frame to the content given here (checked by ``check``).

Run ``python gen_zstd_far.py OUTDIR`` to write the frames as files for inspection.
"""

import sys
from pathlib import Path

import gen_cases
import gen_zstd_cases as zc

WINDOW_128K = zc.window_descriptor(7)  # Window_Log 10 + 7
# Sequences section header of one sequence in RLE mode: the count, the modes byte and the
# three RLE symbol bytes; the bitstream follows.
SEQ_HEADER_BYTES = 5


def ll_code(value: int):
    """(code, extra bits, extra value) of a literals length of 16 to 131071 (section
    "Literals_Length_Code": codes 16 to 35, baselines doubling from 64 on)."""
    table = [(16, 1, 16), (17, 1, 18), (18, 1, 20), (19, 1, 22), (20, 2, 24), (21, 2, 28),
             (22, 3, 32), (23, 3, 40), (24, 4, 48), (25, 6, 64)]
    table += [(26 + k, 7 + k, 128 << k) for k in range(10)]
    return _pick(table, value)


def ml_code(value: int):
    """(code, extra bits, extra value) of a match length of 35 to 131074 (section
    "Match_Length_Code": codes 32 to 52)."""
    table = [(32, 1, 35), (33, 1, 37), (34, 1, 39), (35, 1, 41), (36, 2, 43), (37, 2, 47),
             (38, 3, 51), (39, 3, 59), (40, 4, 67), (41, 4, 83), (42, 5, 99), (43, 7, 131)]
    table += [(44 + k, 8 + k, 3 + (256 << k)) for k in range(9)]
    return _pick(table, value)


def _pick(table, value: int):
    for code, bits, base in table:
        if base <= value < base + (1 << bits):
            return code, bits, value - base
    raise ValueError(f"no code for {value}")


def of_code(offset: int):
    """(code, extra value) of a new offset (Offset_Value = offset + 3, section "Offset_Code":
    the code is the value's highest set bit, the extra bits the rest)."""
    value = offset + 3
    code = value.bit_length() - 1
    return code, value - (1 << code)


def sequence_body(literals: bytes, lit_len: int, match_len: int, offset: int) -> bytes:
    """A compressed block's body: ``literals`` raw, one sequence (``lit_len`` literals, then
    ``match_len`` bytes at ``offset``), the rest of the literals after it."""
    llc, llb, lle = ll_code(lit_len) if lit_len >= 16 else (lit_len, 0, 0)
    mlc, mlb, mle = ml_code(match_len)
    ofc, ofe = of_code(offset)
    fields = zc.sequence_fields(ofc, ofe, mlb, mle, llb, lle)
    return zc.sequence_block(literals, 1, llc, ofc, mlc, [fields])


def far_frame(kind: str = "literals", seed: int = 30, literals: int = 33000, match: int = 2000,
              offset: int = 33000, tail: int = 12000) -> dict:
    """One frame of a far match; ``kind``:

    * "literals": a compressed block of ``literals`` random raw literals and one sequence of
      those literals and a ``match``-byte match at ``offset`` (so the match reads from the
      frame's first byte), then a raw block of ``tail`` random bytes (the last);
    * "earlier": a raw block of the ``literals`` random bytes, a compressed block of no
      literals and one sequence of no literals and the same match, then the raw block.

    Returns ``frame``, ``content`` (the frame's content), ``block_at`` (the compressed block's
    header), ``bitstream_at`` (the first byte of its sequence bitstream) and ``before`` (the
    content bytes of the frame before that block's sequence: the bytes the job writes before
    the sequence in a build that ends it there)."""
    rng = gen_cases._Xorshift(seed)
    lits = rng.raw(literals)
    rest = rng.raw(tail)
    fb = zc.FrameBuilder(window_desc=WINDOW_128K)
    if kind == "literals":
        body = sequence_body(lits, literals, match, offset)
        start = literals - offset
        fb.compressed(body, lits + _copy(lits, start, match))
        lit_bytes = literals
        before = 0
    elif kind == "earlier":
        fb.raw(lits)
        body = sequence_body(b"", 0, match, offset)
        fb.compressed(body, _copy(lits, literals - offset, match))
        lit_bytes = 0
        before = literals
    else:
        raise ValueError(kind)
    block_at = fb.layout["blocks"][-1]
    fb.raw(rest, last=True)
    frame = fb.end()
    bitstream_at = (block_at + 3 + len(zc.raw_literals_header(lit_bytes)) + lit_bytes
                    + SEQ_HEADER_BYTES)
    return {"frame": frame, "content": bytes(fb.content), "block_at": block_at,
            "bitstream_at": bitstream_at, "before": before}


def _copy(history: bytes, start: int, length: int) -> bytes:
    """``length`` bytes copied from ``history[start:]`` (no overlap here: offset > length)."""
    if start < 0 or start + length > len(history):
        raise ValueError("the match must lie in the bytes before it")
    return history[start:start + length]


def check(case: dict) -> None:
    """The zstandard package decodes the frame to the content given."""
    got = zc.package_decompress(case["frame"])
    if got != case["content"]:
        raise AssertionError(f"the package decodes {len(got)} bytes, not the "
                             f"{len(case['content'])} bytes of the frame's content")


def main(argv) -> int:
    out = Path(argv[1] if len(argv) > 1 else "zstd_far")
    out.mkdir(parents=True, exist_ok=True)
    for kind in ("literals", "earlier"):
        case = far_frame(kind)
        check(case)
        (out / f"far_{kind}.zst").write_bytes(case["frame"])
        print(f"far_{kind}.zst: {len(case['frame'])} bytes, content {len(case['content'])}, "
              f"bitstream at byte {case['bitstream_at']}")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
