"""The tail-block rule of multi-segment dynamic and auto jobs (doc/compressed_output.rst,
"Blocks"): boundaries b_j = P + W * floor((E - P - G * 2**j) / W), j = 0..3, kept where
E - P - G * 2**j >= W; a block closes after its TB-th token and before the first token that
starts at or after a boundary when it then holds a token.

Expected cuts come from the rule as written, by hand or by a walk written here block by block
(not the model's token-by-token walk); the output's blocks are read back from the stream by a
block walker on the model's inflate, and every output inflates with Python's zlib."""

import zlib
from itertools import accumulate

import pytest

from ampmodel import compress
from ampmodel.blocks import block_cuts, tail_boundaries, tail_grain, uses_tail_rule
from ampmodel.config import get_config
from ampmodel.inflate import LAYER_DYNAMIC, _Run
from ampmodel.records import Format, make_desc
from ampmodel.segment import split_segments
from ampmodel.tokenizer import tokenize_segment
from casefiles import case

DYNAMIC = 2
AUTO = 3
FIXED = 1
STORED_BTYPE = 0
WBITS = {0: -15, 1: 15, 2: 31}
MAX_MATCH = 258
STORED_PIECE = 65535


def run(data, huff, lanes, prime=0, config="server", level=0, fmt=0):
    desc = make_desc(opcode=1, format=fmt, level=level, huff=huff, lanes=lanes,
                     prime_len=prime, src_len=len(data), dst_cap=1 << 31)
    out, cmpl, stats = compress(desc, data, config)
    assert cmpl["err_code"] == 0
    assert zlib.decompress(out, WBITS[fmt]) == data
    return out, stats


class _BlockWalk(_Run):
    """The model's inflate, noting each block's type and the output bytes it produced."""

    def __init__(self, data):
        super().__init__(data, Format.RAW, None, b"")
        self.spans = []

    def _walk(self, btype, step, *args):
        start = len(self.out)
        result = step(*args)
        self.spans.append((btype, start, len(self.out)))
        return result

    def stored_block(self):
        self._walk(0, super().stored_block)

    def huffman_block(self, ltab, lmax, dtab, dmax):
        btype = 2 if self.layer == LAYER_DYNAMIC else 1
        self._walk(btype, super().huffman_block, ltab, lmax, dtab, dmax)


def stream_blocks(out: bytes):
    """(btype, first byte, end byte) of every block of a raw stream, the empty stored blocks
    that close segments included."""
    walk = _BlockWalk(out)
    walk.stream()
    return walk.spans


def token_blocks(spans, segs):
    """Per segment, the (btype, offset, end) of its token blocks as offsets into its own
    bytes: the empty stored block that closes every segment but the last ends the segment's
    list, and the stored pieces of one token block (65535 bytes each but the last) are
    joined."""
    per_seg = [[]]
    for btype, lo, hi in spans:
        index = len(per_seg) - 1
        seg = segs[index]
        end = seg.start + seg.size
        if btype == STORED_BTYPE and lo == hi == end and index < len(segs) - 1:
            per_seg.append([])
            continue
        blocks = per_seg[index]
        if (btype == STORED_BTYPE and blocks and blocks[-1][0] == STORED_BTYPE
                and blocks[-1][2] - blocks[-1][1] == STORED_PIECE):
            blocks[-1] = (STORED_BTYPE, blocks[-1][1], hi - seg.start)
            continue
        blocks.append((btype, lo - seg.start, hi - seg.start))
    assert len(per_seg) == len(segs)
    return per_seg


def rule_cuts(tok_len, tb, bounds):
    """The rule, block by block: a block runs to its TB-th token, or stops before the first
    token at or after a boundary that lies strictly inside it (a boundary reached by the
    block's first token closes nothing)."""
    count = len(tok_len)
    starts = [0] + list(accumulate(n or 1 for n in tok_len))[:-1]
    at = []
    for b in bounds:
        hits = [i for i, s in enumerate(starts) if s >= b]
        if hits:
            at.append(hits[0])
    cuts = []
    begin = 0
    while begin < count:
        end = min(begin + tb, count)
        inside = [k for k in at if begin < k < end]
        if inside:
            end = min(inside)
        cuts.append((begin, end))
        begin = end
    return cuts or [(0, 0)]


def byte_spans(tok_len, cuts):
    """Source byte range of each block of token cuts."""
    starts = [0] + list(accumulate(n or 1 for n in tok_len))
    return [(starts[a], starts[b]) for a, b in cuts]


def seg_tokens(data, seg, level, cfg):
    buf = data[seg.start - seg.prime:seg.start + seg.size]
    return tokenize_segment(buf, seg.prime, level, cfg)


# ------------------------------------------------------------------------------------------
# Boundaries
# ------------------------------------------------------------------------------------------


def test_grain_per_configuration():
    assert tail_grain("server") == 2048 and tail_grain("bringup") == 512


def test_boundaries_by_hand_server():
    # W = 8, G = 2048: E - P - G * 2**j = 17952, 15904, 11808, 3616 (all multiples of 8)
    assert tail_boundaries(20000, "server") == [3616, 11808, 15904, 17952]
    # 20003: 17955 -> 17952, 15907 -> 15904, 11811 -> 11808, 3619 -> 3616 (rounded down to W)
    assert tail_boundaries(20003, "server") == [3616, 11808, 15904, 17952]
    # 100000: the last boundary lies 16384 bytes before the end, rounded down to 8
    assert tail_boundaries(100000, "server") == [83616, 91808, 95904, 97952]


def test_boundaries_dropped_for_short_segments():
    # A boundary is kept only where E - P - G * 2**j >= W (so that it lies past P).
    for config in ("server", "bringup"):
        cfg = get_config(config)
        g, w = tail_grain(config), cfg.W
        for j in range(4):
            at = g * (1 << j) + w
            kept = tail_boundaries(at, config)
            short = tail_boundaries(at - 1, config)
            assert len(kept) == j + 1 and min(kept) == w, (config, j)
            assert len(short) == j, (config, j)
            assert all(b > 0 for b in short)
        assert tail_boundaries(0, config) == []
        assert tail_boundaries(g, config) == []
    # Bring-up, W = 4, G = 512: 1000 -> 488 only (1000 - 1024 < 4)
    assert tail_boundaries(1000, "bringup") == [488]
    assert tail_boundaries(516, "bringup") == [4] and tail_boundaries(515, "bringup") == []


def test_boundaries_apart_by_grain():
    # b_{j} - b_{j+1} = G * 2**j exactly (G is a multiple of W), so one token of at most 258
    # bytes passes at most one boundary.
    for config in ("server", "bringup"):
        g = tail_grain(config)
        for size in (40000, 40001, 40007, 123457):
            b = tail_boundaries(size, config)[::-1]
            assert [b[j] - b[j + 1] for j in range(3)] == [g, 2 * g, 4 * g]
            assert all(hi - lo > MAX_MATCH for lo, hi in zip(b[::-1], b[::-1][1:]))


def test_rule_scope():
    assert uses_tail_rule(DYNAMIC, 2) and uses_tail_rule(AUTO, 4)
    assert not uses_tail_rule(DYNAMIC, 1) and not uses_tail_rule(AUTO, 1)
    assert not uses_tail_rule(FIXED, 4) and not uses_tail_rule(0, 4)


# ------------------------------------------------------------------------------------------
# Cuts on token lists built by hand
# ------------------------------------------------------------------------------------------


@pytest.mark.parametrize("config", ["server", "bringup"])
def test_each_boundary_closes_a_block(config):
    cfg = get_config(config)
    size = 20000 if config == "server" else 5000
    bounds = tail_boundaries(size, config)
    assert len(bounds) == 4
    tok_len = [0] * size  # literals: token i starts at byte i
    cuts = block_cuts(tok_len, cfg.TB, bounds)
    assert cuts == rule_cuts(tok_len, cfg.TB, bounds)
    ends = [b for _, b in cuts]
    for b in bounds:
        assert b in ends, (config, b)
    if config == "server":
        assert cuts == [(0, 3616), (3616, 11808), (11808, 15904), (15904, 17952),
                        (17952, 20000)]
    else:
        # bring-up, W = 4, G = 512: 4488, 3976, 2952, 904; TB = 4096 between none of them
        assert bounds == [904, 2952, 3976, 4488]
        assert cuts == [(0, 904), (904, 2952), (2952, 3976), (3976, 4488), (4488, 5000)]


def test_tb_close_next_to_a_boundary():
    # Bring-up: TB = 4096. A segment of 8192 literals: b_3 = 4096, b_2 = 6144, b_1 = 7168,
    # b_0 = 7680. The first block closes after its 4096th token; the next token starts at
    # b_3 and begins a block that would otherwise be empty: no empty block is made.
    tb = get_config("bringup").TB
    bounds = tail_boundaries(8192, "bringup")
    assert bounds == [4096, 6144, 7168, 7680]
    cuts = block_cuts([0] * 8192, tb, bounds)
    assert cuts == [(0, 4096), (4096, 6144), (6144, 7168), (7168, 7680), (7680, 8192)]
    assert all(b > a for a, b in cuts)
    # A boundary just past the TB close: 8200 bytes, b_3 = 4104. The TB close and then the
    # boundary close 8 tokens later.
    bounds = tail_boundaries(8200, "bringup")
    assert bounds[0] == 4104
    cuts = block_cuts([0] * 8200, tb, bounds)
    assert cuts[:3] == [(0, 4096), (4096, 4104), (4104, 6152)]
    # A boundary just before the TB-th token: 8188 bytes, b_3 = 4092: the boundary closes
    # the first block at 4092 tokens and the TB count starts again there.
    bounds = tail_boundaries(8188, "bringup")
    assert bounds[0] == 4092
    cuts = block_cuts([0] * 8188, tb, bounds)
    assert cuts[:2] == [(0, 4092), (4092, 6140)]
    for size in (8188, 8192, 8200, 8196, 12000, 16384 + 3):
        tok_len = [0] * size
        bounds = tail_boundaries(size, "bringup")
        assert block_cuts(tok_len, tb, bounds) == rule_cuts(tok_len, tb, bounds)


def test_match_across_a_boundary_stays_in_its_block():
    bounds = tail_boundaries(20000, "server")  # 3616, 11808, 15904, 17952
    b = bounds[2]
    # literals up to b - 10, a 258-byte match starting there, then literals
    tok_len = [0] * (b - 10) + [MAX_MATCH] + [0] * (20000 - (b - 10) - MAX_MATCH)
    assert sum(n or 1 for n in tok_len) == 20000
    cuts = block_cuts(tok_len, 16384, bounds)
    assert cuts == rule_cuts(tok_len, 16384, bounds)
    spans = byte_spans(tok_len, cuts)
    # The match (token b - 10) ends the block it starts in, past the boundary; the next
    # block begins with the first token at or after b: the literal at b - 10 + 258.
    assert (b - 10 + 1) in [end for _, end in cuts]
    assert spans[2] == (bounds[1], b - 10 + MAX_MATCH)
    assert spans[3][0] == b + MAX_MATCH - 10
    # A match that starts exactly at the boundary begins the next block.
    tok_len = [0] * b + [MAX_MATCH] + [0] * (20000 - b - MAX_MATCH)
    spans = byte_spans(tok_len, block_cuts(tok_len, 16384, bounds))
    assert spans[2] == (bounds[1], b) and spans[3][0] == b


def test_empty_block_avoided_at_a_boundary():
    # Matches so long that two boundaries never come near one token: every cut is before a
    # token and no block is empty, also where a TB close lands on the boundary token.
    tb = 4096
    for size in (8192, 9000, 20000):
        bounds = tail_boundaries(size, "bringup")
        tok_len = [0] * tb + [MAX_MATCH] * ((size - tb) // MAX_MATCH)
        tok_len += [0] * (size - sum(n or 1 for n in tok_len))
        cuts = block_cuts(tok_len, tb, bounds)
        assert cuts == rule_cuts(tok_len, tb, bounds)
        assert all(b > a for a, b in cuts)
        assert cuts[0] == (0, tb)
    assert block_cuts([], 16384, [8]) == [(0, 0)]
    assert block_cuts([0], 16384, [8]) == [(0, 1)]


def test_cuts_random_token_lists():
    # The model's walk against the block-by-block walk, on random token lists with the TB of
    # both configurations and short ones that put TB closes among the boundaries.
    import random
    rng = random.Random(17)
    for _ in range(300):
        size = rng.randrange(1, 40000)
        config = rng.choice(("server", "bringup"))
        tok_len = []
        left = size
        while left:
            n = rng.choice((0, 0, 0, rng.randrange(3, 259)))
            n = 0 if n > left else n
            tok_len.append(n)
            left -= n or 1
        tb = rng.choice((get_config(config).TB, rng.randrange(1, 3000)))
        bounds = tail_boundaries(size, config)
        cuts = block_cuts(tok_len, tb, bounds)
        assert cuts == rule_cuts(tok_len, tb, bounds)
        assert cuts[0][0] == 0 and cuts[-1][1] == len(tok_len)
        assert all(b - a <= tb for a, b in cuts)


# ------------------------------------------------------------------------------------------
# Jobs: the stream's blocks follow the rule
# ------------------------------------------------------------------------------------------


def job_data(size):
    text = case("text100000.txt")
    mix = case("mix512k.bin")
    return (mix[:size // 2] + text * 4)[:size]


def check_job_blocks(data, out, huff, lanes, prime, config, level=0):
    """The stream's blocks, per segment, are those of the rule (or of TB tokens where the
    rule does not apply) on the model's tokens; returns the per-segment blocks."""
    cfg = get_config(config)
    segs = split_segments(len(data), lanes, prime, cfg)
    per_seg = token_blocks(stream_blocks(out), segs)
    rule = uses_tail_rule(huff, len(segs))
    for seg, blocks in zip(segs, per_seg):
        tok_len = seg_tokens(data, seg, level, cfg)[0]
        bounds = tail_boundaries(seg.size, config) if rule else []
        want = byte_spans(tok_len, rule_cuts(tok_len, cfg.TB, bounds))
        assert [(lo, hi) for _, lo, hi in blocks] == want, (config, seg.index)
    return segs, per_seg


@pytest.mark.parametrize("config, lanes, prime", [("server", 4, 32768), ("server", 2, 8192),
                                                  ("bringup", 2, 4096), ("bringup", 2, 0)])
@pytest.mark.parametrize("huff", [DYNAMIC, AUTO])
def test_multi_segment_jobs(config, lanes, prime, huff):
    size = 300000 if config == "server" else 140000
    data = job_data(size)
    out, stats = run(data, huff, lanes, prime, config)
    segs, per_seg = check_job_blocks(data, out, huff, lanes, prime, config)
    assert len(segs) >= 2
    g = tail_grain(config)
    for seg, blocks in zip(segs, per_seg):
        # Each segment's tail: boundaries at 16G, 8G, 4G, 2G and G bytes before its end (to
        # W and to the token that reaches them), the last block at most G + 257 bytes.
        assert blocks[-1][2] == seg.size
        assert blocks[-1][2] - blocks[-1][1] < g + MAX_MATCH
        assert len(blocks) >= 5
        assert stats["segments"][seg.index]["tail_boundaries"] == tail_boundaries(seg.size,
                                                                                  config)


@pytest.mark.parametrize("config", ["server", "bringup"])
def test_auto_tail_block_stored(config):
    # Text with a random tail in each segment: under auto the blocks over the tail are
    # stored and the text blocks before them dynamic.
    cfg = get_config(config)
    g = tail_grain(config)
    size = 140000
    segs = split_segments(size, 2, 0, cfg)
    text = case("text100000.txt") * 2
    import random
    rng = random.Random(5)
    data = b""
    for seg in segs:
        data += text[:seg.size - 2 * g] + rng.randbytes(2 * g)
    out, stats = run(data, AUTO, 2, 0, config)
    _, per_seg = check_job_blocks(data, out, AUTO, 2, 0, config)
    for seg, blocks in zip(segs, per_seg):
        assert blocks[-1][0] == STORED_BTYPE and blocks[-2][0] == STORED_BTYPE, seg.index
        assert blocks[0][0] == 2
    choices = [p["choice"] for s in stats["segments"] for p in s["block_plans"]]
    assert choices.count(0) >= 4


@pytest.mark.parametrize("config", ["server", "bringup"])
def test_fixed_and_whole_jobs_unchanged(config):
    cfg = get_config(config)
    data = job_data(140000)
    # Fixed coding over two segments: blocks of TB tokens only.
    out, stats = run(data, FIXED, 2, 0, config)
    segs, per_seg = check_job_blocks(data, out, FIXED, 2, 0, config)
    for seg, blocks in zip(segs, per_seg):
        tokens = stats["segments"][seg.index]["tokens"]
        assert len(blocks) == -(-tokens // cfg.TB)
    # One lane: a whole job (one segment of 140000 bytes), dynamic and auto: blocks of TB.
    for huff in (DYNAMIC, AUTO):
        out, stats = run(data, huff, 1, 0, config)
        segs, per_seg = check_job_blocks(data, out, huff, 1, 0, config)
        assert len(segs) == 1
        tokens = stats["segments"][0]["tokens"]
        assert len(per_seg[0]) == -(-tokens // cfg.TB)
        assert "tail_boundaries" in stats["segments"][0]
        assert stats["segments"][0]["tail_boundaries"] == []


def test_level_default_and_formats():
    data = job_data(200000)
    for fmt in (0, 1, 2):
        desc = make_desc(opcode=1, format=fmt, level=1, huff=DYNAMIC, lanes=3, prime_len=1000,
                         src_len=len(data), dst_cap=1 << 31)
        out, cmpl, _ = compress(desc, data, "server")
        assert zlib.decompress(out, WBITS[fmt]) == data and cmpl["err_code"] == 0
        if fmt == 0:
            check_job_blocks(data, out, DYNAMIC, 3, 1000, "server", level=1)


@pytest.mark.parametrize("huff", [DYNAMIC, AUTO])
def test_four_lane_size_within_three_percent(huff):
    # The specification's target: lanes = 4 with prime 32 KiB within 3% of lanes = 1, on the
    # generated 512 KiB mix (level fast).
    data = case("mix512k.bin")
    one, _ = run(data, huff, 1, 0)
    four, stats = run(data, huff, 4, 32768)
    assert len(stats["segments"]) == 4
    assert len(four) <= 1.03 * len(one), (len(four), len(one))


def test_sequential_segments():
    # One lane and more than 512 KiB: two segments one after the other (n > L), which the
    # rule covers as any job of two or more segments. The second segment of 5,000 bytes keeps
    # only b_0 = 2952 and b_1 = 904 (5000 - 8192 < W).
    data = (case("mix512k.bin") + case("text100000.txt"))[:524288 + 5000]
    out, stats = run(data, DYNAMIC, 1, 4096)
    segs, per_seg = check_job_blocks(data, out, DYNAMIC, 1, 4096, "server")
    assert [s.size for s in segs] == [524288, 5000]
    assert stats["segments"][1]["tail_boundaries"] == [904, 2952]
    assert [(lo, hi) for _, lo, hi in per_seg[1]][0][1] <= 904 + MAX_MATCH
    assert len(per_seg[1]) == 3
