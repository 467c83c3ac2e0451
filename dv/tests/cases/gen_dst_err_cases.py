"""Decompress sources for jobs whose destination writes take an error response: streams that
are clean, or fail later in the source than the output bytes that the failed write carries
(doc/descriptors.rst: the first error in stream order is reported).

Each case is a dict: ``name``, ``fmt`` (zlib, gzip, zstd), ``stream``, ``content`` (the
original bytes), ``safe`` (the output bytes that a decoder writes before anything the
corruption changes: the first ``safe`` output bytes are ``content``'s) and ``frames`` (the
content length of each Zstandard frame, for the record's checksum). Variants:

* "clean": the stream of Python's zlib (level 6) or of the zstandard package (level 3,
  content checksum);
* "check": the check value wrong (zlib Adler-32, gzip CRC-32, Zstandard content checksum);
* "flip": one bit flipped in the source's last eighth (Deflate: in the compressed data before
  the trailer; Zstandard: in the last block, a raw block of the content's last 1,000 bytes
  after a compressed block of the rest, so the content checksum fails);
* "magic" (Zstandard): a second frame whose magic number is wrong;
* "frames" (Zstandard): the content in frames of 200 bytes (each of the package, content
  checksum), so that frames end before the failed write and the record names the last of them.

Run ``python gen_dst_err_cases.py OUTDIR`` to write the streams as files for inspection.
"""

import sys
import zlib
from pathlib import Path

import gen_inf_cases
import gen_zstd_cases as zc

VARIANTS = {"zlib": ("clean", "check", "flip"), "gzip": ("clean", "check", "flip"),
            "zstd": ("clean", "check", "flip", "magic", "frames")}
WBITS = {"zlib": 15, "gzip": 31}
# Bytes of the trailer after the Deflate data: Adler-32 (zlib), CRC-32 and ISIZE (gzip).
TRAILER = {"zlib": 4, "gzip": 8}
# The check value's offset from the stream's end.
CHECK_FROM_END = {"zlib": 4, "gzip": 8, "zstd": 4}
ZSTD_TAIL = 1000
# Content bytes of each frame of the "frames" variant.
SMALL_FRAME = 200


def text(size: int, start: int = 0) -> bytes:
    data = gen_inf_cases.case("text100000.txt")
    return data[start:start + size]


def _flip(stream: bytes, pos: int, bit: int = 0) -> bytes:
    out = bytearray(stream)
    out[pos] ^= 1 << bit
    return bytes(out)


def _common(a: bytes, b: bytes) -> int:
    n = min(len(a), len(b))
    return next((i for i in range(n) if a[i] != b[i]), n)


def _zlib_output(stream: bytes, fmt: str) -> bytes:
    """What Python's zlib writes of ``stream`` before it stops (its error, or the end)."""
    dec = zlib.decompressobj(WBITS[fmt])
    out = bytearray()
    for pos in range(0, len(stream), 64):
        try:
            out += dec.decompress(stream[pos:pos + 64])
        except zlib.error:
            break
    return bytes(out)


def deflate_case(fmt: str, variant: str, content: bytes, level: int = 6) -> dict:
    stream = gen_inf_cases.zlib_stream(content, level, "default", fmt)
    if variant == "check":
        stream = _flip(stream, len(stream) - CHECK_FROM_END[fmt], 3)
    elif variant == "flip":
        data_end = len(stream) - TRAILER[fmt]
        stream = _flip(stream, data_end - max(1, (data_end // 8) // 2), 5)
    elif variant != "clean":
        raise ValueError(variant)
    safe = _common(_zlib_output(stream, fmt), content)
    return {"name": f"{fmt}_{variant}", "fmt": fmt, "stream": stream, "content": content,
            "safe": safe, "frames": ()}


def _package_blocks(frame: bytes) -> bytes:
    """The blocks of a package frame written without content size or checksum (its header is
    the magic, the descriptor byte and the window byte)."""
    if frame[4] & 0xE7 or zc.ZSTD_MAGIC != int.from_bytes(frame[:4], "little"):
        raise AssertionError(f"unexpected frame header descriptor 0x{frame[4]:02x}")
    return frame[6:]


def zstd_case(variant: str, content: bytes) -> dict:
    if variant == "frames":
        pieces = [content[k:k + SMALL_FRAME] for k in range(0, len(content), SMALL_FRAME)]
        stream = b"".join(zc.package_frame(piece, 3, checksum=True) for piece in pieces)
        return {"name": "zstd_frames", "fmt": "zstd", "stream": stream, "content": content,
                "safe": len(content), "frames": tuple(len(piece) for piece in pieces)}
    if variant == "flip":
        head = content[:-ZSTD_TAIL]
        blocks = bytearray(_package_blocks(zc.package_frame(head, 3, checksum=False,
                                                            content_size=False)))
        if blocks[0] & 1 == 0 or len(blocks) != 3 + (int.from_bytes(blocks[:3], "little") >> 3):
            raise AssertionError("the package wrote more than one block")
        blocks[0] &= 0xFE  # not the last block any more
        fb = zc.FrameBuilder(window_desc=zc.window_descriptor(7), checksum=True)
        fb.out += blocks
        fb.content += head
        fb.raw(content[-ZSTD_TAIL:], last=True)
        frame = fb.end()
        stream = _flip(frame, fb.layout["checksum"] - ZSTD_TAIL // 4, 2)
        safe = len(content) - ZSTD_TAIL // 4
    else:
        stream = zc.package_frame(content, 3, checksum=True)
        safe = len(content)
        if variant == "check":
            stream = _flip(stream, len(stream) - CHECK_FROM_END["zstd"], 6)
        elif variant == "magic":
            stream = stream + bytes((0x28, 0xB5, 0x2F, 0xFE)) + bytes(12)
        elif variant != "clean":
            raise ValueError(variant)
    return {"name": f"zstd_{variant}", "fmt": "zstd", "stream": stream, "content": content,
            "safe": safe, "frames": (len(content),)}


def case(fmt: str, variant: str, content: bytes) -> dict:
    if fmt == "zstd":
        return zstd_case(variant, content)
    return deflate_case(fmt, variant, content)


def main(argv) -> int:
    out = Path(argv[1] if len(argv) > 1 else "dst_err_cases")
    out.mkdir(parents=True, exist_ok=True)
    for fmt, variants in VARIANTS.items():
        for variant in variants:
            item = case(fmt, variant, text(5000))
            (out / f"{item['name']}.bin").write_bytes(item["stream"])
            print(f"{item['name']}: {len(item['stream'])} bytes, first {item['safe']} output "
                  f"bytes unchanged")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
