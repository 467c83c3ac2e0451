"""The model's performance-counter counts (ampmodel.perf) against the bins of PERF_SEL
(doc/registers.rst) and against counts taken independently: the token lists' own sums, the
blocks found by walking the output stream, and streams written by Python's zlib whose
structure is known."""

import random
import zlib

import pytest

from ampmodel import perf
from ampmodel.config import get_config
from ampmodel.records import Format, Huff, Level, Opcode
import cmp_inputs

# PERF_SEL.SUB of MATCH_LEN_BIN, as doc/registers.rst lists the bins: (first, last, sub).
MATCH_BINS = ((3, 3, 0), (4, 4, 1), (5, 8, 2), (9, 16, 3), (17, 32, 4), (33, 64, 5),
              (65, 128, 6), (129, 258, 7))
# AXI_RD_LAT_BIN: (cycles, bin) at every bin edge.
LAT_EDGES = ((0, 0), (63, 0), (64, 1), (127, 1), (128, 2), (200, 2), (255, 2), (256, 3),
             (511, 3), (512, 4), (1023, 4), (1024, 5), (2047, 5), (2048, 6), (4095, 6),
             (4096, 7), (100000, 7))


def _mixed(size: int, seed: int) -> bytes:
    rng = random.Random(seed)
    words = [b"alpha", b"beta", b"gamma", b"delta", b"epsilon", b"zeta", b"theta "]
    out = bytearray()
    while len(out) < size:
        if rng.random() < 0.7:
            out += rng.choice(words) + b" "
        else:
            out += bytes(rng.randrange(256) for _ in range(rng.randrange(1, 40)))
    return bytes(out[:size])


def _desc(data, huff, level=Level.FAST, fmt=Format.RAW, lanes=1, prime=0):
    return {"opcode": Opcode.COMPRESS, "format": fmt, "huff": huff, "level": level,
            "lanes": lanes, "prime_len": prime, "src_len": len(data),
            "dst_cap": 2 * len(data) + 4096}


def test_length_bins():
    for first, last, sub in MATCH_BINS:
        for length in range(first, last + 1):
            assert perf.length_bin(length) == sub, length
    for bad in (0, 2, 259):
        with pytest.raises(ValueError):
            perf.length_bin(bad)


def test_latency_bins():
    for cycles, want in LAT_EDGES:
        assert perf.latency_bin(cycles) == want, cycles


@pytest.mark.parametrize("config", ("server", "bringup"))
@pytest.mark.parametrize("huff", (Huff.STORED, Huff.FIXED, Huff.DYNAMIC, Huff.AUTO))
@pytest.mark.parametrize("level", (Level.FAST, Level.DEFAULT))
def test_compress_counts_consistent(config, huff, level):
    """Token counts add up to the source, the bins to the matches, and the blocks by coding
    equal the blocks found by walking the output stream; symbols decoded equal the tokens
    plus one end-of-block code per Huffman block."""
    data = _mixed(9000, 5) + cmp_inputs.make_input("text:4K", get_config("server"))
    res = perf.compress_counts(_desc(data, huff, level), data, config)
    total = res["total"]
    assert res["record"]["err_code"] == 0
    assert len(res["segments"]) == 1
    assert total[("CMP_BYTES_IN", 0)] == len(data)
    assert total[("CMP_BYTES_OUT", 0)] == len(res["output"]) == res["record"]["produced"]
    walk = perf.decode_counts(res["output"], Format.RAW)
    assert walk["err_code"] == 0 and walk["produced"] == len(data)
    assert total[("BLOCKS_STORED", 0)] == walk["stored"]
    assert total[("BLOCKS_FIXED", 0)] == walk["fixed"]
    assert total[("BLOCKS_DYNAMIC", 0)] == walk["dynamic"]
    lits = total[("TOKENS_LIT", 0)]
    matches = total[("TOKENS_MATCH", 0)]
    bins = sum(total[("MATCH_LEN_BIN", s)] for s in range(8))
    assert bins == matches
    huffman_blocks = walk["fixed"] + walk["dynamic"]
    if huff == Huff.STORED:
        assert lits == matches == 0
    else:
        # The input compresses: auto codes no token block as stored, so every token is a
        # decoded symbol.
        assert walk["stored"] == 0
        assert lits + matches + huffman_blocks == walk["symbols"]
        assert matches > 0 and lits > 0
    if huff == Huff.FIXED:
        assert walk["stored"] == walk["dynamic"] == 0
    if huff == Huff.DYNAMIC:
        assert walk["stored"] == walk["fixed"] == 0


def test_match_bins_exact():
    """A run of one byte value gives matches of 258 and a known tail: bins hold exactly the
    lengths the token list holds, counted one by one here."""
    from ampmodel.tokenizer import tokenize_segment
    data = b"x" * 5000 + _mixed(3000, 9)
    cfg = get_config("server")
    tok_len, _, _ = tokenize_segment(data, 0, 0, cfg)
    want = [0] * 8
    for n in tok_len:
        if n:
            want[next(s for f, l, s in MATCH_BINS if f <= n <= l)] += 1
    total = perf.compress_counts(_desc(data, Huff.FIXED), data, cfg)["total"]
    assert [total[("MATCH_LEN_BIN", s)] for s in range(8)] == want
    assert want[7] >= 19


def test_framing_bytes_in_total():
    """zlib and gzip: the job's CMP_BYTES_OUT is every byte written, header and trailer
    included; the segment's count is its Deflate bytes."""
    data = cmp_inputs.make_input("text:4K", get_config("server"))
    for fmt, framing in ((Format.ZLIB, 2 + 4), (Format.GZIP, 10 + 8)):
        res = perf.compress_counts(_desc(data, Huff.FIXED, fmt=fmt), data)
        assert res["total"][("CMP_BYTES_OUT", 0)] == len(res["output"])
        assert res["segments"][0][("CMP_BYTES_OUT", 0)] == len(res["output"]) - framing


def test_multi_segment_counts():
    """A job split over lanes: segment counts add up to the job total, the priming bytes are
    not counted as input, and every segment but the last ends in an empty stored block."""
    cfg = get_config("server")
    data = _mixed(140000, 3)
    res = perf.compress_counts(_desc(data, Huff.FIXED, lanes=4, prime=1024), data, cfg)
    segs = res["segments"]
    assert len(segs) == 3
    assert sum(s[("CMP_BYTES_IN", 0)] for s in segs) == len(data)
    for key in (("TOKENS_LIT", 0), ("TOKENS_MATCH", 0), ("BLOCKS_FIXED", 0)):
        assert sum(s[key] for s in segs) == res["total"][key]
    assert res["total"][("BLOCKS_STORED", 0)] == len(segs) - 1
    walk = perf.decode_counts(res["output"])
    assert walk["stored"] == len(segs) - 1


def test_inflate_counts_huffman_only():
    """zlib's Huffman-only strategy writes literals only: one dynamic block whose symbols are
    the bytes plus the end-of-block code."""
    data = _mixed(1500, 7)
    comp = zlib.compressobj(6, zlib.DEFLATED, -15, 9, zlib.Z_HUFFMAN_ONLY)
    stream = comp.compress(data) + comp.flush()
    counts = perf.inflate_counts(stream, Format.RAW)
    assert counts[("INF_BYTES_OUT", 0)] == len(data)
    assert counts[("INF_BYTES_IN", 0)] == len(stream)
    assert counts[("INF_SYMBOLS", 0)] == len(data) + 1
    assert counts[("INF_BLOCKS", 0)] == 1


def test_inflate_counts_stored_and_framing():
    """zlib level 0 writes stored blocks only (no symbols); the zlib and gzip framing bytes
    are consumed input; a full flush adds an empty stored block."""
    data = _mixed(3000, 8)
    for wbits, fmt in ((15, Format.ZLIB), (31, Format.GZIP)):
        comp = zlib.compressobj(0, zlib.DEFLATED, wbits)
        stream = comp.compress(data[:1000]) + comp.flush(zlib.Z_FULL_FLUSH)
        stream += comp.compress(data[1000:]) + comp.flush()
        counts = perf.inflate_counts(stream, fmt)
        walk = perf.decode_counts(stream, fmt)
        assert counts[("INF_BYTES_IN", 0)] == len(stream)
        assert counts[("INF_BYTES_OUT", 0)] == len(data)
        assert counts[("INF_SYMBOLS", 0)] == 0
        assert walk["stored"] == walk["blocks"] == counts[("INF_BLOCKS", 0)] >= 3


def test_inflate_counts_reject_bad_stream():
    with pytest.raises(ValueError):
        perf.inflate_counts(b"\x07\x00", Format.RAW)


def test_queue_counts():
    ok = {"status": 0}
    bad = {"status": 1}
    counts = perf.queue_counts([ok, bad, ok], doorbells=2)
    assert counts[("DOORBELLS", 0)] == 2
    assert counts[("JOBS_DONE", 0)] == 3
    assert counts[("JOB_ERRORS", 0)] == 1


@pytest.mark.parametrize("strategy", ("default", "fixed"))
def test_inflate_symbols_against_own_decoder(strategy):
    """INF_SYMBOLS against the symbol count of gen_inf_cases' own decoder, which leaves out
    the end-of-block codes: one more per Huffman block."""
    import gen_inf_cases
    data = _mixed(20000, 11)
    stream = gen_inf_cases.zlib_stream(data, 6, strategy, "zlib")
    counts = perf.inflate_counts(stream, Format.ZLIB)
    walk = perf.decode_counts(stream, Format.ZLIB)
    assert walk["fixed"] + walk["dynamic"] >= 1
    assert counts[("INF_SYMBOLS", 0)] == (gen_inf_cases.symbols_of(stream, "zlib")
                                          + walk["fixed"] + walk["dynamic"])
    if strategy == "fixed":
        assert walk["dynamic"] == 0 and walk["fixed"] >= 1
