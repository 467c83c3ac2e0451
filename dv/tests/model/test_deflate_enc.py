"""Block encoder pieces: canonical codes, code-length run-length coding and dynamic blocks
written from given code lengths (Deflate spec., sections 3.2.2 and 3.2.7), checked with zlib."""

import heapq
import random
import zlib

import pytest

from ampmodel import deflate_enc, tokenizer
from ampmodel.bitwriter import BitWriter
from casefiles import case


def test_canonical_codes_rfc_example():
    # Deflate spec., section 3.2.2: lengths (3, 3, 3, 3, 3, 2, 4, 4) for A..H.
    codes = deflate_enc.canonical_codes([3, 3, 3, 3, 3, 2, 4, 4])
    assert codes == [0b010, 0b011, 0b100, 0b101, 0b110, 0b00, 0b1110, 0b1111]
    with pytest.raises(ValueError):
        deflate_enc.canonical_codes([1, 1, 1])


def test_fixed_code_lengths():
    assert deflate_enc.FIXED_LITLEN_LENS[143] == 8 and deflate_enc.FIXED_LITLEN_LENS[144] == 9
    assert deflate_enc.FIXED_LITLEN_LENS[279] == 7 and deflate_enc.FIXED_LITLEN_LENS[280] == 8
    codes = deflate_enc.canonical_codes(deflate_enc.FIXED_LITLEN_LENS)
    assert codes[0] == 0b00110000 and codes[144] == 0b110010000
    assert codes[256] == 0 and codes[280] == 0b11000000


def test_length_and_distance_codes():
    assert deflate_enc.length_code(3) == (257, 0, 0)
    assert deflate_enc.length_code(11) == (265, 0, 1)
    assert deflate_enc.length_code(257) == (284, 30, 5)
    assert deflate_enc.length_code(258) == (285, 0, 0)
    assert deflate_enc.dist_code(1) == (0, 0, 0)
    assert deflate_enc.dist_code(5) == (4, 0, 1)
    assert deflate_enc.dist_code(32768) == (29, 8191, 13)


def rle_expand(rle):
    out = []
    for sym, extra in rle:
        if sym < 16:
            out.append(sym)
        elif sym == 16:
            out.extend([out[-1]] * (3 + extra))
        elif sym == 17:
            out.extend([0] * (3 + extra))
        else:
            out.extend([0] * (11 + extra))
    return out


def test_rle_round_trip():
    rng = random.Random(3)
    for _ in range(200):
        seq = []
        while len(seq) < 316:
            seq.extend([rng.choice((0, 0, 0, 8, 9, 4))] * rng.randrange(1, 160))
        seq = seq[:rng.randrange(1, 317)]
        rle = deflate_enc.rle_code_lengths(seq)
        assert rle_expand(rle) == seq
        for sym, extra in rle:
            assert 0 <= sym <= 18
            if sym == 16:
                assert 0 <= extra <= 3
            elif sym == 17:
                assert 0 <= extra <= 7
            elif sym == 18:
                assert 0 <= extra <= 127


def huffman_lengths(freqs, limit):
    """Test-side Huffman code lengths (heap merge); symbols with frequency 0 get 0."""
    used = [(f, i) for i, f in enumerate(freqs) if f]
    if len(used) == 1:
        lengths = [0] * len(freqs)
        lengths[used[0][1]] = 1
        return lengths
    heap = [(f, i, (i,)) for f, i in used]
    heapq.heapify(heap)
    depth = [0] * len(freqs)
    tie = len(freqs)
    while len(heap) > 1:
        fa, _, a = heapq.heappop(heap)
        fb, _, b = heapq.heappop(heap)
        for sym in a + b:
            depth[sym] += 1
        heapq.heappush(heap, (fa + fb, tie, a + b))
        tie += 1
    if max(depth) > limit:
        raise AssertionError("test input needs a length-limited code")
    return depth


def test_dynamic_block_complete_code_lengths():
    # A complete code over 286 literal/length symbols (226 of 8 bits, 60 of 9) and over 30
    # distance codes (2 of 4 bits, 28 of 5), and a complete code-length code.
    litlen = [8] * 226 + [9] * 60
    dist = [4] * 2 + [5] * 28
    cl = [4] * 13 + [5] * 6
    buf = case("text100000.txt")[:20000]
    tok_len, tok_val, _ = tokenizer.tokenize_segment(buf, 0, 1, "server")
    bw = BitWriter()
    deflate_enc.write_dynamic_block(bw, tok_len, tok_val, litlen, dist, cl, final=True)
    assert zlib.decompress(bw.getvalue(), -15) == buf


def test_dynamic_block_from_frequencies():
    buf = case("mix512k.bin")[:60000]
    tok_len, tok_val, _ = tokenizer.tokenize_segment(buf, 0, 0, "server")
    lit_freq = [0] * 286
    dist_freq = [0] * 30
    for length, val in zip(tok_len, tok_val):
        if length:
            lit_freq[deflate_enc.length_code(length)[0]] += 1
            dist_freq[deflate_enc.dist_code(val)[0]] += 1
        else:
            lit_freq[val] += 1
    lit_freq[256] = 1
    litlen = huffman_lengths(lit_freq, 15)
    dist = huffman_lengths(dist_freq, 15)
    hlit, hdist = deflate_enc.dynamic_counts(litlen, dist)
    rle = deflate_enc.rle_code_lengths(litlen[:hlit] + dist[:hdist])
    cl_freq = [0] * 19
    for sym, _ in rle:
        cl_freq[sym] += 1
    cl = huffman_lengths(cl_freq, 7)
    bw = BitWriter()
    half = len(tok_len) // 2
    deflate_enc.write_dynamic_block(bw, tok_len[:half], tok_val[:half], litlen, dist, cl, False)
    deflate_enc.write_fixed_block(bw, tok_len[half:], tok_val[half:], final=True)
    out = bw.getvalue()
    assert zlib.decompress(out, -15) == buf
    fixed = BitWriter()
    deflate_enc.write_fixed_block(fixed, tok_len, tok_val, final=True)
    assert zlib.decompress(fixed.getvalue(), -15) == buf


def test_single_distance_code():
    # Only literals and one match distance: a distance code of one length-1 code.
    buf = b"abcdefgh" * 4
    tok_len = [0] * 8 + [24]
    tok_val = list(buf[:8]) + [8]
    litlen = [0] * 286
    for sym in list(buf[:8]) + [256, deflate_enc.length_code(24)[0]]:
        litlen[sym] = 1
    litlen = huffman_lengths([1 if n else 0 for n in litlen], 15)
    dist = [0] * 30
    dist[deflate_enc.dist_code(8)[0]] = 1
    bw = BitWriter()
    hlit, hdist = deflate_enc.dynamic_counts(litlen, dist)
    rle = deflate_enc.rle_code_lengths(litlen[:hlit] + dist[:hdist])
    cl_freq = [0] * 19
    for sym, _ in rle:
        cl_freq[sym] += 1
    cl = huffman_lengths(cl_freq, 7)
    deflate_enc.write_dynamic_block(bw, tok_len, tok_val, litlen, dist, cl, True)
    assert zlib.decompress(bw.getvalue(), -15) == buf


def test_bitwriter():
    bw = BitWriter()
    bw.write(1, 1)
    bw.write(0b10, 2)
    bw.write_code(0b110, 3)
    assert bw.bit_length == 6
    bw.align()
    bw.write_bytes(b"\xaa")
    bw.write(0xFFFF, 16)
    # bits: 1, 0 1, 1 1 0 (code MSB first), 2 pad bits
    assert bw.getvalue() == bytes((0b00011101, 0xAA, 0xFF, 0xFF))
