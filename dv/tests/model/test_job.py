"""Whole jobs: descriptor checks, nop, compress and decompress with completion fields."""

import zlib

import pytest

from ampmodel.checksum import adler32, crc32
from ampmodel.job import run_job
from ampmodel.records import ErrCode, make_desc, pack_cmpl, unpack_cmpl


def test_nop():
    out, cmpl, _ = run_job(make_desc(opcode=0, cmpl_addr=0x40, job_id=3), b"", queue=5)
    assert out == b"" and cmpl["status"] == 0 and cmpl["job_id"] == 3 and cmpl["queue"] == 5
    assert unpack_cmpl(pack_cmpl(cmpl)) == cmpl


def test_decompress_job():
    data = b"decompress me " * 50
    stream = zlib.compress(data, 6)
    desc = make_desc(opcode=2, format=1, src_len=len(stream) + 3, dst_cap=4096, job_id=9)
    out, cmpl, stats = run_job(desc, stream + b"xyz")
    assert out == data
    assert cmpl["consumed"] == len(stream) and cmpl["produced"] == len(data)
    assert cmpl["checksum"] == adler32(data) and cmpl["err_code"] == 0
    # Capacity short by one: the last symbol would pass it.
    desc = make_desc(opcode=2, format=1, src_len=len(stream), dst_cap=len(data) - 1)
    out, cmpl, _ = run_job(desc, stream)
    assert cmpl["err_code"] == ErrCode.OUT_OVERFLOW and cmpl["status"] == 1
    assert out == data[:-1] and cmpl["produced"] == len(data) - 1
    assert cmpl["checksum"] == adler32(data[:-1])


def test_compress_job_and_checks():
    data = b"compress me " * 40
    desc = make_desc(opcode=1, format=2, level=1, huff=1, lanes=1, src_len=len(data),
                     dst_cap=4096)
    out, cmpl, _ = run_job(desc, data)
    assert zlib.decompress(out, 31) == data and cmpl["checksum"] == crc32(data)
    _, cmpl, _ = run_job(make_desc(opcode=2, format=0, src_len=0), b"")
    assert cmpl["err_code"] == ErrCode.BAD_LENGTH
    _, cmpl, _ = run_job(make_desc(opcode=5), b"")
    assert cmpl["err_code"] == ErrCode.BAD_OPCODE
    # A stateful job needs the model's state of its stream.
    with pytest.raises(ValueError):
        run_job(make_desc(opcode=2, format=0, src_len=1, flags=1, ctx_addr=0x40), b"\x03")
