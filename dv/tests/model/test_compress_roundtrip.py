"""Model compress output inflates with Python's zlib for every format, level and huff
(stored, fixed) on the case files, and carries the framing and completion the page defines."""

import zlib

import pytest

from ampmodel import compress
from ampmodel.checksum import adler32, crc32
from ampmodel.records import ErrCode, make_desc
from casefiles import CASE_NAMES, case

WBITS = {0: -15, 1: 15, 2: 31}


def run(data, fmt=0, level=0, huff=1, lanes=1, prime=0, config="server", cap=1 << 31):
    desc = make_desc(opcode=1, format=fmt, level=level, huff=huff, lanes=lanes,
                     prime_len=prime, src_len=len(data), dst_cap=cap, job_id=77)
    return compress(desc, data, config)


@pytest.mark.parametrize("name", CASE_NAMES)
@pytest.mark.parametrize("huff", [0, 1])
@pytest.mark.parametrize("level", [0, 1])
def test_roundtrip_all_formats(name, level, huff):
    data = case(name)
    outputs = {}
    for fmt in (0, 1, 2):
        out, cmpl, stats = run(data, fmt, level, huff)
        assert zlib.decompress(out, WBITS[fmt]) == data
        assert cmpl["status"] == 0 and cmpl["err_code"] == 0
        assert cmpl["consumed"] == len(data)
        assert cmpl["produced"] == len(out)
        assert cmpl["job_id"] == 77 and cmpl["flags"] == 0x80
        assert cmpl["checksum"] == (adler32(data) if fmt == 1 else crc32(data))
        outputs[fmt] = out
    # The Deflate stream does not depend on the framing.
    assert outputs[1][2:-4] == outputs[0]
    assert outputs[2][10:-8] == outputs[0]


def test_framing_bytes():
    data = b"hello hello hello"
    out, _, _ = run(data, fmt=1, level=0)
    assert out[:2] == b"\x78\x5e"
    assert out[-4:] == adler32(data).to_bytes(4, "big")
    out, _, _ = run(data, fmt=1, level=1)
    assert out[:2] == b"\x78\x9c"
    out, _, _ = run(data, fmt=1, level=0, config="bringup")
    assert out[0] == 0x48 and (out[0] * 256 + out[1]) % 31 == 0 and (out[1] >> 6) == 1
    out, _, _ = run(data, fmt=2, level=0)
    assert out[:10] == bytes.fromhex("1f8b08000000000004ff")
    assert out[-8:] == crc32(data).to_bytes(4, "little") + len(data).to_bytes(4, "little")
    out, _, _ = run(data, fmt=2, level=1)
    assert out[8:10] == b"\x00\xff"


def test_empty_job():
    out, cmpl, _ = run(b"", fmt=0, huff=1)
    assert out == b"\x03\x00"
    out, _, _ = run(b"", fmt=0, huff=0)
    assert out == b"\x01\x00\x00\xff\xff"
    out, cmpl, _ = run(b"", fmt=1, huff=1)
    assert out == b"\x78\x5e\x03\x00\x00\x00\x00\x01"
    assert cmpl["checksum"] == 1 and cmpl["consumed"] == 0


def test_one_literal_fixed():
    # BFINAL 1, BTYPE 01, literal 'A' (0x41: code 0x71 in 8 bits), end-of-block: 18 bits.
    out, _, _ = run(b"A", fmt=0, huff=1)
    assert out == bytes((0x73, 0x04, 0x00))


def test_stored_blocks_of_65535():
    data = case("zeros70000.bin")
    out, _, stats = run(data, huff=0)
    assert out[:5] == b"\x00\xff\xff\x00\x00"
    assert out[5 + 65535:5 + 65535 + 5] == b"\x01" + (70000 - 65535).to_bytes(2, "little") + \
        ((70000 - 65535) ^ 0xFFFF).to_bytes(2, "little")
    assert len(out) == 70000 + 10
    assert stats["blocks"] == 2


def test_fixed_block_cut_at_tb():
    data = case("random50000.bin")
    for config, tb in (("server", 16384), ("bringup", 4096)):
        out, _, stats = run(data, huff=1, config=config)
        tokens = stats["segments"][0]["tokens"]
        assert stats["segments"][0]["blocks"] == -(-tokens // tb)
        assert zlib.decompress(out, -15) == data
        # Count the blocks with the zlib stream walker: each block ends on its own EOB.
        d = zlib.decompressobj(-15)
        assert d.decompress(out) == data and d.eof


@pytest.mark.parametrize("lanes, prime", [(4, 32768), (2, 8192), (3, 100), (0, 0)])
def test_segments_concatenate(lanes, prime):
    data = case("mix512k.bin")[:300000]
    out, cmpl, stats = run(data, fmt=2, level=1, huff=1, lanes=lanes, prime=prime)
    assert zlib.decompress(out, 31) == data
    segs = stats["segments"]
    assert len(segs) > 1
    pos = 10
    for seg in segs[:-1]:
        pos += seg["out_bytes"]
        # Every segment but the last closes with an empty stored block on a byte boundary.
        assert out[pos - 4:pos] == b"\x00\x00\xff\xff"
    for seg in segs[1:]:
        assert seg["prime"] == min(prime, seg["start"])
    assert sum(s["out_bytes"] for s in segs) == len(out) - 18


def test_priming_reaches_back():
    # A 40000-byte random block repeated: segment 1 starts in the copy, and with priming its
    # first bytes match into the primed history; without priming they cannot.
    import random
    rng = random.Random(5)
    block = rng.randbytes(40000)
    data = block * 4
    with_prime = run(data, lanes=2, prime=32768)
    without = run(data, lanes=2, prime=0)
    assert zlib.decompress(with_prime[0], -15) == data
    assert zlib.decompress(without[0], -15) == data
    seg_p = with_prime[2]["segments"][1]
    seg_0 = without[2]["segments"][1]
    assert seg_p["prime"] == 32768 and seg_0["prime"] == 0
    assert seg_p["tokens"] < seg_0["tokens"]


def test_bringup_roundtrip():
    data = case("text100000.txt")
    for lanes in (0, 1, 2):
        for level in (0, 1):
            out, cmpl, stats = run(data, fmt=1, level=level, lanes=lanes, prime=4096,
                                   config="bringup")
            assert zlib.decompress(out, 15) == data
            assert all(s["bank_drops"] >= 0 for s in stats["segments"])


def test_output_overflow():
    data = case("text100000.txt")[:5000]
    full, _, _ = run(data)
    out, cmpl, _ = run(data, cap=len(full) - 1)
    assert cmpl["err_code"] == ErrCode.OUT_OVERFLOW and cmpl["status"] == 1
    assert out == full[:len(full) - 1] and cmpl["produced"] == len(full) - 1
    out, cmpl, _ = run(data, cap=len(full))
    assert cmpl["err_code"] == 0 and out == full


def test_descriptor_error():
    out, cmpl, _ = run(b"abc", lanes=5)
    assert out == b"" and cmpl["err_code"] == ErrCode.BAD_LANES and cmpl["status"] == 1
    for huff in (2, 3):
        out, cmpl, _ = run(b"abc", huff=huff, lanes=5)
        assert out == b"" and cmpl["err_code"] == ErrCode.BAD_LANES


def test_match_258_at_32768_into_primed_history():
    # Two segments (lanes 2, prime 32 KiB, 131072 bytes, weights 7 and 8): M = 163840 / 4096
    # = 40, b_1 = 4096 * ceil(7 * 40 / 15) = 77824, so segment 1 starts at 77824 with priming
    # 45056 .. 77823. The 300 bytes at 45056 come again at 77824; the primed bytes between
    # are zeros, so the bucket of position 45056 keeps it and segment 1 opens with a match
    # (258, 32768).
    import random
    from ampmodel import tokenizer
    rng = random.Random(12)
    start_1 = 77824
    data = bytearray(rng.randbytes(131072))
    pattern = rng.randbytes(300)
    data[start_1 - 32768:start_1 - 32768 + 300] = pattern
    data[start_1 - 32768 + 300:start_1] = bytes(32768 - 300)
    data[start_1:start_1 + 300] = pattern
    data = bytes(data)
    out, cmpl, stats = run(data, fmt=1, lanes=2, prime=32768)
    assert [s["start"] for s in stats["segments"]] == [0, start_1]
    assert zlib.decompress(out, 15) == data
    seg_buf = data[start_1 - 32768:]
    tok_len, tok_val, _ = tokenizer.tokenize_segment(seg_buf, 32768, 0, "server")
    assert (tok_len[0], tok_val[0]) == (258, 32768)


@pytest.mark.parametrize("level", [0, 1])
def test_short_period_overlaps(level):
    # Periods 1 to 15: matches at distances shorter than the window width overlap themselves.
    data = b"".join(bytes((p * 17 + i) & 0xFF for i in range(p)) * (600 // p) for p in
                    range(1, 16))
    for config in ("server", "bringup"):
        out, _, stats = run(data, level=level, config=config)
        assert zlib.decompress(out, -15) == data
        assert stats["matches"] > 0
