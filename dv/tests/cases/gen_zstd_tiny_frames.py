"""Sources of hundreds of tiny Zstandard frames back to back, some with skippable frames
between them ("Zstandard Compression Format", version 0.4.3), for decompress jobs in which
nearly every destination write burst holds one or more frame ends.

Each frame holds 1 to 40 bytes of content and is one of the kinds of
``gen_zstd_small_frames`` (package, raw, RLE, hand-written compressed block, mixed), with and
without the content checksum; a kind that needs more content than the frame holds gives way
to raw or RLE blocks (a hand-written compressed block needs 4 bytes, the mixed frame 11). A
length of 0 gives an empty frame: one raw block of no bytes (its checksum, when it has one,
that of no bytes).
Before a frame, at the rate the caller gives, a skippable frame of 0 to 24 payload bytes
(magic ``0x184D2A50`` to ``0x184D2A5F``). Every frame is decoded by the zstandard package,
which must give the content the frame was written from; the whole source, decoded by the
package (skippable frames passed over), must give the content.

``run(sizes, seed, skip_rate)`` returns the dict of ``gen_zstd_small_frames.run`` (``stream``,
``content``, ``frames``, ``kinds``) and ``skippable``, the number of skippable frames.
``draw(total, rng)`` gives content lengths of 1 to 40 bytes that add up to ``total``. Run
``python gen_zstd_tiny_frames.py OUTDIR`` to write a sample run as a file.
"""

import random
import sys
from pathlib import Path

import gen_zstd_cases as zc
import gen_zstd_small_frames as small

MIN_CONTENT = 1
MAX_CONTENT = 40
MAX_SKIP_PAYLOAD = 24
# Content bytes a kind needs: a compressed block of one sequence (a literal and a match of 3)
# and the mixed frame's raw head, RLE run and compressed block.
MIN_SEQ = 4
MIN_MIXED = 11


def draw(total: int, rng, lo: int = MIN_CONTENT, hi: int = MAX_CONTENT) -> list:
    """Content lengths in ``lo .. hi``, drawn at random, that add up to ``total``."""
    sizes = []
    left = total
    while left > hi:
        size = rng.randint(lo, hi)
        if left - size < lo:
            size = left - lo
        sizes.append(size)
        left -= size
    if left:
        sizes.append(left)
    return sizes


def _raw(rng, size: int, checksum: bool):
    """One to three raw blocks (two or more only when the frame has the bytes for them)."""
    single = rng.random() < 0.5
    fb = zc.FrameBuilder(content_size=size if single else None, single=single,
                         checksum=checksum)
    data = small._letters(rng, size)
    cuts = sorted(rng.sample(range(1, size), min(rng.randint(0, 2), size - 1)))
    for a, b in zip([0] + cuts, cuts + [size]):
        fb.raw(data[a:b], last=b == size)
    return fb.end(), bytes(fb.content)


def _rle(rng, size: int, checksum: bool):
    """An RLE block, then a raw block of the rest (an RLE block alone for one byte)."""
    fb = zc.FrameBuilder(checksum=checksum)
    if size == 1:
        fb.rle(rng.randrange(256), 1, last=True)
        return fb.end(), bytes(fb.content)
    run = rng.randint(max(1, size // 3), size - 1)
    fb.rle(rng.randrange(256), run)
    fb.raw(small._letters(rng, size - run), last=True)
    return fb.end(), bytes(fb.content)


def _empty(rng, size: int, checksum: bool):
    """One raw block of no bytes, half of them single-segment frames with the content size 0."""
    single = rng.random() < 0.5
    fb = zc.FrameBuilder(content_size=0 if single else None, single=single, checksum=checksum)
    fb.raw(b"", last=True)
    return fb.end(), b""


def _writer(kind: str, size: int):
    if size == 0:
        return "empty", _empty
    if kind == "seq" and size < MIN_SEQ or kind == "mixed" and size < MIN_MIXED:
        kind = "rle" if size % 2 else "raw"
    return kind, {"package": small._package, "raw": _raw, "rle": _rle, "seq": small._seq,
                  "mixed": small._mixed}[kind]


def run(sizes, seed: int, skip_rate: float = 0.1) -> dict:
    """The frames of content lengths ``sizes``, back to back (see the module text)."""
    rng = random.Random(seed)
    stream = bytearray()
    content = bytearray()
    kinds = []
    skips = 0
    for size, (kind, checksum) in zip(sizes, small._kind_plan(len(sizes), rng)):
        if not 0 <= size <= MAX_CONTENT:
            raise ValueError(f"a frame of {size} content bytes")
        if rng.random() < skip_rate:
            payload = bytes(rng.randrange(256) for _ in range(rng.randint(0, MAX_SKIP_PAYLOAD)))
            stream += zc.skippable(payload, rng.randrange(16))
            skips += 1
        kind, writer = _writer(kind, size)
        frame, data = writer(rng, size, checksum)
        if len(data) != size or small.package_content(frame) != data:
            raise AssertionError(f"{kind} frame of {size} bytes: the package's content is not "
                                 f"the content it was written from")
        if bool(frame[4] & 4) != checksum:
            raise AssertionError(f"{kind} frame: Content_Checksum_flag is not {checksum}")
        names = tuple(small.BLOCK_NAMES[t] for t in small.block_types(frame))
        kinds.append((kind, checksum, names))
        stream += frame
        content += data
    if zc.package_decompress(bytes(stream)) != content:
        raise AssertionError("the package's content of the whole source is not the frames'")
    return {"stream": bytes(stream), "content": bytes(content), "frames": tuple(sizes),
            "kinds": tuple(kinds), "skippable": skips}


def main(argv) -> int:
    out = Path(argv[1] if len(argv) > 1 else "zstd_tiny_frames")
    out.mkdir(parents=True, exist_ok=True)
    rng = random.Random(1)
    item = run(draw(4000, rng), 1)
    (out / "tiny_frames.zst").write_bytes(item["stream"])
    print(f"{len(item['frames'])} frames, {item['skippable']} skippable frames, "
          f"{len(item['content'])} content bytes, {len(item['stream'])} source bytes; "
          f"missing: {small.check_kinds(item)}")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
