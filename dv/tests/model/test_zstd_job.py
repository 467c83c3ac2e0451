"""Format-3 jobs through the model's job entry (doc/descriptors.rst): the descriptor checks of
format 3 (compress and stateful Zstandard jobs UNSUPPORTED, a format above 4 BAD_FORMAT, the
earlier checks first) and a Zstandard decompress job's record fields."""

import pytest
import xxhash

import gen_zstd_cases as cases
from ampmodel.job import run_job
from ampmodel.records import ErrCode, make_desc, validate_desc

GOOD = dict(opcode=2, format=3, src_len=100, dst_cap=200, src_addr=0x1000, dst_addr=0x2000,
            cmpl_addr=0x3000)


@pytest.mark.parametrize("change, code", [
    ({}, 0),
    ({"format": 5}, ErrCode.BAD_FORMAT),
    ({"format": 255}, ErrCode.BAD_FORMAT),
    ({"opcode": 1, "level": 0, "huff": 0, "lanes": 1}, ErrCode.UNSUPPORTED),
    # Compress checks come before UNSUPPORTED.
    ({"opcode": 1, "level": 2}, ErrCode.BAD_LEVEL),
    ({"opcode": 1, "flags": 1, "ctx_addr": 0x40}, ErrCode.UNSUPPORTED),
    ({"flags": 1, "ctx_addr": 0x40}, ErrCode.UNSUPPORTED),
    ({"flags": 2, "ctx_addr": 0x40}, ErrCode.UNSUPPORTED),
    ({"flags": 0x10, "ctx_addr": 0x40}, ErrCode.UNSUPPORTED),
    # A stateless format-3 job: first and last together, or neither.
    ({"flags": 3}, 0),
    ({"flags": 0x08}, 0),
    ({"flags": 0x11, "ctx_addr": 0x40}, ErrCode.BAD_FLAGS),
    ({"flags": 1, "ctx_addr": 0x20}, ErrCode.BAD_ADDR),
    ({"src_len": 0}, ErrCode.BAD_LENGTH),
    ({"flags": 0x80}, ErrCode.BAD_FLAGS),
    # The decompress job ignores the compress-only fields.
    ({"level": 9, "huff": 9, "lanes": 99, "prime_len": 65535}, 0),
])
def test_format3_checks(change, code):
    for config in ("server", "bringup"):
        assert validate_desc(make_desc(**{**GOOD, **change}), config) == code


def test_nop_ignores_format():
    assert validate_desc(make_desc(opcode=0, format=3, cmpl_addr=0x40)) == 0


def test_zstd_job_record():
    data = cases.mix(30000, 400)
    frames = cases.package_frame(data[:10000], 3) + cases.package_frame(data[10000:], 9,
                                                                        checksum=False)
    desc = make_desc(**{**GOOD, "src_len": len(frames), "dst_cap": len(data), "job_id": 77})
    out, cmpl, stats = run_job(desc, frames, queue=4)
    assert out == data
    assert (cmpl["status"], cmpl["err_code"], cmpl["job_id"], cmpl["queue"]) == (0, 0, 77, 4)
    assert cmpl["consumed"] == len(frames) and cmpl["produced"] == len(data)
    assert cmpl["checksum"] == xxhash.xxh64_intdigest(data[10000:]) & 0xFFFFFFFF
    assert cmpl["err_bit_offset"] == 0 and stats["frames"] == 2
    # One byte short of the content: OUT_OVERFLOW at the last frame's block header; the
    # sequence that does not fit is not written.
    desc["dst_cap"] = len(data) - 1
    out, cmpl, _ = run_job(desc, frames)
    assert (cmpl["status"], cmpl["err_code"]) == (1, ErrCode.OUT_OVERFLOW)
    assert 10000 <= cmpl["produced"] < len(data) and out == data[:cmpl["produced"]]
    second = frames[len(cases.package_frame(data[:10000], 3)):]
    block_at = len(frames) - len(second) + cases.single_block_at(second)
    assert cmpl["err_bit_offset"] == 8 * block_at and cmpl["consumed"] == block_at
    # The record's checksum on an error is that of the last complete frame, the first.
    assert cmpl["checksum"] == xxhash.xxh64_intdigest(data[:10000]) & 0xFFFFFFFF


def test_zstd_job_error_record():
    item = {c["name"]: c for c in cases.error_set()}["checksum_mismatch"]
    frames = item["frames"]
    desc = make_desc(**{**GOOD, "src_len": len(frames), "dst_cap": 1 << 20})
    out, cmpl, _ = run_job(desc, frames)
    assert (cmpl["status"], cmpl["err_code"]) == (1, ErrCode.ZSTD_CHECKSUM)
    assert cmpl["err_bit_offset"] == 8 * item["at"] and cmpl["consumed"] == item["at"]
    assert out == item["content"] and cmpl["produced"] == len(item["content"])
    # A format-3 compress job writes nothing.
    out, cmpl, _ = run_job(make_desc(**{**GOOD, "opcode": 1, "lanes": 1}), bytes(100))
    assert out == b"" and cmpl["err_code"] == ErrCode.UNSUPPORTED
