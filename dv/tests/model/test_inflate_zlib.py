"""The model's inflate equals zlib on zlib's own streams: levels 0 to 9, strategies default,
filtered, Huffman-only, RLE and fixed, raw, zlib and gzip framing."""

import zlib

import pytest

from ampmodel.checksum import adler32, crc32
from ampmodel.inflate import inflate
from casefiles import case

STRATEGIES = {
    "default": zlib.Z_DEFAULT_STRATEGY,
    "filtered": zlib.Z_FILTERED,
    "huffman_only": zlib.Z_HUFFMAN_ONLY,
    "rle": zlib.Z_RLE,
    "fixed": zlib.Z_FIXED,
}
FORMATS = {0: -15, 1: 15, 2: 31}


def sample():
    mix = case("mix512k.bin")
    return mix[100000:112000] + case("text100000.txt")[:8000] + bytes(300) + mix[:2000]


@pytest.mark.parametrize("strategy", STRATEGIES)
def test_zlib_streams(strategy):
    data = sample()
    for level in range(10):
        for fmt, wbits in FORMATS.items():
            comp = zlib.compressobj(level, zlib.DEFLATED, wbits, 8, STRATEGIES[strategy])
            stream = comp.compress(data) + comp.flush()
            res = inflate(stream + b"\x00trailing", fmt)
            assert res["err_code"] == 0, (level, fmt, hex(res["err_code"]))
            assert res["output"] == data
            assert res["produced"] == len(data)
            # Bytes after the end of the stream are not consumed.
            assert res["consumed"] == len(stream)
            assert res["checksum"] == (adler32(data) if fmt == 1 else crc32(data))


@pytest.mark.parametrize("name", ["empty.bin", "one_byte.bin", "zeros70000.bin",
                                  "random50000.bin"])
def test_zlib_streams_cases(name):
    data = case(name)
    for level in (0, 1, 6, 9):
        for fmt, wbits in FORMATS.items():
            comp = zlib.compressobj(level, zlib.DEFLATED, wbits)
            stream = comp.compress(data) + comp.flush()
            res = inflate(stream, fmt)
            assert res["err_code"] == 0 and res["output"] == data
            assert res["consumed"] == len(stream)


def test_zlib_flush_points_and_small_windows():
    data = sample()
    for wbits in (9, 12, 15):
        comp = zlib.compressobj(6, zlib.DEFLATED, -wbits)
        parts = []
        for i in range(0, len(data), 3000):
            parts.append(comp.compress(data[i:i + 3000]))
            parts.append(comp.flush(zlib.Z_SYNC_FLUSH if i % 6000 else zlib.Z_FULL_FLUSH))
        parts.append(comp.flush())
        stream = b"".join(parts)
        res = inflate(stream, 0)
        assert res["err_code"] == 0 and res["output"] == data


def test_long_distance_and_overlap():
    # Matches at distance 32768 and overlapping copies at distances 1 to 15.
    import random
    rng = random.Random(9)
    block = rng.randbytes(32768)
    pieces = [block, block[:300]]
    for dist in range(1, 16):
        pieces.append(bytes(range(dist)) * (300 // dist + 1))
    data = b"".join(pieces)
    for strategy in (zlib.Z_DEFAULT_STRATEGY, zlib.Z_RLE):
        comp = zlib.compressobj(9, zlib.DEFLATED, -15, 9, strategy)
        stream = comp.compress(data) + comp.flush()
        res = inflate(stream, 0)
        assert res["err_code"] == 0 and res["output"] == data
