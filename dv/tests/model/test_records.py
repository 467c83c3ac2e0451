"""Descriptor and completion record layouts and the descriptor checks (doc/descriptors.rst)."""

import struct

import pytest

from ampmodel import records
from ampmodel.records import ErrCode, make_desc, pack_desc, unpack_desc, validate_desc


def test_descriptor_offsets():
    desc = make_desc(opcode=1, format=2, level=1, huff=3, lanes=4, flags=0x09, prime_len=0x8000,
                     src_addr=0x40_0000_0000, src_len=524288, dst_cap=589824,
                     dst_addr=0x40_2000_0000, cmpl_addr=0x40_3000_0040, ctx_addr=0x1234_5640,
                     job_id=0x2A, gather_count=7)
    raw = pack_desc(desc)
    assert len(raw) == 64
    assert raw[0:6] == bytes((1, 2, 1, 3, 4, 0x09))
    assert raw[6:8] == b"\x00\x80"
    assert raw[8:16] == (0x40_0000_0000).to_bytes(8, "little")
    assert raw[16:20] == (524288).to_bytes(4, "little")
    assert raw[20:24] == (589824).to_bytes(4, "little")
    assert raw[24:32] == (0x40_2000_0000).to_bytes(8, "little")
    assert raw[32:40] == (0x40_3000_0040).to_bytes(8, "little")
    assert raw[40:48] == (0x1234_5640).to_bytes(8, "little")
    assert raw[48:52] == b"\x2a\x00\x00\x00"
    assert raw[52:54] == b"\x07\x00"
    assert raw[54:64] == bytes(10)
    back = unpack_desc(raw)
    for key, value in desc.items():
        assert back[key] == value, key


def test_completion_offsets():
    fields = {"status": 1, "err_code": 0x30, "queue": 9, "job_id": 0xDEADBEEF,
              "consumed": 37011, "produced": 131072, "checksum": 0xCBF43926,
              "err_bit_offset": 12345, "start_stamp": 100, "end_stamp": 2000}
    raw = records.pack_cmpl(fields)
    assert len(raw) == 32
    assert raw[0:4] == bytes((1, 0x30, 9, 0x80))
    assert struct.unpack("<7I", raw[4:32]) == (0xDEADBEEF, 37011, 131072, 0xCBF43926, 12345,
                                               100, 2000)
    assert records.unpack_cmpl(raw) == {**fields, "flags": 0x80}


def test_error_code_values():
    # Values of the error table, typed in from the specification.
    expect = {"BAD_OPCODE": 1, "BAD_FORMAT": 2, "BAD_LEVEL": 3, "BAD_HUFF": 4, "BAD_LANES": 5,
              "BAD_PRIME": 6, "BAD_LENGTH": 7, "BAD_ADDR": 8, "BAD_FLAGS": 9,
              "UNSUPPORTED": 0x0A, "RD_SLVERR": 0x10, "RD_DECERR": 0x11, "WR_SLVERR": 0x12,
              "WR_DECERR": 0x13, "GATHER_LIST": 0x14, "ABORTED": 0x18, "OUT_OVERFLOW": 0x19,
              "HDR_CHECK": 0x20,
              "HDR_METHOD": 0x21, "HDR_WINDOW": 0x22, "HDR_FLAGS": 0x23, "HDR_CRC": 0x24,
              "HDR_DICT": 0x25, "BLOCK_TYPE": 0x26, "STORED_LEN": 0x27, "TOO_MANY_SYMS": 0x28,
              "CL_SET": 0x29, "BL_REPEAT": 0x2A, "MISSING_EOB": 0x2B, "LITLEN_SET": 0x2C,
              "DIST_SET": 0x2D, "LITLEN_CODE": 0x2E, "DIST_CODE": 0x2F, "DIST_TOO_FAR": 0x30,
              "DATA_CHECK": 0x31, "LENGTH_CHECK": 0x32, "INPUT_END": 0x33,
              "CTX_INVALID": 0x34, "ZSTD_MAGIC": 0x40, "ZSTD_RESERVED": 0x41,
              "ZSTD_WINDOW": 0x42, "ZSTD_DICT": 0x43, "ZSTD_BLOCK_TYPE": 0x44,
              "ZSTD_BLOCK_SIZE": 0x45, "ZSTD_LITERALS": 0x46, "ZSTD_HUF_TREE": 0x47,
              "ZSTD_HUF_STREAM": 0x48, "ZSTD_TREELESS": 0x49, "ZSTD_FSE_TABLE": 0x4A,
              "ZSTD_SEQ_HEADER": 0x4B, "ZSTD_SEQ_STREAM": 0x4C, "ZSTD_LIT_OVERRUN": 0x4D,
              "ZSTD_OFFSET": 0x4E, "ZSTD_BLOCK_OUTPUT": 0x4F, "ZSTD_CHECKSUM": 0x50,
              "ZSTD_CONTENT_SIZE": 0x51, "ZSTD_HISTORY": 0x52, "LZ4_OFFSET": 0x60,
              "LZ4_HISTORY": 0x61}
    for name, value in expect.items():
        assert ErrCode[name] == value
        assert records.SV_ERR_NAME[value].startswith("Err")
    assert len(ErrCode) == len(expect) + 1


GOOD_CMP = dict(opcode=1, format=1, level=1, huff=1, lanes=1, prime_len=0, src_len=100,
                dst_cap=200, src_addr=0x1000, dst_addr=0x2000, cmpl_addr=0x3000)


@pytest.mark.parametrize("change, code", [
    ({}, 0),
    ({"opcode": 3}, ErrCode.BAD_OPCODE),
    ({"opcode": 3, "format": 9}, ErrCode.BAD_OPCODE),
    ({"format": 5}, ErrCode.BAD_FORMAT),
    ({"format": 5, "level": 2}, ErrCode.BAD_FORMAT),
    ({"format": 4}, ErrCode.UNSUPPORTED),
    ({"format": 4, "level": 2}, ErrCode.BAD_LEVEL),
    ({"format": 3}, ErrCode.UNSUPPORTED),
    ({"format": 3, "level": 2}, ErrCode.BAD_LEVEL),
    ({"level": 2}, ErrCode.BAD_LEVEL),
    ({"level": 2, "huff": 4}, ErrCode.BAD_LEVEL),
    ({"huff": 4}, ErrCode.BAD_HUFF),
    ({"huff": 4, "lanes": 5}, ErrCode.BAD_HUFF),
    ({"lanes": 5}, ErrCode.BAD_LANES),
    ({"lanes": 4}, 0),
    ({"lanes": 0}, 0),
    ({"prime_len": 32769}, ErrCode.BAD_PRIME),
    ({"prime_len": 32768}, 0),
    ({"prime_len": 32769, "src_len": 1 << 29}, ErrCode.BAD_PRIME),
    ({"src_len": 1 << 29}, ErrCode.BAD_LENGTH),
    ({"src_len": (1 << 29) - 1}, 0),
    ({"src_len": 0}, 0),
    ({"src_addr": 1 << 48}, ErrCode.BAD_ADDR),
    ({"dst_addr": 1 << 63}, ErrCode.BAD_ADDR),
    ({"cmpl_addr": 0x3010}, ErrCode.BAD_ADDR),
    ({"cmpl_addr": 0x3020}, 0),
    ({"ctx_addr": 0x20}, 0),
    # Compress has no stateful mode: first or last alone is UNSUPPORTED (after the ctx_addr
    # check of a job with one of first, middle and last).
    ({"ctx_addr": 0x20, "flags": 1}, ErrCode.BAD_ADDR),
    ({"ctx_addr": 0x40, "flags": 2}, ErrCode.UNSUPPORTED),
    ({"ctx_addr": 0x20, "flags": 3}, 0),
    ({"flags": 0x10}, ErrCode.BAD_FLAGS),
    ({"flags": 0x20}, ErrCode.BAD_FLAGS),
    ({"flags": 0x10, "cmpl_addr": 0x3001}, ErrCode.BAD_ADDR),
    ({"reserved": b"\x00" * 9 + b"\x01"}, ErrCode.BAD_FLAGS),
])
def test_compress_checks(change, code):
    desc = make_desc(**{**GOOD_CMP, **change})
    assert validate_desc(desc, "server") == code


def test_decompress_checks():
    good = dict(GOOD_CMP, opcode=2, level=7, huff=9, lanes=200, prime_len=65535)
    # Compress-only fields are not checked for a decompress job.
    assert validate_desc(make_desc(**good)) == 0
    assert validate_desc(make_desc(**{**good, "src_len": 0})) == ErrCode.BAD_LENGTH
    assert validate_desc(make_desc(**{**good, "format": 5})) == ErrCode.BAD_FORMAT
    assert validate_desc(make_desc(**{**good, "format": 4})) == 0
    assert validate_desc(make_desc(**{**good, "format": 3})) == 0


# The middle bit with first or last is BAD_FLAGS, also when ctx_addr would fail the
# ctx_addr check of a job with exactly one of first, last and middle (BAD_ADDR comes first in
# the table, but that check does not apply to these flag combinations).
BAD_CTX = (1 << 63 | 0x1000, 0x1020)
MIDDLE_PAIRS = (0x11, 0x12, 0x13)


@pytest.mark.parametrize("opcode", (1, 2))
@pytest.mark.parametrize("flags", MIDDLE_PAIRS)
@pytest.mark.parametrize("ctx", BAD_CTX)
def test_middle_pair_bad_ctx(opcode, flags, ctx):
    desc = make_desc(**{**GOOD_CMP, "opcode": opcode, "flags": flags, "ctx_addr": ctx})
    assert validate_desc(desc, "server") == ErrCode.BAD_FLAGS
    assert validate_desc(desc, "bringup") == ErrCode.BAD_FLAGS


@pytest.mark.parametrize("ctx", BAD_CTX)
def test_ctx_addr_checked_for_one_flag(ctx):
    """ctx_addr's alignment and bits 63..48 count for exactly one of first, last and middle;
    a stateless job (none, or first and last) does not use ctx_addr."""
    dec = dict(GOOD_CMP, opcode=2, ctx_addr=ctx)
    for flags in (0x01, 0x02, 0x10):
        assert validate_desc(make_desc(**{**dec, "flags": flags})) == ErrCode.BAD_ADDR
    assert validate_desc(make_desc(**{**GOOD_CMP, "flags": 0x01, "ctx_addr": ctx})) \
        == ErrCode.BAD_ADDR
    for flags in (0x00, 0x03):
        assert validate_desc(make_desc(**{**dec, "flags": flags})) == 0
        assert validate_desc(make_desc(**{**GOOD_CMP, "flags": flags, "ctx_addr": ctx})) == 0


def test_bringup_limits():
    assert validate_desc(make_desc(**{**GOOD_CMP, "lanes": 3}), "bringup") == ErrCode.BAD_LANES
    assert validate_desc(make_desc(**{**GOOD_CMP, "lanes": 2}), "bringup") == 0
    assert validate_desc(make_desc(**{**GOOD_CMP, "prime_len": 4097}),
                         "bringup") == ErrCode.BAD_PRIME
    assert validate_desc(make_desc(**{**GOOD_CMP, "prime_len": 4096}), "bringup") == 0


def test_nop_and_unsupported():
    assert validate_desc(make_desc(opcode=0, cmpl_addr=0x40, job_id=5, format=200)) == 0
    assert validate_desc(make_desc(opcode=0, cmpl_addr=0x48)) == ErrCode.BAD_ADDR
    assert validate_desc(make_desc(opcode=0, flags=0x80)) == ErrCode.BAD_FLAGS
    desc = make_desc(**{**GOOD_CMP, "huff": 2})
    assert validate_desc(desc, unsupported=lambda d: d["huff"] >= 2) == ErrCode.UNSUPPORTED
    assert validate_desc(make_desc(**{**desc, "lanes": 9}),
                         unsupported=lambda d: True) == ErrCode.BAD_LANES


def test_token_packing():
    assert records.TOK_W == 26
    assert records.pack_tok(0, 0x41) == 0x41 << 16
    assert records.pack_tok(258, 32768) == (1 << 25) | (258 << 16) | 32768
    for tok in ((0, 0), (0, 255), (3, 1), (258, 32768), (17, 4097)):
        assert records.unpack_tok(records.pack_tok(*tok)) == tok


def test_configurations():
    from ampmodel.config import BRINGUP, SERVER
    assert (SERVER.W, SERVER.NB, SERVER.HE, SERVER.WIN, SERVER.TB) == (8, 16, 4096, 32768, 16384)
    assert (BRINGUP.W, BRINGUP.NB, BRINGUP.HE, BRINGUP.WIN, BRINGUP.TB) == (4, 4, 512, 4096, 4096)
    assert (SERVER.num_cmp_lanes, SERVER.num_inf_lanes, SERVER.num_queues) == (4, 2, 64)
    assert (BRINGUP.num_cmp_lanes, BRINGUP.num_inf_lanes, BRINGUP.num_queues) == (2, 1, 4)
    assert (SERVER.axi_data_w, BRINGUP.axi_data_w) == (256, 128)
    assert (SERVER.max_rd_outstanding, SERVER.max_wr_outstanding) == (64, 32)
    assert (BRINGUP.max_rd_outstanding, BRINGUP.max_wr_outstanding) == (8, 4)
    assert (SERVER.num_perf_counters, BRINGUP.num_perf_counters) == (48, 8)
    assert (SERVER.trace_entries, BRINGUP.trace_entries) == (512, 256)
    # Read: descriptors, feeders, inflate lanes, re-reads, mover; write: records, encoders,
    # inflate lanes, mover, job trace ring.
    assert SERVER.num_rd_requesters == 12 and BRINGUP.num_wr_requesters == 6
    assert SERVER.inflate_hist_bytes == BRINGUP.inflate_hist_bytes == 32768
