"""Zstandard sources at the frame layer's block-size and content-size corners ("Zstandard
Compression Format", version 0.4.3, sections "Frame_Header", "Blocks" and "Content_Checksum"),
for format-3 decompress jobs: empty raw and RLE blocks (``Block_Size`` 0) first, last, between
other blocks and alone; RLE blocks of 1 byte and of the block maximum (128 KiB, or
``min(Window_Size, 131072)``), raw blocks of 1 byte and of the window; runs of tiny blocks;
every ``Frame_Content_Size`` field size (1, 2, 4, 8 bytes, with and without
``Single_Segment_Flag``) equal to the content and off by one either way with the last block
raw, RLE, compressed or empty; the content checksum right and wrong after an empty last block;
several frames and skippable frames in one job.

Each job's expected answer is worked out here from the frames as they are written and the
rules of doc/descriptors.rst, section "Zstandard frames" (not by the reference model):

* the output is the content of every frame before the first error, and of the failing frame
  the bytes its blocks regenerated before the error: all of them for ``ZSTD_CONTENT_SIZE``
  (judged after the last block, at the last block's header) and ``ZSTD_CHECKSUM`` (at the
  checksum field), those of the blocks before the bad one for ``ZSTD_BLOCK_SIZE`` (at the bad
  block's header, nothing of it written);
* ``checksum`` is the low 32 bits of XXH64 (seed 0) of the last frame whose blocks were all
  regenerated (the failing frame itself for a content size or checksum error), of no bytes
  when there is none;
* ``consumed`` is ``src_len`` without an error, ``err_bit_offset / 8`` with one.

Checks of the cases themselves (``check_job``): the zstandard package decodes every valid frame
to the content it was written from and rejects every failing one; a valid job's whole source
decodes to the expected output; and the reference model (ampmodel.zstd) gives the same answer
as the rule, field by field.

``groups()`` returns the job lists by group name; run ``python gen_zstd_block_edges.py OUTDIR``
to write every job's source as a file and print its expected answer.
"""

import random
import sys
from pathlib import Path

import xxhash
import zstandard

import gen_zstd_cases as zc

MAX_BLOCK = zc.MAX_BLOCK
# Window_Descriptor exponents: Window_Size = 2**(10 + exponent) (plus mantissa eighths).
WINDOW_1K = zc.window_descriptor(0)
WINDOW_1K_PLUS_1_8 = zc.window_descriptor(0, 1)      # 1,152 bytes
WINDOW_2K_PLUS_3_8 = zc.window_descriptor(1, 3)      # 2,816 bytes
WINDOW_64K = zc.window_descriptor(6)
WINDOW_128K = zc.window_descriptor(7)
WINDOW_256K = zc.window_descriptor(8)
FCS_2_BYTE_BIAS = 256
FCS_OVER_32_BITS = (1 << 32) + 5
DST_PADS = (64, 0, 1, 7)


def xxh32_low(data: bytes) -> int:
    return xxhash.xxh64_intdigest(bytes(data)) & 0xFFFFFFFF


NO_FRAME_CHECKSUM = xxh32_low(b"")


def letters(rng, count: int) -> bytes:
    return bytes(rng.choice(b"abcdefghijklmnopqrstuvwxyz0123456789") for _ in range(count))


def literal_only_block(lits: bytes) -> bytes:
    """A compressed block body of raw literals and a sequences section of 0 sequences."""
    return zc.raw_literals_header(len(lits)) + lits + b"\x00"


# A compressed block with one sequence: literal "a", a match of 3 at offset 1, then the last
# literals "bcd" (raw literals, all-RLE sequences section).
SEQ_BODY = zc.sequence_block(b"abcd", 1, zc.LL_CODE_1, 2, zc.ML_CODE_3, [zc.OFFSET_1])
SEQ_CONTENT = b"aaaabcd"


class Frame:
    """One Zstandard frame as written (FrameBuilder) and its expected effect on a job:
    ``error`` (ErrCode name, byte offset in the frame) or None, ``written`` (content bytes
    regenerated before the error), ``complete`` (all its blocks regenerated)."""

    def __init__(self, fb, checksum_value=None, error=None, written=None, complete=True):
        self.data = fb.end(checksum_value)
        self.content = bytes(fb.content)
        self.layout = fb.layout
        self.error = error
        self.written = self.content if written is None else written
        self.complete = complete
        # The zstandard package may accept the frame (see size_mismatch).
        self.package_lenient = False


class Skippable:
    def __init__(self, payload: bytes, nibble: int):
        self.data = zc.skippable(payload, nibble)


class PackageFrame(Frame):
    """A frame from the zstandard package (level 3, checksum and content size): compressed
    blocks."""

    def __init__(self, content: bytes):
        self.data = zc.package_frame(content, 3)
        self.content = bytes(content)
        self.layout = None
        self.error = None
        self.written = self.content
        self.complete = True
        self.package_lenient = False
        if zc.walk_to_compressed(self.data)[0] is None:
            raise AssertionError("the package wrote no compressed block")


def valid(fb) -> Frame:
    return Frame(fb)


def size_mismatch(fb) -> Frame:
    """A frame whose content differs from its Frame_Content_Size: ZSTD_CONTENT_SIZE at the
    last block header, after every block is regenerated. The zstandard package (libzstd)
    does not compare every content size (it was seen to accept a 4-byte size of
    ``0xFFFFFFFF`` against 7 bytes of content): such a frame must be rejected by it or
    decoded to its content (``package_lenient``), so that its blocks are known well formed."""
    frame = Frame(fb, error=("ZSTD_CONTENT_SIZE", fb.layout["blocks"][-1]))
    frame.package_lenient = True
    return frame


def bad_checksum(fb) -> Frame:
    """A frame whose Content_Checksum is the right value with bit 0 flipped."""
    right = xxh32_low(bytes(fb.content))
    frame = Frame(fb, checksum_value=right ^ 1)
    frame.error = ("ZSTD_CHECKSUM", frame.layout["checksum"])
    return frame


def over_block_max(fb, before: int) -> Frame:
    """A frame whose last block is over the block maximum: ZSTD_BLOCK_SIZE at its header,
    ``before`` content bytes (the blocks before it) written, the frame not complete."""
    return Frame(fb, error=("ZSTD_BLOCK_SIZE", fb.layout["blocks"][-1]),
                 written=bytes(fb.content[:before]), complete=False)


def tiny_plan(rng, count: int) -> list:
    """``count`` raw and RLE blocks of 0 to 3 bytes, at random: ("raw", bytes) or ("rle",
    byte, size)."""
    plan = []
    for _ in range(count):
        size = rng.choice((0, 0, 1, 1, 2, 3))
        if rng.random() < 0.5:
            plan.append(("raw", letters(rng, size)))
        else:
            plan.append(("rle", rng.randrange(256), size))
    return plan


def plan_size(plan) -> int:
    return sum(len(b[1]) if b[0] == "raw" else b[2] for b in plan)


def add_blocks(fb, plan, last=True):
    """The blocks of ``plan`` into ``fb``, the last one with Last_Block when ``last``."""
    for n, block in enumerate(plan):
        end = last and n == len(plan) - 1
        if block[0] == "raw":
            fb.raw(block[1], last=end)
        else:
            fb.rle(block[1], block[2], last=end)
    return fb


def tiny_frames(rng, count: int) -> list:
    """``count`` small valid frames of 1 to 4 tiny blocks, with and without checksum and
    content size (single-segment ones with it), a skippable frame after one in four."""
    parts = []
    for _ in range(count):
        plan = tiny_plan(rng, rng.randint(1, 4))
        single = rng.random() < 0.3
        fcs = 1 if single else rng.choice((0, 0, 2, 4, 8))
        size = plan_size(plan)
        if fcs == 2:
            # A 2-byte field holds 256 to 65,791: pad the frame to 256 with one RLE block.
            plan.insert(0, ("rle", rng.randrange(256), FCS_2_BYTE_BIAS))
            size += FCS_2_BYTE_BIAS
        fb = zc.FrameBuilder(checksum=rng.random() < 0.5, single=single,
                             content_size=size if fcs else None, fcs_bytes=fcs or None)
        parts.append(valid(add_blocks(fb, plan)))
        if rng.random() < 0.25:
            parts.append(Skippable(letters(rng, rng.randint(0, 9)), rng.randrange(16)))
    return parts


def job(name: str, parts: list) -> dict:
    """A job of ``parts`` (Frame and Skippable) back to back, with its expected answer by the
    rules of the module text (``dst_cap`` is set by ``groups``)."""
    stream = bytearray()
    output = bytearray()
    checksum = NO_FRAME_CHECKSUM
    err_code = None
    err_at = 0
    for part in parts:
        at = len(stream)
        stream += part.data
        if err_code is not None or isinstance(part, Skippable):
            continue
        output += part.written
        if part.complete:
            checksum = xxh32_low(part.content)
        if part.error:
            err_code, offset = part.error
            err_at = at + offset
    produced = len(output)
    return {
        "name": name,
        "stream": bytes(stream),
        "parts": parts,
        "dst_cap": None,
        "expect": {
            "status": 0 if err_code is None else 1,
            "err_code": err_code or "NONE",
            "err_bit_offset": 8 * err_at,
            "consumed": len(stream) if err_code is None else err_at,
            "produced": produced,
            "checksum": checksum,
        },
        "output": bytes(output),
    }


def fb_of(plan=(), **kwargs):
    return add_blocks(zc.FrameBuilder(**kwargs), list(plan))


def followers(seed: int):
    """A small valid job of tiny frames, to follow an error job on its queue."""
    rng = random.Random(seed)
    return tiny_frames(rng, rng.randint(2, 5))


# Groups ---------------------------------------------------------------------------------------

def empty_blocks(rng) -> list:
    """Empty raw and RLE blocks first, last, between other blocks, back to back, and frames
    of empty blocks only; each frame's checksum (when it has one) right."""
    txt = zc.text(2000)
    jobs = [
        job("empty_raw_first_and_last", [valid(fb_of(
            [("raw", b""), ("raw", txt[:50]), ("rle", 0x41, 30), ("raw", b"")],
            checksum=True))]),
        job("empty_rle_first_and_last", [valid(fb_of(
            [("rle", 0x5A, 0), ("raw", txt[50:90]), ("rle", 0x00, 0)], checksum=True))]),
        job("empty_rle_last_after_rle", [valid(fb_of(
            [("rle", 0x11, 100), ("rle", 0x22, 0)], checksum=True, content_size=100,
            fcs_bytes=4))]),
        job("empty_back_to_back_between", [valid(fb_of(
            [("raw", txt[:20]), ("raw", b""), ("rle", 0x33, 0), ("raw", b""), ("rle", 0x44, 0),
             ("rle", 0x07, 10), ("raw", b""), ("raw", b""), ("rle", 0x08, 0), ("raw", txt[:5])],
            content_size=35, single=True))]),
        job("only_empty_blocks_checksum", [valid(fb_of(
            [("raw", b""), ("rle", 0x99, 0), ("rle", 0x98, 0), ("raw", b"")], checksum=True))]),
        job("only_empty_single_segment_fcs0", [valid(fb_of(
            [("rle", 0x01, 0), ("raw", b"")], single=True, content_size=0, checksum=True))]),
        job("only_one_empty_rle", [valid(fb_of([("rle", 0xFF, 0)]))]),
        job("only_one_empty_raw_fcs8", [valid(fb_of([("raw", b"")], content_size=0,
                                                    fcs_bytes=8))]),
        job("empty_then_package_frame", [
            valid(fb_of([("raw", b""), ("rle", 0x3C, 0)], checksum=True)),
            PackageFrame(txt[:700]),
            valid(fb_of([("raw", txt[700:730]), ("raw", b"")], checksum=True))]),
        job("empty_frames_between_skippable", [
            Skippable(b"head", 0), valid(fb_of([("raw", b"")])),
            Skippable(b"", 5), valid(fb_of([("rle", 0x10, 0)], checksum=True)),
            valid(fb_of([("raw", txt[:9]), ("rle", 0x10, 0)], checksum=True)),
            Skippable(bytes(3), 15), valid(fb_of([("rle", 0x10, 0), ("raw", b"")]))]),
    ]
    return jobs


def block_sizes(rng) -> list:
    """RLE blocks of 1 byte and of the block maximum (128 KiB, the window's), raw blocks of 1
    byte and of the window, runs of tiny blocks, and blocks one over the maximum."""
    txt = zc.text(4000)
    one_k = zc.mix(1024, 300)
    jobs = [
        job("rle_and_raw_of_one_byte", [valid(fb_of(
            [("rle", 0x61, 1), ("raw", b"b"), ("rle", 0x63, 1), ("rle", 0x64, 1),
             ("raw", b"e"), ("raw", b"f"), ("rle", 0x67, 1)], checksum=True))]),
        job("raw_one_byte_single_fcs1", [valid(fb_of([("raw", b"Z")], single=True,
                                                     content_size=1, checksum=True))]),
        job("rle_one_byte_single_fcs1", [valid(fb_of([("rle", 0xA5, 1)], single=True,
                                                     content_size=1))]),
        job("rle_128k_window_128k", [valid(fb_of([("rle", 0xC3, MAX_BLOCK)],
                                                 window_desc=WINDOW_128K, checksum=True))]),
        job("rle_window_1k_raw_window_1k", [valid(fb_of(
            [("rle", 0x2D, 1024), ("raw", one_k), ("rle", 0x2E, 1024)],
            window_desc=WINDOW_1K, checksum=True))]),
        job("rle_window_2816_mantissa", [valid(fb_of(
            [("rle", 0x71, 2816), ("raw", txt[:5])], window_desc=WINDOW_2K_PLUS_3_8,
            content_size=2821, fcs_bytes=2))]),
        job("rle_equal_to_single_segment_window", [valid(fb_of(
            [("rle", 0x4E, 300)], single=True, content_size=300, checksum=True))]),
        job("many_tiny_blocks", [valid(add_blocks(
            zc.FrameBuilder(checksum=True), tiny_plan(rng, 300)))]),
        job("many_tiny_frames", tiny_frames(rng, 40)),
        job("rle_over_128k_window_256k", [over_block_max(fb_of(
            [("raw", txt[:10]), ("rle", 0x00, MAX_BLOCK + 1)], window_desc=WINDOW_256K,
            checksum=True), 10)]),
        job("rle_over_window_1k", [over_block_max(fb_of(
            [("rle", 0x01, 1024), ("rle", 0x02, 1025)], window_desc=WINDOW_1K), 1024)]),
        job("raw_over_window_1152", [over_block_max(fb_of(
            [("raw", txt[:1152]), ("raw", txt[:1153])], window_desc=WINDOW_1K_PLUS_1_8,
            checksum=True), 1152)]),
        job("raw_one_byte_single_fcs0", [over_block_max(fb_of(
            [("raw", b"x")], single=True, content_size=0), 0)]),
        job("rle_over_single_segment_window", [over_block_max(fb_of(
            [("rle", 0x03, 60), ("rle", 0x04, 101)], single=True, content_size=100), 60)]),
    ]
    return jobs


def content_size(rng) -> list:
    """Frame_Content_Size of every field size, with and without Single_Segment_Flag, equal to
    the content (200 tiny blocks too); then one byte over and one under with the last block
    raw, RLE, compressed (raw literals alone, and with a sequence) and empty (raw and RLE),
    after runs of tiny blocks, and after a 128 KiB block."""
    txt = zc.text(3000)
    lits = txt[100:140]
    equal = [
        ("fcs1_single_255", dict(single=True, fcs_bytes=1),
         [("raw", txt[:200]), ("rle", 0x55, 55)]),
        ("fcs2_single_256", dict(single=True, fcs_bytes=2), [("rle", 0x56, 256)]),
        ("fcs2_65791", dict(fcs_bytes=2, window_desc=WINDOW_64K, checksum=True),
         [("rle", 0x57, 65536), ("raw", txt[:255])]),
        ("fcs4_5", dict(fcs_bytes=4), [("raw", txt[:5])]),
        ("fcs4_single_65792", dict(single=True, fcs_bytes=4, checksum=True),
         [("rle", 0x58, 65792)]),
        ("fcs8_77", dict(fcs_bytes=8, checksum=True),
         [("raw", txt[:40]), ("raw", b""), ("rle", 0x59, 37)]),
        ("fcs8_single_1000", dict(single=True, fcs_bytes=8),
         [("raw", txt[:500]), ("rle", 0x5A, 500)]),
    ]
    tiny = tiny_plan(random.Random(31), 200)
    equal.append(("fcs4_200_tiny_blocks", dict(fcs_bytes=4, checksum=True), tiny))
    jobs = []
    for name, kwargs, plan in equal:
        fb = zc.FrameBuilder(content_size=plan_size(plan), **kwargs)
        jobs.append(job(f"equal_{name}", [valid(add_blocks(fb, plan))]))
    # (name, frame-builder arguments but the size, blocks before the last, the last block,
    # content size minus content)
    off = [
        ("raw_last", dict(fcs_bytes=2), [("rle", 0x41, 300)], ("raw", txt[:20]), 1),
        ("raw_last", dict(fcs_bytes=2, single=True), [("rle", 0x41, 300)],
         ("raw", txt[:20]), -1),
        ("rle_last", dict(fcs_bytes=1, single=True), [("raw", txt[:30])],
         ("rle", 0x42, 50), 1),
        ("rle_last", dict(fcs_bytes=4, checksum=True), [("raw", txt[:30])],
         ("rle", 0x42, 50), -1),
        ("compressed_literals_last", dict(fcs_bytes=8), [("raw", txt[:10])],
         ("cmp", lits), 1),
        ("compressed_literals_last", dict(fcs_bytes=2, window_desc=WINDOW_1K),
         [("rle", 0x43, 290)], ("cmp", lits), -1),
        ("compressed_sequence_last", dict(fcs_bytes=4, single=True, checksum=True),
         [("raw", txt[:20])], ("seq",), 1),
        ("compressed_sequence_last", dict(fcs_bytes=4, single=True), [("raw", txt[:20])],
         ("seq",), -1),
        ("empty_raw_last", dict(fcs_bytes=2, checksum=True),
         [("raw", txt[:40]), ("rle", 0x44, 260)], ("raw", b""), 1),
        ("empty_raw_last", dict(fcs_bytes=1, single=True),
         [("raw", txt[:20]), ("rle", 0x45, 20)], ("raw", b""), -1),
        ("empty_rle_last", dict(fcs_bytes=8, single=True), [("rle", 0x46, 5),
                                                            ("raw", txt[:5])],
         ("rle", 0x47, 0), 1),
        ("empty_rle_last", dict(fcs_bytes=4, checksum=True), [("rle", 0x46, 5),
                                                              ("raw", txt[:5])],
         ("rle", 0x47, 0), -1),
    ]
    # Runs of tiny blocks, each header a cycle after the last, and a block of 128 KiB
    # before an empty last block.
    plan = tiny_plan(rng, 120)
    off += [("tiny_blocks", dict(fcs_bytes=2), [("rle", 0x4B, 300)] + plan[:-1], plan[-1], 1),
            ("tiny_blocks", dict(fcs_bytes=8, checksum=True), [("rle", 0x4C, 300)] + plan,
             ("raw", b"q"), -1),
            ("rle_128k_then_empty_rle", dict(fcs_bytes=4, window_desc=WINDOW_128K),
             [("rle", 0x4D, MAX_BLOCK)], ("rle", 0x4E, 0), 1)]
    for name, kwargs, plan, last, delta in off:
        # The field's value is written once the content is known.
        placeholder = FCS_2_BYTE_BIAS if kwargs["fcs_bytes"] == 2 else 0
        fb = add_blocks(zc.FrameBuilder(content_size=placeholder, **kwargs), plan, last=False)
        if last[0] == "cmp":
            fb.compressed(literal_only_block(last[1]), last[1], last=True)
        elif last[0] == "seq":
            fb.compressed(SEQ_BODY, SEQ_CONTENT, last=True)
        else:
            add_blocks(fb, [last])
        set_content_size(fb, len(fb.content) + delta)
        sign = "over" if delta > 0 else "under"
        jobs.append(job(f"size_{sign}_{name}", [size_mismatch(fb)]))
    # The content passes Frame_Content_Size in a block before the last: still judged at the
    # last block; a content size of 2**32 + 5 against 5 bytes of content (no 32-bit wrap); a
    # 4-byte field of 0xFFFFFFFF; a frame of empty blocks only, one byte short; and a failing
    # frame after valid ones and a skippable frame.
    fb = fb_of([("raw", txt[:300]), ("rle", 0x48, 10)], content_size=FCS_2_BYTE_BIAS,
               fcs_bytes=2)
    jobs.append(job("size_passed_before_last_block", [size_mismatch(fb)]))
    fb = fb_of([("raw", txt[:5])], content_size=FCS_OVER_32_BITS, fcs_bytes=8)
    jobs.append(job("size_over_32_bits", [size_mismatch(fb)]))
    fb = fb_of([("raw", txt[:7]), ("raw", b"")], content_size=0xFFFFFFFF, fcs_bytes=4,
               checksum=True)
    jobs.append(job("size_4_byte_all_ones", [size_mismatch(fb)]))
    fb = fb_of([("raw", b""), ("rle", 0x49, 0)], content_size=1, single=True)
    jobs.append(job("size_under_only_empty_blocks", [size_mismatch(fb)]))
    fb = fb_of([("rle", 0x4A, 40), ("raw", b"")], content_size=41, fcs_bytes=4, checksum=True)
    jobs.append(job("size_over_in_third_frame", [
        valid(fb_of([("raw", txt[:60])], content_size=60, single=True, checksum=True)),
        Skippable(b"between", 3), PackageFrame(txt[:900]), size_mismatch(fb),
        valid(fb_of([("raw", txt[:8])]))]))
    return jobs


def set_content_size(fb, value: int) -> None:
    """Writes ``value`` into the frame's Frame_Content_Size field, whose size was set when the
    builder was made (a 2-byte field holds the value minus 256)."""
    at = fb.layout["content_size"]
    width = fb.layout["blocks"][0] - at
    stored = value - FCS_2_BYTE_BIAS if width == 2 else value
    fb.out[at:at + width] = stored.to_bytes(width, "little")


def offset_block(prior: bytes, offset: int):
    """A compressed block after ``prior`` content bytes of its frame: one sequence of the
    literal "x" and a match of 3 at ``offset``, then the last literals "yz". Returns (body,
    content, the sequence bitstream's offset in the body)."""
    offset_value = offset + 3
    of_code = offset_value.bit_length() - 1
    fields = [zc.sequence_fields(of_code, offset_value - (1 << of_code))]
    lits = b"xyz"
    body = zc.sequence_block(lits, 1, zc.LL_CODE_1, of_code, zc.ML_CODE_3, fields)
    out = bytearray(prior + b"x")
    for _ in range(3):
        out.append(out[-offset] if offset <= len(out) else 0)
    stream_at = len(zc.raw_literals_header(len(lits))) + len(lits) + 5
    return body, bytes(out[len(prior):]) + b"yz", stream_at


def offset_to_frame_start(name: str, plan, reach: int, parts_before=()) -> dict:
    """A frame of the raw and RLE blocks of ``plan`` and a last compressed block whose match
    offset reaches ``reach`` bytes back from its start: to the frame's first byte with reach
    0 (valid; the frame's content count read right after the blocks before it), one byte
    before it with reach 1 (ZSTD_OFFSET at the sequence bitstream, nothing of the sequence
    written)."""
    fb = add_blocks(zc.FrameBuilder(checksum=True), plan, last=False)
    prior = bytes(fb.content)
    body, content, stream_at = offset_block(prior, len(prior) + 1 + reach)
    fb.compressed(body, content, last=True)
    if not reach:
        return job(name, list(parts_before) + [valid(fb)])
    at = fb.layout["blocks"][-1] + 3 + stream_at
    frame = Frame(fb, error=("ZSTD_OFFSET", at), written=prior, complete=False)
    return job(name, list(parts_before) + [frame])


def frames(rng) -> list:
    """The content checksum right and wrong after an empty last block, jobs of several
    frames mixing the cases above with skippable frames between them, and compressed blocks
    right after raw, RLE and empty blocks whose match reaches to the frame's first byte or
    one byte before it (the frame's content count as the compressed block starts)."""
    txt = zc.text(5000)
    jobs = [
        job("checksum_bad_after_empty_raw", [bad_checksum(fb_of(
            [("raw", txt[:50]), ("raw", b"")], checksum=True))]),
        job("checksum_bad_after_empty_rle", [bad_checksum(fb_of(
            [("rle", 0x07, 33), ("rle", 0x08, 0)], checksum=True, content_size=33,
            single=True))]),
        job("checksum_bad_only_empty_blocks", [bad_checksum(fb_of(
            [("raw", b""), ("rle", 0x09, 0)], checksum=True))]),
        job("checksum_bad_second_frame", [
            valid(fb_of([("raw", txt[:30]), ("rle", 0x0A, 0)], checksum=True)),
            Skippable(b"x", 1),
            bad_checksum(fb_of([("rle", 0x0B, 20), ("raw", b"")], checksum=True)),
            valid(fb_of([("raw", txt[:4])], checksum=True))]),
        job("frames_mixed_skippable", [
            Skippable(b"meta", 0),
            valid(fb_of([("raw", b""), ("raw", txt[:50]), ("rle", 0x41, 30), ("raw", b"")],
                        checksum=True)),
            Skippable(b"", 15),
            valid(fb_of([("raw", txt[:500]), ("rle", 0x5A, 500)], single=True,
                        content_size=1000, fcs_bytes=8)),
            valid(fb_of([("raw", b""), ("rle", 0x99, 0)], checksum=True)),
            Skippable(bytes(40), 7),
            PackageFrame(txt[1000:2000]),
            valid(fb_of([("rle", 0x61, 1), ("raw", b"b"), ("rle", 0x00, 0)], checksum=True,
                        content_size=2, fcs_bytes=4)),
            valid(fb_of([("rle", 0x20, 1024)], window_desc=WINDOW_1K, checksum=True)),
            valid(fb_of([("raw", txt[:33]), ("rle", 0x21, 0)], checksum=True))]),
        job("frames_last_only_empty", [
            valid(fb_of([("raw", txt[:80])], checksum=True)),
            PackageFrame(txt[2000:2600]),
            valid(fb_of([("rle", 0x22, 0), ("raw", b"")], content_size=0, single=True))]),
        job("frames_then_skippable_last", [
            valid(fb_of([("rle", 0x23, 70), ("raw", b"")], content_size=70, fcs_bytes=4)),
            Skippable(b"", 2),
            valid(fb_of([("raw", txt[:3]), ("rle", 0x24, 0)], checksum=True)),
            Skippable(b"tail", 9)]),
        job("frames_many_tiny", tiny_frames(rng, 30)),
        offset_to_frame_start("offset_to_frame_start_after_empty_raw",
                              [("raw", txt[:3]), ("raw", b"")], 0),
        offset_to_frame_start("offset_to_frame_start_after_empty_rle",
                              [("rle", 0x30, 2), ("rle", 0x31, 0)], 0),
        offset_to_frame_start("offset_to_frame_start_after_raw",
                              [("rle", 0x32, 0), ("raw", txt[:1])], 0),
        offset_to_frame_start("offset_before_frame_after_empty_raw",
                              [("raw", txt[:3]), ("raw", b"")], 1,
                              [valid(fb_of([("raw", txt[:10])]))]),
        offset_to_frame_start("offset_before_frame_after_rle",
                              [("raw", b""), ("rle", 0x33, 4)], 1,
                              [valid(fb_of([("rle", 0x34, 9)], checksum=True))]),
    ]
    return jobs


GROUPS = {"empty_blocks": empty_blocks, "block_sizes": block_sizes,
          "content_size": content_size, "frames": frames}
# The seed of each group's random parts (tiny blocks and frames, followers).
GROUP_SEEDS = {"empty_blocks": 11, "block_sizes": 12, "content_size": 13, "frames": 14}


def groups(name: str) -> list:
    """The jobs of one group, each error job followed by a small valid job (so that the
    queue is seen to go on after it), each job checked by ``check_job``."""
    rng = random.Random(GROUP_SEEDS[name])
    out = []
    for item in GROUPS[name](rng):
        out.append(item)
        if item["expect"]["status"]:
            out.append(job(f"after_{item['name']}", followers(rng.randrange(1 << 30))))
    for n, item in enumerate(out):
        # Room for the output exactly, or 1, 7 or 64 bytes more (16 at least).
        item["dst_cap"] = max(item["expect"]["produced"] + DST_PADS[n % len(DST_PADS)], 16)
        check_job(item)
    return out


def package_rejects(frame: bytes) -> bool:
    try:
        zc.package_content(frame)
    except zstandard.ZstdError:
        return True
    return False


def check_job(item: dict) -> None:
    """The case checks of the module text; raises AssertionError naming the job."""
    from ampmodel.records import ErrCode
    from ampmodel.zstd import zstd_decompress

    name = item["name"]
    exp = item["expect"]
    for n, part in enumerate(item["parts"]):
        if isinstance(part, Skippable):
            continue
        if part.error is None and zc.package_content(part.data) != (part.content, True):
            raise AssertionError(f"{name}: the package does not decode frame {n} to its "
                                 f"content")
        if part.package_lenient:
            if not package_rejects(part.data) \
                    and zc.package_content(part.data) != (part.content, True):
                raise AssertionError(f"{name}: the package accepts frame {n} (a content size "
                                     f"mismatch) with content other than its blocks'")
        elif part.error is not None and not package_rejects(part.data):
            raise AssertionError(f"{name}: the package accepts frame {n}, written with "
                                 f"{part.error[0]}")
    if not exp["status"] and zc.package_content(item["stream"]) != (item["output"], True):
        raise AssertionError(f"{name}: the package's content of the job differs")
    model = zstd_decompress(item["stream"], item["dst_cap"])
    want = dict(exp, err_code=int(ErrCode[exp["err_code"]]))
    diff = [f"{k} {model[k]:#x}, rule {want[k]:#x}" for k in want if k != "status"
            and model[k] != want[k]]
    if model["output"] != item["output"]:
        diff.append(f"output of {len(model['output'])} bytes, rule {len(item['output'])}")
    if diff:
        raise AssertionError(f"{name}: the reference model differs from the rule: "
                             + ", ".join(diff))


def main(argv) -> int:
    sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
    out = Path(argv[1] if len(argv) > 1 else "zstd_block_edges")
    out.mkdir(parents=True, exist_ok=True)
    for group in GROUPS:
        for item in groups(group):
            (out / f"{item['name']}.zst").write_bytes(item["stream"])
            exp = item["expect"]
            print(f"{group}/{item['name']}: {len(item['stream'])} B source, {exp['err_code']} "
                  f"at bit {exp['err_bit_offset']}, consumed {exp['consumed']}, produced "
                  f"{exp['produced']}, checksum 0x{exp['checksum']:08x}, cap {item['dst_cap']}")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
