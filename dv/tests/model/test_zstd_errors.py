"""Zstandard errors: each frame of the error set is corrupted on purpose at a known field, and
the case carries the code and offset that doc/descriptors.rst (section "Zstandard frames")
gives for that field and the content written before it (gen_zstd_cases.py works them out
from the frame's layout). The package must reject each corrupted frame that the format itself
rejects. Truncation at every byte of a hand-made frame and at every field of package frames is
INPUT_END at ``8 * src_len``, with the content the package's streaming decoder gives for the
same prefix (raw blocks stream, a compressed block is written whole or not at all)."""

import pytest
import xxhash
import zstandard

import gen_zstd_cases as cases
from ampmodel.records import ErrCode
from ampmodel.zstd import zstd_decompress

ERRORS = {item["name"]: item for item in cases.error_set()}


def expected_checksum(last: bytes) -> int:
    return xxhash.xxh64_intdigest(last) & 0xFFFFFFFF


@pytest.mark.parametrize("name", list(ERRORS))
def test_error_case(name):
    item = ERRORS[name]
    frames = item["frames"]
    res = zstd_decompress(frames, item["cap"])
    assert res["err_code"] == ErrCode[item["code"]], (
        f"got {ErrCode(res['err_code']).name if res['err_code'] else 'no error'}"
        f" ({res['err_detail']}), want {item['code']}")
    assert res["err_bit_offset"] == 8 * item["at"], res["err_detail"]
    if item["prefix"]:
        assert res["produced"] <= item["cap"]
        assert res["output"] == item["content"][:res["produced"]]
    else:
        assert res["output"] == item["content"]
    assert res["produced"] == len(res["output"])
    assert res["consumed"] == min(item["at"], len(frames))
    assert res["checksum"] == expected_checksum(item["last"])
    if item["package_rejects"]:
        with pytest.raises(zstandard.ZstdError):
            cases.package_decompress(frames)
    elif item["cap"] is None:
        # A frame that the format allows but this block does not (window over 8 MiB), or
        # that the package lets pass: it decodes.
        cases.package_decompress(frames)


def test_every_code_has_a_case():
    codes = {item["code"] for item in ERRORS.values()}
    wanted = {name for name in ErrCode.__members__ if name.startswith("ZSTD_")}
    # ZSTD_HISTORY is this build's limit (a match offset past the lane's 32 KiB history,
    # doc/descriptors.rst), not an error of the format: the model decodes such frames, and the
    # top-level tests of far matches carry its expected failure.
    wanted.discard("ZSTD_HISTORY")
    wanted.add("OUT_OVERFLOW")
    assert wanted <= codes, sorted(wanted - codes)


def streamed_prefix(frames: bytes) -> bytes:
    """What the package's streaming decoder writes for a prefix of a source."""
    dobj = zstandard.ZstdDecompressor().decompressobj(read_across_frames=True)
    return dobj.decompress(frames)


def full_frame():
    """A frame with every header field (window descriptor, 4-byte dictionary id 0, 2-byte
    content size), a raw, an RLE and two compressed blocks (sequences; Huffman literals) and
    a checksum, then a skippable frame."""
    data = cases.text(400)
    fb = cases.FrameBuilder(did_bytes=4, dict_id=0, content_size=351, fcs_bytes=2,
                            checksum=True)
    fb.raw(data[:300]).rle(0x5A, 40)
    fb.compressed(cases.sequence_block(b"abcd", 1, cases.LL_CODE_1, 2, cases.ML_CODE_3,
                                       [cases.OFFSET_1]), b"aaaabcd")
    tree = cases.two_symbol_tree(ord("a"), ord("b"))
    stream = cases.one_bit_stream([0, 1, 1, 0])
    body = cases.compressed_literals_header(2, 0, 4, len(tree) + len(stream)) + tree + stream
    fb.compressed(body + b"\x00", b"abba", last=True)
    return fb.end() + cases.skippable(b"tail", 2), bytes(fb.content)


def check_truncated(frames: bytes, cut: int):
    res = zstd_decompress(frames[:cut])
    want = streamed_prefix(frames[:cut])
    assert res["err_code"] == ErrCode.INPUT_END, (cut, res["err_detail"])
    assert res["err_bit_offset"] == 8 * cut
    assert res["consumed"] == cut
    assert res["output"] == want, (cut, len(res["output"]), len(want))


def test_truncation_every_byte():
    frames, content = full_frame()
    assert zstd_decompress(frames)["output"] == content == streamed_prefix(frames)
    frame_end = len(frames) - len(cases.skippable(b"tail"))
    for cut in range(1, len(frames)):
        if cut == frame_end:
            # Between the two frames: a whole source.
            assert zstd_decompress(frames[:cut])["err_code"] == 0
            continue
        check_truncated(frames, cut)


def test_truncation_package_frames():
    data = cases.mix(300 * 1024, 0)
    frame = cases.package_frame(data, 1)
    # Walk the block headers (the Block_Size field alone) to cut at every field.
    pos = cases.single_block_at(frame)
    cuts = set(range(1, pos + 1))
    while True:
        header = int.from_bytes(frame[pos:pos + 3], "little")
        size = 1 if (header >> 1) & 3 == cases.BLOCK_RLE else header >> 3
        cuts.update((pos + 1, pos + 2, pos + 3, pos + 4, pos + 3 + size // 2,
                     pos + 3 + size - 1, pos + 3 + size))
        pos += 3 + size
        if header & 1:
            break
    cuts.update(range(pos + 1, len(frame)))
    cuts.discard(len(frame))
    assert len(cuts) > 20
    for cut in sorted(cuts):
        check_truncated(frame, cut)
    # A source that ends after a whole frame inside the next magic number, or inside a
    # skippable frame.
    for tail in (b"\x28", b"\x28\xb5", b"\x28\xb5\x2f", cases.skippable(b"abcdef")[:-2],
                 cases.skippable(b"")[:6]):
        res = zstd_decompress(frame + tail)
        assert res["err_code"] == ErrCode.INPUT_END
        assert res["err_bit_offset"] == 8 * (len(frame) + len(tail))
        assert res["output"] == data


# Codes for frames that the package decodes but the format or this block rejects: the
# block's window limit, offsets past the window inside the frame's content, a compressed
# block with no literals section header, and a Huffman stream with bits left after its
# count (section "Huffman-coded Streams": the stream must be consumed exactly; the package's
# four-stream decoder was seen to check each stream's count of literals only).
PACKAGE_LENIENT = (ErrCode.ZSTD_WINDOW, ErrCode.ZSTD_OFFSET, ErrCode.ZSTD_LITERALS,
                   ErrCode.ZSTD_HUF_STREAM)


@pytest.mark.parametrize("checksum", [False, True])
def test_random_corruption_agrees_with_package(checksum):
    """Frames with one to three bits flipped at random (a fixed seed): the model never fails
    other than with an error code; when it completes a source the package gives the same
    content, and when the package completes one the model does too (but for the limits of
    PACKAGE_LENIENT)."""
    import random
    rng = random.Random(2026 + checksum)
    sources = [cases.package_frame(cases.mix(5000, 700 * i), level, checksum=checksum)
               for i, level in enumerate((1, 3, 9, 19, -3))]
    sources.append(cases.package_frame(cases.text(4000), 19, checksum=checksum))
    codes = set()
    for _ in range(500):
        frame = bytearray(rng.choice(sources))
        for _ in range(rng.choice((1, 1, 2, 3))):
            frame[rng.randrange(4, len(frame))] ^= 1 << rng.randrange(8)
        frame = bytes(frame)
        res = zstd_decompress(frame)
        codes.add(res["err_code"])
        try:
            content, complete = cases.package_content(frame)
        except zstandard.ZstdError:
            content, complete = None, False
        if not res["err_code"]:
            assert complete and content == res["output"], frame.hex()
        elif complete:
            assert res["err_code"] in PACKAGE_LENIENT, (hex(res["err_code"]), frame.hex())
    # The flips reach the literals and sequences sections, not only the checksum.
    assert len(codes) >= 6, codes
