"""Dynamic codes, block costs and the auto choice (doc/compressed_output.rst, "Dynamic codes"
and "Block cost and the auto choice"). Expected values come from Python's zlib (every stream
inflates), from bit lengths measured by writing the block (deflate_enc's writers, not the cost
formulas), or from first principles worked out in the test."""

import random
import zlib

import pytest

import huff_hists
from ampmodel import compress, huffman
from ampmodel import deflate_enc as de
from ampmodel.bitwriter import BitWriter
from ampmodel.records import make_desc
from casefiles import case

WBITS = {0: -15, 1: 15, 2: 31}


def run(data, fmt=0, level=0, huff=2, lanes=1, prime=0, config="server"):
    desc = make_desc(opcode=1, format=fmt, level=level, huff=huff, lanes=lanes,
                     prime_len=prime, src_len=len(data), dst_cap=1 << 31, job_id=5)
    return compress(desc, data, config)


def kraft(lengths):
    """Sum of 2**(15 - len) over the used lengths: 2**15 for a complete code."""
    return sum(1 << (15 - n) for n in lengths if n)


def check_code(code):
    """A built code: complete (Kraft sum exactly 1), within its limit, taken symbols coded."""
    assert kraft(code.lengths) == 1 << 15
    assert max(code.lengths) <= code.lmax
    assert sorted(s for s, n in enumerate(code.lengths) if n) == code.taken
    assert sum(code.bits) == len(code.taken) == sum(code.bits_tree)


def all_plans(stats):
    return [b for seg in stats["segments"] for b in seg.get("block_plans", [])]


# ------------------------------------------------------------------------------------------
# Whole jobs: every output inflates with zlib
# ------------------------------------------------------------------------------------------

MIX = None


def mix():
    global MIX
    if MIX is None:
        MIX = case("mix512k.bin")
    return MIX


@pytest.mark.parametrize("config", ["server", "bringup"])
@pytest.mark.parametrize("huff", [2, 3])
@pytest.mark.parametrize("level", [0, 1])
def test_roundtrip_formats(config, huff, level):
    data = mix()[:40000] + case("text100000.txt")[:30000]
    outs = {}
    for fmt in (0, 1, 2):
        out, cmpl, stats = run(data, fmt, level, huff, config=config)
        assert zlib.decompress(out, WBITS[fmt]) == data
        assert cmpl["status"] == 0 and cmpl["produced"] == len(out)
        assert cmpl["consumed"] == len(data)
        outs[fmt] = out
        for plan in all_plans(stats):
            assert plan["choice"] == 2 or huff == 3
    assert outs[1][2:-4] == outs[0] and outs[2][10:-8] == outs[0]


@pytest.mark.parametrize("config, lanes, prime", [("server", 4, 32768), ("server", 2, 8192),
                                                  ("server", 0, 0), ("bringup", 2, 4096)])
@pytest.mark.parametrize("huff", [2, 3])
def test_roundtrip_segments(config, lanes, prime, huff):
    data = mix()[:300000] if config == "server" else mix()[:140000]
    out, cmpl, stats = run(data, 2, 1, huff, lanes=lanes, prime=prime, config=config)
    assert zlib.decompress(out, 31) == data
    assert len(stats["segments"]) > 1
    for seg in stats["segments"]:
        plans = seg["block_plans"]
        assert plans[0]["p"] == 0  # p restarts at every segment
        assert sum(p["bytes"] for p in plans) == seg["size"]


@pytest.mark.parametrize("huff", [2, 3])
def test_roundtrip_case_files(huff):
    from casefiles import CASE_NAMES
    for name in CASE_NAMES:
        data = case(name)[:70000]
        for config in ("server", "bringup"):
            out, _, _ = run(data, 1, 1, huff, config=config)
            assert zlib.decompress(out, 15) == data, name


def test_auto_uses_every_coding():
    # Random bytes: stored; text: dynamic; a short string of rare bytes: fixed.
    rng = random.Random(9)
    noise = rng.randbytes(70000)
    out, _, stats = run(noise, huff=3)
    assert zlib.decompress(out, -15) == noise
    assert {p["choice"] for p in all_plans(stats)} == {0}
    # Stored under auto carries each token block's bytes: the 70000 bytes (nearly all
    # literals) are five token blocks of at most 16384 tokens, each one stored piece of
    # 5 bytes of header (byte aligned from the second on, the first at p = 0).
    plans = all_plans(stats)
    assert len(plans) == 5 and all(p["bytes"] < 65535 for p in plans)
    assert len(out) == 70000 + 5 * len(plans)
    text = case("text100000.txt")[:20000]
    _, _, stats = run(text, huff=3)
    assert {p["choice"] for p in all_plans(stats)} == {2}
    short = b"\xf0\xe1\xd2\xc3\xb4"
    out, _, stats = run(short, huff=3)
    assert zlib.decompress(out, -15) == short
    assert [p["choice"] for p in all_plans(stats)] == [1]


def test_auto_stored_blocks_mid_segment():
    # Text, then random bytes, then text, over several token blocks in bring-up (4096 tokens):
    # stored blocks between Huffman blocks at odd bit positions.
    rng = random.Random(4)
    text = case("text100000.txt")
    data = text[:20000] + rng.randbytes(9000) + text[20000:40000] + rng.randbytes(5000)
    for config in ("server", "bringup"):
        out, _, stats = run(data, 0, 0, 3, config=config)
        assert zlib.decompress(out, -15) == data
        plans = all_plans(stats)
        if config == "bringup":
            assert 0 in [p["choice"] for p in plans] and 2 in [p["choice"] for p in plans]
            assert any(p["p"] % 8 for p in plans if p["choice"] == 0)


def test_empty_job():
    # One block of only the end-of-block code. Dynamic: lit/len symbols 0 (padded) and 256,
    # distance symbols 0 and 1, all of length 1; zlib inflates it to nothing.
    out, _, stats = run(b"", huff=2)
    assert zlib.decompress(out, -15) == b""
    assert len(all_plans(stats)) == 1
    # Auto: stored 3 + 5 + 32 = 40 bits, fixed 3 + 7 = 10 bits: fixed, bytes 03 00.
    out, _, _ = run(b"", huff=3)
    assert out == b"\x03\x00"


def test_adler_s2_wrap_65521_zeros():
    # Adler-32 of n zero bytes: s1 = 1, s2 = n mod 65521; 65521 zeros give s2 = 0, so the
    # checksum is 0x00000001.
    data = bytes(65521)
    for huff in (2, 3):
        out, cmpl, _ = run(data, fmt=1, huff=huff)
        assert out[-4:] == b"\x00\x00\x00\x01" and cmpl["checksum"] == 1
        assert zlib.decompress(out, 15) == data


def test_raw_499_zeros_length_284():
    # 499 zeros: a literal, then matches at distance 1 of 258 and 240 (or the selector's
    # split); lengths 227..257 are symbol 284, so 240 uses it. zlib is the check.
    data = bytes(499)
    for huff in (2, 3):
        for level in (0, 1):
            out, _, stats = run(data, huff=huff, level=level)
            assert zlib.decompress(out, -15) == data
    tok_len, tok_val, _ = __import__("ampmodel.tokenizer").tokenizer.tokenize_segment(
        data, 0, 0, "server")
    flit, _ = huffman.block_histograms(tok_len, tok_val)
    assert flit[284] >= 1


# ------------------------------------------------------------------------------------------
# build(): steps, completeness, the limit
# ------------------------------------------------------------------------------------------


def test_fibonacci_litlen_limit_first_principles():
    # Frequencies 1, 1, 2, 3, ..., F(20) on 20 symbols: with ties taken leaf-first the two-queue
    # tree is a chain, bits[1..18] = 1 and bits[19] = 2. Annex K.3, by hand:
    #   i = 19: j = 17 -> bits[19] 0, bits[18] 4, bits[17] 0
    #   i = 18: j = 16 -> bits[18] 2, bits[17] 3, bits[16] 0; j = 15 -> bits[18] 0,
    #           bits[17] 4, bits[16] 2, bits[15] 0
    #   i = 17: j = 14 -> 2, 3, 2, 0; j = 15 -> bits[17] 0, bits[16] 6, bits[15] 1
    #   i = 16: j = 13 -> 4, 2, 2, 0; j = 14 -> 2, 5, 1; j = 14 -> bits[16] 0, bits[15] 8,
    #           bits[14] 0
    # so bits[1..12] = 1, bits[13] = bits[14] = 0, bits[15] = 8, in 8 steps.
    fib = huff_hists.fibonacci(20)
    code = huffman.build(fib + [0] * 266, 286, 15)
    assert code.bits_tree[1:19] == [1] * 18 and code.bits_tree[19] == 2
    assert code.bits[1:13] == [1] * 12 and code.bits[13:15] == [0, 0] and code.bits[15] == 8
    assert sum(code.bits[16:]) == 0 and code.limit_steps == 8
    # The most frequent symbol (19) gets length 1, ..., symbol 8 length 12, symbols 0..7 15.
    assert code.lengths[:20] == [15] * 8 + list(range(12, 0, -1))
    check_code(code)


def test_fibonacci_cl_limit():
    # 19 code-length symbols with Fibonacci frequencies: a chain of depth 18, limited to 7.
    code = huffman.build(huff_hists.fibonacci(19), 19, 7)
    assert max(code.bits_tree) >= 1 and max(d for d, n in enumerate(code.bits_tree) if n) == 18
    assert code.limit_steps > 0 and max(code.lengths) == 7
    check_code(code)


def test_fibonacci_block_roundtrip():
    # A whole dynamic block from the Fibonacci histogram: the 15-bit limit in a real stream.
    hist = huff_hists.fibonacci_litlen(21)
    codes = huffman.dynamic_codes(hist[:286], hist[286:])
    assert codes.lit.limit_steps > 0 and max(codes.lit.lengths) == 15
    check_code(codes.lit)
    check_code(codes.dist)
    check_code(codes.cl)
    _stream_from_hist(hist)


def _tokens_from_hist(hist):
    """A token list with the literals of ``hist`` and its length and distance symbols paired
    in order (the shortest length and distance of each symbol). When the histogram has more
    of one than the other (a made-up histogram), the extra ones are left out."""
    lens = [s for s in range(257, 286) for _ in range(hist[s])]
    dists = [s for s in range(30) for _ in range(hist[286 + s])]
    tok_len, tok_val = [], []
    for s in range(256):
        tok_len += [0] * hist[s]
        tok_val += [s] * hist[s]
    for ls, ds in zip(lens, dists):
        tok_len.append(de.LENGTH_BASE[ls - 257])
        tok_val.append(de.DIST_BASE[ds])
    return tok_len, tok_val


def _stream_from_hist(hist):
    """Write a dynamic block with the codes built for this histogram and the tokens of
    _tokens_from_hist, after enough history for every distance, and check that zlib reads it
    to its end (it rejects an incomplete or over-subscribed code and a bad header)."""
    tok_len, tok_val = _tokens_from_hist(hist)
    plan = huffman.plan_block(hist[:286], hist[286:], huffman.DYNAMIC, 0, 0)
    bw = BitWriter()
    # A stored block of 32768 bytes first gives every distance history to copy from.
    de.write_stored_block(bw, bytes(range(256)) * 128, False)
    huffman.write_planned_block(bw, plan, tok_len, tok_val, b"", True)
    d = zlib.decompressobj(-15)
    d.decompress(bw.getvalue())
    assert d.eof


def test_cl_limit_in_real_blocks():
    # Dyadic random histograms (random complete codes) until three need the 7-bit limit of the
    # code-length code; each block's stream inflates.
    rng = random.Random(21)
    found = 0
    for _ in range(200):
        hist = huff_hists.dyadic(rng, 14)
        codes = huffman.dynamic_codes(hist[:286], hist[286:])
        check_code(codes.lit)
        check_code(codes.dist)
        check_code(codes.cl)
        if codes.cl.limit_steps:
            found += 1
            assert max(codes.cl.bits_tree[8:]) > 0 and max(codes.cl.lengths) <= 7
            _stream_from_hist(hist)
        if found == 3:
            break
    assert found == 3


def test_kraft_random_histograms():
    rng = random.Random(8)
    for _ in range(300):
        n = rng.choice((286, 30, 19))
        f = [rng.choice((0, 0, 1, 2, rng.randrange(1, 3000))) for _ in range(n)]
        lmax = 7 if n == 19 else 15
        code = huffman.build(f, n, lmax)
        check_code(code)
        # Sort key (f, s) and the padding rule.
        assert code.order == sorted(code.taken, key=lambda s: (f[s], s))
        assert all(f[s] > 0 for s in code.taken) or len([s for s in f if s]) < 2


def test_padding_rule():
    # No distance symbol: 0 and 1 are added; one symbol s > 0: 0 is added; s = 0: 1 is added.
    assert huffman.build([0] * 30, 30, 15).taken == [0, 1]
    assert huffman.build([0] * 7 + [4] + [0] * 22, 30, 15).taken == [0, 7]
    code = huffman.build([9] + [0] * 29, 30, 15)
    assert code.taken == [0, 1] and code.lengths[:2] == [1, 1]
    # Padded symbol has frequency 0, so it sorts first and takes code 0 on equal lengths.
    assert code.order == [1, 0] and code.codes[:2] == [0, 1]


def test_only_end_of_block():
    hist = huff_hists.empty()
    codes = huffman.dynamic_codes(hist[:286], hist[286:])
    # Lit/len: 0 (padding) and 256, length 1 each; nlit = 257; distance 0 and 1, ndist = 2.
    assert codes.lit.taken == [0, 256] and codes.lit.lengths[0] == codes.lit.lengths[256] == 1
    assert codes.nlit == 257 and codes.ndist == 2
    # Lengths 1, 255 zeros, 1, 1, 1: 1; 18 (138 zeros); 18 (117); then a run of three 1s is
    # the value once and two copies (fewer than 3 left for symbol 16).
    assert codes.rle == [(1, 0), (18, 127), (18, 106), (1, 0), (1, 0), (1, 0)]
    _stream_from_hist(hist)


def test_two_symbols_and_single_distance():
    hist = huff_hists.one_literal(65, 40)
    codes = huffman.dynamic_codes(hist[:286], hist[286:])
    assert codes.lit.taken == [65, 256] and codes.lit.lengths[65] == 1
    _stream_from_hist(hist)
    for dsym in (0, 1, 13, 29):
        hist = huff_hists.single_distance(dsym)
        codes = huffman.dynamic_codes(hist[:286], hist[286:])
        assert codes.dist.taken == ([0, 1] if dsym == 0 else sorted({0, dsym}))
        assert codes.ndist == max(2, dsym + 1)
        check_code(codes.dist)
        _stream_from_hist(hist)


def test_all_286_equal():
    # 286 leaves of equal weight: a balanced tree, 286 = 256 + 30, so 30 depth-8 leaves split
    # into 60 of length 9 and 226 stay at 8; the walk from a[285] (symbol 285) gives 8 to
    # symbols 285 .. 60 and 9 to 0 .. 59. 30 equal distance leaves: 28 of 5, 2 of 4.
    code = huffman.build([1] * 286, 286, 15)
    assert code.lengths == [9] * 60 + [8] * 226
    check_code(code)
    code = huffman.build([57] * 30, 30, 15)
    assert code.lengths == [5] * 28 + [4] * 2
    hist = [1] * 316
    codes = huffman.dynamic_codes(hist[:286], hist[286:])
    assert codes.nlit == 286 and codes.ndist == 30


# ------------------------------------------------------------------------------------------
# Costs equal the bits written; the auto choice
# ------------------------------------------------------------------------------------------


def written_bits(kind, tok_len, tok_val, src, p, lit_lens=None, dist_lens=None, cl_lens=None):
    """Bits that deflate_enc's writers produce for the block coded ``kind``, from bit ``p``;
    the block is final so that zlib can check it."""
    bw = BitWriter()
    bw.write(0, p)
    if kind == 0:
        pieces = [src[i:i + 65535] for i in range(0, len(src), 65535)] or [b""]
        for i, piece in enumerate(pieces):
            de.write_stored_block(bw, piece, i == len(pieces) - 1)
    elif kind == 1:
        de.write_fixed_block(bw, tok_len, tok_val, True)
    else:
        de.write_dynamic_block(bw, tok_len, tok_val, lit_lens, dist_lens, cl_lens, True)
    return bw.bit_length - p


def measured_costs(tok_len, tok_val, src, p):
    flit, fdist = huffman.block_histograms(tok_len, tok_val)
    codes = huffman.dynamic_codes(flit, fdist)
    return {k: written_bits(k, tok_len, tok_val, src, p, codes.lit.lengths, codes.dist.lengths,
                            codes.cl.lengths) for k in (0, 1, 2)}


def literal_block(data):
    return [0] * len(data), list(data)


@pytest.mark.parametrize("nbytes", [0, 1, 100, 65534, 65535, 65536, 65537, 131070, 131071])
def test_stored_cost_matches_written(nbytes):
    data = bytes(random.Random(nbytes).randbytes(nbytes))
    for p in range(8):
        bits = written_bits(0, None, None, data, p)
        assert huffman.stored_cost(nbytes, p) == bits
        # First principles: header, pad to the byte, 32-bit LEN/NLEN, each further piece
        # byte aligned with 3 + 5 + 32 bits.
        pieces = max(1, -(-nbytes // 65535))
        assert bits == 3 + (5 - p) % 8 + 32 + 8 * nbytes + 40 * (pieces - 1)


def test_costs_match_written_blocks():
    rng = random.Random(17)
    text = case("text100000.txt")
    blocks = [text[:3000], mix()[100000:108000], bytes(500), rng.randbytes(700), b"ab" * 9]
    for src in blocks:
        for level in (0, 1):
            tok_len, tok_val, _ = __import__("ampmodel.tokenizer").tokenizer.tokenize_segment(
                src, 0, level, "server")
            flit, fdist = huffman.block_histograms(tok_len, tok_val)
            for p in (0, 1, 3, 5, 6, 7, 12, 1003):
                plan = huffman.plan_block(flit, fdist, huffman.AUTO, p, len(src))
                meas = measured_costs(tok_len, tok_val, src, p % 8)
                assert plan.costs == meas
                assert plan.cost == min(meas.values())


def test_auto_choice_rule():
    # The rule with every order and tie of three costs.
    c = huffman.choose
    assert c({0: 5, 1: 5, 2: 5}) == 0
    assert c({0: 5, 1: 5, 2: 9}) == 0 and c({0: 5, 1: 9, 2: 5}) == 0
    assert c({0: 6, 1: 5, 2: 5}) == 1 and c({0: 9, 1: 5, 2: 6}) == 1
    assert c({0: 6, 1: 6, 2: 5}) == 2 and c({0: 4, 1: 5, 2: 5}) == 0
    assert c({0: 9, 1: 7, 2: 6}) == 2


def test_auto_ties_in_real_blocks():
    # Literal-only blocks of random bytes from a small high alphabet, at each p, until each
    # kind of tie is seen; costs are the written bit lengths.
    rng = random.Random(1)
    seen = {}
    for _ in range(20000):
        n = rng.randrange(1, 200)
        alpha = rng.randrange(2, 257)
        data = bytes(rng.randrange(256 - alpha, 256) for _ in range(n))
        tok_len, tok_val = literal_block(data)
        flit, fdist = huffman.block_histograms(tok_len, tok_val)
        model_f, model_d = huffman.fixed_cost(flit, fdist), huffman.dynamic_cost(flit, fdist)
        for p in range(8):
            s = huffman.stored_cost(n, p)
            key = ("SFD" if s == model_f == model_d else "SF" if s == model_f < model_d else
                   "SD" if s == model_d < model_f else "FD" if model_f == model_d < s else None)
            if key and key not in seen:
                meas = measured_costs(tok_len, tok_val, data, p)
                assert meas == {0: s, 1: model_f, 2: model_d}
                plan = huffman.plan_block(flit, fdist, huffman.AUTO, p, n)
                expect = {"SFD": 0, "SF": 0, "SD": 0, "FD": 1}[key]
                assert plan.choice == expect, (key, meas)
                seen[key] = (n, p)
        if len(seen) == 4:
            break
    assert set(seen) == {"SFD", "SF", "SD", "FD"}


def test_block_costs_in_jobs():
    # In whole jobs, every block's chosen cost is the bits the stream spends on it (the model
    # checks that while writing), and under auto it is the smallest of the three.
    data = mix()[200000:260000]
    for config in ("server", "bringup"):
        _, _, stats = run(data, huff=3, config=config)
        for plan in all_plans(stats):
            assert plan["cost"] == min(plan["costs"].values())
            assert plan["choice"] == huffman.choose(plan["costs"])


# ------------------------------------------------------------------------------------------
# The builder's result beats
# ------------------------------------------------------------------------------------------


def test_htab_beats_dynamic():
    hist = huff_hists.random_block(random.Random(3), 900)
    lane = huffman.HtabLaneModel(8)
    beats, plan = lane.request(hist, huffman.DYNAMIC, True, 1000)
    assert beats[0] == {"kind": 0, "choice": 2, "cost": plan.costs[2], "last": 0}
    code_beats = [b for b in beats if b["kind"] == 1]
    hdr_beats = [b for b in beats if b["kind"] == 2]
    assert len(code_beats) == 40 and len(beats) == 1 + 40 + len(hdr_beats)
    lens = [n for b in code_beats for n in b["code_len"]]
    revs = [r for b in code_beats for r in b["code_rev"]]
    assert lens[316:] == [0] * 4 and revs[316:] == [0] * 4
    # Rebuild the dynamic block from the beats alone and let zlib read it: BFINAL 1, BTYPE 10,
    # the header words, then the codes of the tokens.
    tok_len, tok_val = _tokens_from_hist(hist)
    bw = BitWriter()
    de.write_stored_block(bw, bytes(range(256)) * 128, False)
    bw.write(0b101, 3)
    for b in hdr_beats:
        bw.write(b["hdr_bits"], b["hdr_nbits"])
    assert all(b["hdr_nbits"] == 32 for b in hdr_beats[:-1]) and hdr_beats[-1]["last"] == 1
    assert 1 <= hdr_beats[-1]["hdr_nbits"] <= 32
    table = {s: (revs[s], lens[s]) for s in range(316)}
    for ln, val in zip(tok_len, tok_val):
        if ln == 0:
            bw.write(*table[val])
        else:
            sym, extra, nb = de.length_code(ln)
            bw.write(*table[sym])
            bw.write(extra, nb)
            dsym, dextra, dnb = de.dist_code(val)
            bw.write(*table[286 + dsym])
            bw.write(dextra, dnb)
    bw.write(*table[256])
    body_bits = bw.bit_length - (32768 + 5) * 8
    assert body_bits == plan.costs[2]
    d = zlib.decompressobj(-15)
    d.decompress(bw.getvalue())
    assert d.eof


def test_htab_lane_bit_position():
    # p restarts on blk_first and otherwise advances by the chosen cost: a block of 20 random
    # literals costs stored 3 + pad + 32 + 160 at p; three such blocks after a first block
    # show the pad following the running position.
    rng = random.Random(6)
    lane = huffman.HtabLaneModel(8)
    hist0 = huff_hists.one_literal(200, 3)
    beats, plan0 = lane.request(hist0, huffman.AUTO, True, 3)
    p = plan0.cost
    for _ in range(6):
        data = rng.randbytes(20)
        flit, fdist = huffman.block_histograms(*literal_block(data))
        beats, plan = lane.request(flit + fdist, huffman.AUTO, False, 20)
        assert plan.p == p and plan.costs[0] == 3 + (5 - p) % 8 + 32 + 160
        assert beats[0]["cost"] == plan.cost and beats[0]["last"] == int(plan.choice != 2)
        p += plan.cost
    _, plan = lane.request(hist0, huffman.AUTO, True, 3)
    assert plan.p == 0


def test_job_without_matches():
    # 256 distinct bytes once each: no match, so the distance code is the padding (symbols 0
    # and 1, length 1 each, ndist = 2); the stream inflates.
    data = bytes(range(256))
    for huff in (2, 3):
        out, _, stats = run(data, huff=huff)
        assert zlib.decompress(out, -15) == data
    tok_len, tok_val, _ = __import__("ampmodel.tokenizer").tokenizer.tokenize_segment(
        data, 0, 0, "server")
    assert not any(tok_len)
    flit, fdist = huffman.block_histograms(tok_len, tok_val)
    codes = huffman.dynamic_codes(flit, fdist)
    assert codes.dist.taken == [0, 1] and codes.ndist == 2


def test_htab_beats_not_dynamic():
    # A fixed or stored choice is the HtabInfo beat alone, with last.
    lane = huffman.HtabLaneModel(8)
    beats, plan = lane.request(huff_hists.one_literal(200, 2), huffman.AUTO, True, 2)
    assert plan.choice == huffman.FIXED and beats == [
        {"kind": 0, "choice": 1, "cost": 3 + 2 * 9 + 7, "last": 1}]


def test_lane_model_follows_the_job():
    # The beats function, fed a job's token-block histograms in order (blk_first on each
    # segment's first block), gives the same choices, costs and bit positions as the compress
    # path, which writes the stream zlib inflates.
    from ampmodel import tokenizer
    from ampmodel.config import get_config
    from ampmodel.segment import split_segments
    rng = random.Random(2)
    text = case("text100000.txt")
    data = text[:50000] + rng.randbytes(20000) + text[50000:100000]  # two segments
    for config in ("server", "bringup"):
        cfg = get_config(config)
        out, _, stats = run(data, huff=3, lanes=2, prime=1024, config=config)
        assert zlib.decompress(out, -15) == data
        lane = huffman.HtabLaneModel(8)
        assert len(stats["segments"]) == 2
        for seg, seg_stats in zip(split_segments(len(data), 2, 1024, cfg), stats["segments"]):
            buf = data[seg.start - seg.prime:seg.start + seg.size]
            tok_len, tok_val, _ = tokenizer.tokenize_segment(buf, seg.prime, 0, cfg)
            for i, plan in enumerate(seg_stats["block_plans"]):
                # The blocks of a multi-segment dynamic or auto job follow the tail rule
                # (blocks.block_cuts): each plan names its first token.
                blk = slice(plan["first"], plan["first"] + plan["tokens"])
                flit, fdist = huffman.block_histograms(tok_len[blk], tok_val[blk])
                beats, lplan = lane.request(flit + fdist, huffman.AUTO, i == 0, plan["bytes"])
                assert (lplan.choice, lplan.cost, lplan.p) == (plan["choice"], plan["cost"],
                                                               plan["p"])
                assert beats[0]["choice"] == plan["choice"]
