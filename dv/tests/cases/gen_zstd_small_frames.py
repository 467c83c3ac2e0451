"""Sources of many small Zstandard frames back to back ("Zstandard Compression Format", version
0.4.3), for decompress jobs whose destination writes take an error response while frames keep
ending faster than the write responses return.

Each frame holds 20 to 200 bytes of content and is one of five kinds, each with and without
the content checksum:

* "package": the zstandard package at level 3, the content a short piece of text repeated (so
  that the package writes a compressed block);
* "raw": one to three raw blocks of random letters (``FrameBuilder``), half of them
  single-segment frames with the content size;
* "rle": an RLE block and a raw block;
* "seq": one compressed block written by hand: raw literals and an all-RLE sequences section,
  each sequence a literal run of ``n`` bytes and a match of ``m`` bytes at offset ``n``, then
  the last literals;
* "mixed": a raw block, an RLE block and a hand-written compressed block.

Every frame is decoded by the zstandard package, which must give the content the frame was
written from, and the block types of every frame are read back from its block headers; a run
must hold raw, RLE and compressed blocks, each in frames with and without the checksum.

``run(sizes, seed)`` returns a dict: ``stream``, ``content``, ``frames`` (content length of each
frame), ``kinds`` (kind, checksum flag and block types of each frame). ``sizes_with(...)``
makes the content lengths from fixed frame ends. Run ``python gen_zstd_small_frames.py OUTDIR``
to write a sample run as a file.
"""

import random
import sys
from pathlib import Path

import zstandard

import gen_zstd_cases as zc

MIN_CONTENT = 20
MAX_CONTENT = 200
KINDS = ("package", "raw", "rle", "seq", "mixed")
BLOCK_NAMES = {zc.BLOCK_RAW: "raw", zc.BLOCK_RLE: "rle", zc.BLOCK_COMPRESSED: "compressed"}
# Literal-length and match-length codes below 16 and 32 stand for their value (literals) and
# their value plus 3 (matches), with no extra bits.
MAX_DIRECT_LL = 15
MAX_DIRECT_ML = 34
MAX_RLE_SEQUENCES = 127


def split(total: int, count: int, rng, lo: int = MIN_CONTENT, hi: int = MAX_CONTENT) -> list:
    """``count`` lengths in ``lo .. hi`` that add up to ``total``, at random."""
    if not count * lo <= total <= count * hi:
        raise ValueError(f"{total} bytes do not split into {count} frames of {lo} to {hi}")
    sizes = [lo] * count
    left = total - count * lo
    while left:
        room = [i for i in range(count) if sizes[i] < hi]
        i = rng.choice(room)
        step = min(left, hi - sizes[i], rng.randint(1, 40))
        sizes[i] += step
        left -= step
    return sizes


def sizes_with(count: int, total: int, ends: dict, rng) -> list:
    """Content lengths of ``count`` frames adding up to ``total``, where frame ``j`` of each
    ``ends`` item ``j: e`` ends at content byte ``e`` (the sum of frames 0 to j is e)."""
    sizes = []
    start_frame = 0
    start_byte = 0
    for j, end in sorted(ends.items()) + [(count - 1, total)]:
        if j < start_frame:
            continue
        sizes += split(end - start_byte, j + 1 - start_frame, rng)
        start_frame = j + 1
        start_byte = end
    return sizes


def _letters(rng, count: int) -> bytes:
    return bytes(rng.choice(b"abcdefghijklmnopqrstuvwxyz .,") for _ in range(count))


def _seq_body(rng, size: int):
    """A compressed block body of ``size`` content bytes: (body, content)."""
    n = rng.randint(1, min(8, size - 3))
    m = rng.randint(3, min(MAX_DIRECT_ML, size - n))
    count = min(size // (n + m), MAX_RLE_SEQUENCES)
    last = size - count * (n + m)
    literals = _letters(rng, count * n + last)
    offset_value = n + 3  # an offset of n (values 1 to 3 are repeat offsets)
    of_code = offset_value.bit_length() - 1
    fields = [zc.sequence_fields(of_code, offset_value - (1 << of_code))] * count
    body = zc.sequence_block(literals, count, n, of_code, m - 3, fields)
    out = bytearray()
    for k in range(count):
        out += literals[k * n:(k + 1) * n]
        for _ in range(m):
            out.append(out[-n])
    out += literals[count * n:]
    return body, bytes(out)


def _package(rng, size: int, checksum: bool):
    piece = zc.text(100000)
    start = rng.randrange(len(piece) - 32)
    piece = piece[start:start + rng.randint(6, 16)]
    content = (piece * (size // len(piece) + 1))[:size]
    return zc.package_frame(content, 3, checksum=checksum, content_size=rng.random() < 0.5), \
        content


def _raw(rng, size: int, checksum: bool):
    single = rng.random() < 0.5
    fb = zc.FrameBuilder(content_size=size if single else None, single=single,
                         checksum=checksum)
    data = _letters(rng, size)
    cuts = sorted(rng.sample(range(1, size), rng.randint(0, 2)))
    for a, b in zip([0] + cuts, cuts + [size]):
        fb.raw(data[a:b], last=b == size)
    return fb.end(), bytes(fb.content)


def _rle(rng, size: int, checksum: bool):
    fb = zc.FrameBuilder(checksum=checksum)
    run = rng.randint(size // 3, size - 1)
    fb.rle(rng.randrange(256), run)
    fb.raw(_letters(rng, size - run), last=True)
    return fb.end(), bytes(fb.content)


def _seq(rng, size: int, checksum: bool):
    fb = zc.FrameBuilder(checksum=checksum)
    body, content = _seq_body(rng, size)
    fb.compressed(body, content, last=True)
    return fb.end(), bytes(fb.content)


def _mixed(rng, size: int, checksum: bool):
    fb = zc.FrameBuilder(checksum=checksum)
    head = rng.randint(1, 4)
    run = rng.randint(1, size - head - 6)
    fb.raw(_letters(rng, head))
    fb.rle(rng.randrange(256), run)
    body, content = _seq_body(rng, size - head - run)
    fb.compressed(body, content, last=True)
    return fb.end(), bytes(fb.content)


WRITERS = {"package": _package, "raw": _raw, "rle": _rle, "seq": _seq, "mixed": _mixed}


def block_types(frame: bytes) -> tuple:
    """The Block_Type of each block of one frame, read from its frame and block headers."""
    fhd = frame[4]
    single = (fhd >> 5) & 1
    fcs_bytes = (0, 2, 4, 8)[fhd >> 6] or (1 if single else 0)
    pos = 5 + (0 if single else 1) + (0, 1, 2, 4)[fhd & 3] + fcs_bytes
    types = []
    while True:
        header = int.from_bytes(frame[pos:pos + 3], "little")
        btype = (header >> 1) & 3
        size = header >> 3
        types.append(btype)
        pos += 3 + (1 if btype == zc.BLOCK_RLE else size)
        if header & 1:
            break
    if pos + 4 * ((fhd >> 2) & 1) != len(frame):
        raise AssertionError("the frame's blocks do not end where its checksum starts")
    return tuple(types)


def package_content(frame: bytes) -> bytes:
    """The content of one frame by the zstandard package; the frame must end exactly."""
    dobj = zstandard.ZstdDecompressor().decompressobj()
    content = dobj.decompress(frame)
    if not dobj.eof or dobj.unused_data:
        raise AssertionError("the zstandard package does not end the frame at its last byte")
    return content


def _kind_plan(count: int, rng) -> list:
    """(kind, checksum) of each frame: every pair once among the first, then at random."""
    pairs = [(k, ck) for k in KINDS for ck in (True, False)]
    rng.shuffle(pairs)
    plan = pairs[:count] + [(rng.choice(KINDS), rng.random() < 0.5)
                            for _ in range(count - len(pairs))]
    rng.shuffle(plan)
    return plan


def run(sizes, seed: int) -> dict:
    """The frames of content lengths ``sizes``, back to back (see the module text)."""
    rng = random.Random(seed)
    stream = bytearray()
    content = bytearray()
    kinds = []
    for size, (kind, checksum) in zip(sizes, _kind_plan(len(sizes), rng)):
        if not MIN_CONTENT <= size <= MAX_CONTENT:
            raise ValueError(f"a frame of {size} content bytes")
        frame, data = WRITERS[kind](rng, size, checksum)
        if len(data) != size or package_content(frame) != data:
            raise AssertionError(f"{kind} frame of {size} bytes: the package's content is not "
                                 f"the content it was written from")
        if bool(frame[4] & 4) != checksum:
            raise AssertionError(f"{kind} frame: Content_Checksum_flag is not {checksum}")
        names = tuple(BLOCK_NAMES[t] for t in block_types(frame))
        kinds.append((kind, checksum, names))
        stream += frame
        content += data
    return {"stream": bytes(stream), "content": bytes(content), "frames": tuple(sizes),
            "kinds": tuple(kinds)}


def check_kinds(item: dict) -> list:
    """(block type, checksum flag) pairs missing from a run (raw, RLE, compressed, each with
    and without the checksum)."""
    seen = {(name, ck) for _, ck, names in item["kinds"] for name in names}
    return [(name, ck) for name in BLOCK_NAMES.values() for ck in (True, False)
            if (name, ck) not in seen]


def main(argv) -> int:
    out = Path(argv[1] if len(argv) > 1 else "zstd_small_frames")
    out.mkdir(parents=True, exist_ok=True)
    rng = random.Random(1)
    item = run([rng.randint(MIN_CONTENT, MAX_CONTENT) for _ in range(20)], 1)
    (out / "small_frames.zst").write_bytes(item["stream"])
    for n, (kind, ck, names) in enumerate(item["kinds"]):
        print(f"frame {n}: {item['frames'][n]} bytes, {kind}, checksum {int(ck)}, "
              f"blocks {' '.join(names)}")
    print(f"missing: {check_kinds(item)}")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
