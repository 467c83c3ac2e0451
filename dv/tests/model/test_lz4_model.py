"""The model's LZ4 block decoder (ampmodel.lz4, doc/descriptors.rst, section "LZ4 blocks")
against Python's lz4.block and against the hand-made blocks of gen_lz4_cases.py, whose
expected code, offset and output are worked out from each block's layout: every literal and
match length class, overlapping and far offsets, the empty block, blocks of lz4.block from the
project's inputs in four modes, the invalid blocks (offsets, the source's end at every place,
room, lengths past the hold value, the gather job's history limit), the descriptor checks of
format 4 and the record after a destination write error ("First error")."""

import zlib

import lz4.block
import pytest

import gen_lz4_cases as cases
from ampmodel.job import run_job
from ampmodel.lz4 import LANE_HISTORY_BYTES, after_write_error, lz4_decompress
from ampmodel.records import (FLAG_FIRST, FLAG_GATHER, FLAG_LAST, FLAG_MIDDLE, ErrCode,
                              make_desc, validate_desc)

VALID = {name: (block, content) for name, block, content in cases.valid_blocks()}
# Blocks that break the format's end-of-block conditions 2 and 3: lz4.block may reject them
# (the format allows it), this block decodes them.
END_CONDITION_BREAKERS = ("end_after_one_literal", "end_with_empty_literals")
INVALID = {case["name"]: case for case in cases.invalid_blocks()}
# Valid in the format (so lz4.block takes it), this build's limit in a gather job.
FORMAT_VALID = ("gather_offset_32769",)


def check_success(res: dict, block: bytes, content: bytes):
    assert res["err_code"] == 0, res["err_detail"]
    assert res["output"] == content
    assert (res["consumed"], res["produced"], res["err_bit_offset"]) == (len(block),
                                                                         len(content), 0)
    assert res["checksum"] == zlib.crc32(content)


@pytest.mark.parametrize("name", list(VALID))
def test_valid_block(name):
    block, content = VALID[name]
    check_success(lz4_decompress(block, len(content)), block, content)
    check_success(lz4_decompress(block), block, content)
    if name in END_CONDITION_BREAKERS:
        with pytest.raises(lz4.block.LZ4BlockError):
            cases.package_decompress(block, len(content))
    else:
        assert cases.package_decompress(block, len(content)) == content


def test_length_classes_covered():
    """The literal lengths 0 to 15, 15 + 255 k and the match lengths 4 to 19, 19 + 255 k are
    each the length of some sequence; offsets 1 to 16 overlap or not, and the far ones."""
    lit = {len(c) for n, (_, c) in VALID.items() if n.startswith("lit_len_")}
    assert len(lit) > 20
    assert {n for n in VALID if n.startswith("lit_len_")} >= {f"lit_len_{k}" for k in range(16)}
    assert {f"lit_len_{15 + 255 * k}" for k in (1, 3)} <= set(VALID)
    assert {f"match_len_{k}" for k in range(4, 20)} | {"match_len_274", "match_len_529"} \
        <= set(VALID)
    for off in list(range(1, 17)) + [32768, 32769, 65535]:
        res = lz4_decompress(VALID[f"offset_{off}"][0])
        # The first match is at the offset; the second, at one more for the short ones.
        assert res["max_offset"] == (off + 1 if off <= 16 else off)
        assert res["overlap_matches"] == (0 if off >= 16 else 1 + (off + 1 < 5))
    assert lz4_decompress(VALID["offset_65535"][0])["far_matches"] == 2
    assert lz4_decompress(VALID["offset_32768"][0])["far_matches"] == 0


def test_empty_block():
    res = lz4_decompress(b"\x00", 0)
    assert (res["err_code"], res["produced"], res["consumed"], res["output"]) == (0, 0, 1, b"")
    assert res["checksum"] == 0


SIZES = (1, 5, 13, 100, 4096, 65536 + 17)
KINDS = ("text", "records", "random", "runs", "mix")


@pytest.mark.parametrize("mode", list(cases.PACKAGE_MODES))
@pytest.mark.parametrize("kind", KINDS)
def test_package_blocks(kind, mode):
    for size in SIZES:
        data = cases.inputs(kind, size, seed=size)
        block = cases.package_block(data, mode)
        assert cases.package_decompress(block, size) == data
        check_success(lz4_decompress(block, size), block, data)
        if size > 1:
            short = lz4_decompress(block, size - 1)
            assert short["err_code"] == ErrCode.OUT_OVERFLOW
            assert short["output"] == data[:short["produced"]]
            assert short["consumed"] == short["err_bit_offset"] // 8


def test_package_far_offsets():
    """200 KiB with offsets past 32 KiB: decoded in full; in a gather job the first far
    match ends the job with LZ4_HISTORY at an offset field whose value is past 32 KiB, the
    output before it being the input's start."""
    data = cases.inputs("far", 200 * 1024, seed=5)
    for mode in ("default", "hc9"):
        block = cases.package_block(data, mode)
        res = lz4_decompress(block, len(data))
        check_success(res, block, data)
        assert res["far_matches"] > 0 and res["max_offset"] > LANE_HISTORY_BYTES
        gathered = lz4_decompress(block, len(data), gather=True)
        assert gathered["err_code"] == ErrCode.LZ4_HISTORY
        at = gathered["err_bit_offset"] // 8
        assert int.from_bytes(block[at:at + 2], "little") > LANE_HISTORY_BYTES
        assert gathered["output"] == data[:gathered["produced"]]
        assert gathered["produced"] >= 40000
        assert gathered["consumed"] == at
        assert gathered["checksum"] == zlib.crc32(gathered["output"])


@pytest.mark.parametrize("name", list(INVALID))
def test_invalid_block(name):
    case = INVALID[name]
    res = lz4_decompress(case["block"], case["cap"], case["gather"])
    assert res["err_code"] == ErrCode[case["code"]], res["err_detail"]
    assert res["err_bit_offset"] == 8 * case["at"], res["err_detail"]
    assert res["consumed"] == case["at"]
    assert res["output"] == case["content"]
    assert res["produced"] == len(case["content"])
    assert res["checksum"] == zlib.crc32(case["content"])
    if name in FORMAT_VALID:
        assert lz4_decompress(case["block"], case["cap"])["err_code"] == 0
        cases.package_decompress(case["block"], 1 << 17)
    else:
        with pytest.raises(lz4.block.LZ4BlockError):
            cases.package_decompress(case["block"], case["cap"] or 1 << 20)


def test_every_code_has_an_invalid_block():
    assert {c["code"] for c in INVALID.values()} == {"LZ4_OFFSET", "LZ4_HISTORY", "INPUT_END",
                                                     "OUT_OVERFLOW"}


def test_saturating_lengths():
    """Lengths past 2**32 - 1 are OUT_OVERFLOW whatever the room, an unlimited one included
    (the model's ``dst_cap`` None)."""
    for case in cases.saturating_blocks():
        for cap in (case["cap"], None):
            res = lz4_decompress(case["block"], cap)
            assert res["err_code"] == ErrCode.OUT_OVERFLOW, res["err_detail"]
            assert res["err_bit_offset"] == 8 * case["at"]
            assert res["output"] == case["content"]


def test_length_just_below_hold():
    """A literal run whose length is the hold value itself fits an unlimited room: the
    source then ends inside its literals (INPUT_END after the 3 literals it holds)."""
    count = ((1 << 32) - 1 - 15) // 255
    rest = (1 << 32) - 1 - 15 - 255 * count
    block = b"\xf0" + b"\xff" * count + bytes((rest,)) + b"abc"
    res = lz4_decompress(block)
    assert (res["err_code"], res["output"]) == (ErrCode.INPUT_END, b"abc")
    assert lz4_decompress(block, (1 << 32) - 2)["err_code"] == ErrCode.OUT_OVERFLOW


CUTS = {name: rest for name, *rest in cases.cut_blocks()}


@pytest.mark.parametrize("name", list(CUTS))
def test_every_cut(name):
    """The block cut after every byte: status 0 exactly where the cut falls right after a
    sequence's literals (the block writer's record of them), else INPUT_END at the cut; the
    output a prefix of the content in both cases, and in full past every complete sequence
    and literal byte before the cut."""
    block, content, literal_ends = CUTS[name]
    check_success(lz4_decompress(block, len(content)), block, content)
    for cut in range(1, len(block)):
        res = lz4_decompress(block[:cut], len(content))
        assert res["output"] == content[:res["produced"]]
        assert res["consumed"] == cut
        if cut in literal_ends:
            assert res["err_code"] == 0, (cut, res["err_detail"])
        else:
            assert res["err_code"] == ErrCode.INPUT_END, (cut, res["err_detail"])
            assert res["err_bit_offset"] == 8 * cut
    # Cut right after each literal end, the next sequence's token: the same output.
    for end in literal_ends[:-1]:
        assert lz4_decompress(block[:end + 1])["output"] == lz4_decompress(block[:end])[
            "output"]


def test_room_exact():
    """A destination of exactly the output's size takes every valid block; one byte less
    fails with OUT_OVERFLOW at a token or an offset field, with a prefix written."""
    for name, (block, content) in VALID.items():
        check_success(lz4_decompress(block, len(content)), block, content)
        if not content:
            continue
        res = lz4_decompress(block, len(content) - 1)
        assert res["err_code"] == ErrCode.OUT_OVERFLOW, name
        assert res["output"] == content[:res["produced"]]
        assert res["produced"] < len(content)


GOOD = dict(opcode=2, format=4, src_len=100, dst_cap=200, src_addr=0x1000, dst_addr=0x2000,
            cmpl_addr=0x3000)


@pytest.mark.parametrize("change, code", [
    ({}, 0),
    ({"format": 5}, ErrCode.BAD_FORMAT),
    ({"format": 255}, ErrCode.BAD_FORMAT),
    ({"opcode": 1, "level": 0, "huff": 1, "lanes": 1}, ErrCode.UNSUPPORTED),
    ({"opcode": 1, "level": 2}, ErrCode.BAD_LEVEL),
    ({"opcode": 1, "flags": FLAG_FIRST, "ctx_addr": 0x40}, ErrCode.UNSUPPORTED),
    ({"flags": FLAG_FIRST, "ctx_addr": 0x40}, ErrCode.UNSUPPORTED),
    ({"flags": FLAG_LAST, "ctx_addr": 0x40}, ErrCode.UNSUPPORTED),
    ({"flags": FLAG_MIDDLE, "ctx_addr": 0x40}, ErrCode.UNSUPPORTED),
    ({"flags": FLAG_FIRST | FLAG_LAST}, 0),
    ({"flags": FLAG_GATHER, "gather_count": 2}, 0),
    ({"flags": FLAG_MIDDLE | FLAG_LAST, "ctx_addr": 0x40}, ErrCode.BAD_FLAGS),
    ({"flags": FLAG_FIRST, "ctx_addr": 0x20}, ErrCode.BAD_ADDR),
    ({"src_len": 0}, ErrCode.BAD_LENGTH),
    ({"level": 9, "huff": 9, "lanes": 99, "prime_len": 65535}, 0),
])
def test_format4_checks(change, code):
    for config in ("server", "bringup"):
        assert validate_desc(make_desc(**{**GOOD, **change}), config) == code


def test_job_record():
    block, content = VALID["offset_65535"]
    desc = make_desc(**{**GOOD, "src_len": len(block), "dst_cap": len(content), "job_id": 9})
    out, cmpl, stats = run_job(desc, block, queue=3)
    assert out == content and stats["far_matches"] == 2
    assert (cmpl["status"], cmpl["err_code"], cmpl["queue"], cmpl["job_id"]) == (0, 0, 3, 9)
    assert (cmpl["consumed"], cmpl["produced"]) == (len(block), len(content))
    assert cmpl["checksum"] == zlib.crc32(content)
    desc["flags"] = FLAG_GATHER
    desc["gather_count"] = 1
    out, cmpl, _ = run_job(desc, block)
    assert (cmpl["status"], cmpl["err_code"]) == (1, ErrCode.LZ4_HISTORY)
    assert out == content[:65535] and cmpl["produced"] == 65535
    assert cmpl["consumed"] == cmpl["err_bit_offset"] // 8 == len(cases.sequence(out))
    desc["opcode"] = 1
    out, cmpl, _ = run_job(desc, block)
    assert (out, cmpl["err_code"]) == (b"", ErrCode.UNSUPPORTED)


def test_after_write_error():
    block, content = VALID["match_len_529"]
    res = lz4_decompress(block, len(content))
    for x in (0, 1, 200, len(content) - 1):
        got = after_write_error(res, x, ErrCode.WR_DECERR)
        assert (got["err_code"], got["err_bit_offset"], got["consumed"]) == (
            ErrCode.WR_DECERR, 0, 0)
        assert got["produced"] == x and got["output"] == content[:x]
        assert got["checksum"] == zlib.crc32(content[:x])
    assert after_write_error(res, len(content)) == res
    # A stream error after the failed burst: the write error is reported.
    bad = lz4_decompress(INVALID["room_long_match_length"]["block"], 4096)
    assert after_write_error(bad, 3)["err_code"] == ErrCode.WR_SLVERR
    # A stream error before any byte at X is decoded: no burst at X, the stream error stands.
    assert after_write_error(bad, bad["produced"])["err_code"] == ErrCode.OUT_OVERFLOW
