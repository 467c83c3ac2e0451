"""Segment split and priming (doc/compressed_output.rst, "Segments")."""

import random

import pytest

from ampmodel.segment import segment_count, split_segments


def sizes(n, lanes, prime, config="server"):
    return [s.size for s in split_segments(n, lanes, prime, config)]


def primes(n, lanes, prime, config="server"):
    return [s.prime for s in split_segments(n, lanes, prime, config)]


def test_hand_examples():
    assert [(s.start, s.size, s.prime) for s in split_segments(0, 4, 32768)] == [(0, 0, 0)]
    assert sizes(1, 4, 0) == [1]
    assert sizes(65536, 4, 32768) == [65536]
    # Side by side: weights w_i = 9 - n + i, M = ceil((N + (n - 1) p) / 4096),
    # b_k = 4096 ceil(C_k M / C_n), start_k = b_k - (k - 1) p.
    # n = 2, weights 7, 8: M = 17, b_1 = 4096 * ceil(7 * 17 / 15) = 32768
    assert sizes(65537, 4, 0) == [32768, 32769]
    # M = ceil(98305 / 4096) = 25, b_1 = 4096 * ceil(7 * 25 / 15) = 49152
    assert sizes(65537, 4, 32768) == [49152, 16385]
    assert primes(65537, 4, 32768) == [0, 32768]
    # n = 4, weights 5, 6, 7, 8: M = 152; b = 122880, 266240, 434176; starts 122880,
    # 233472, 368640
    assert sizes(524288, 4, 32768) == [122880, 110592, 135168, 155648]
    assert primes(524288, 4, 32768) == [0, 32768, 32768, 32768]
    # lanes 0 means all four; M = 134; b = 106496, 233472, 380928; starts 106496, 225280,
    # 364544
    assert sizes(524288, 0, 8192) == [106496, 118784, 139264, 159744]
    # n = 3, weights 6, 7, 8: M = 128; b = 151552, 327680
    assert sizes(524288, 3, 0) == [151552, 176128, 196608]
    # 3 MiB over 4 lanes: ceil(N / 4) > 512 KiB, so n = 6 segments of 512 KiB
    assert sizes(3 << 20, 4, 0) == [524288] * 6
    # one lane, 1,000,000 bytes: n = 2 segments one after another, the first 512 KiB
    assert sizes(1000000, 1, 0) == [524288, 475712]
    # bring-up: lanes 0 means two; M = 129, b_1 = 4096 * ceil(7 * 129 / 15) = 249856
    assert sizes(524288, 0, 4096, "bringup") == [249856, 274432]


def test_segment_count():
    assert segment_count(0, 4) == 1
    assert segment_count(65536, 4) == 1
    assert segment_count(65536 * 2, 4) == 2
    assert segment_count(65536 * 2 + 1, 4) == 3
    assert segment_count(65536 * 9, 4) == 4
    assert segment_count(65536 * 9, 2) == 2
    assert segment_count(524288 * 5 + 1, 4) == 6
    with pytest.raises(ValueError):
        segment_count(100, 5)


def test_invariants_sweep():
    rng = random.Random(2026)
    checked = 0
    for _ in range(3000):
        # Up to 64 MiB: larger jobs are covered by test_large_primed_job below.
        n = rng.choice((rng.randrange(1, 300000), rng.randrange(1, 3 << 20),
                        rng.randrange(1, 1 << 26)))
        lanes = rng.randrange(0, 5)
        prime = rng.choice((0, 32768, rng.randrange(0, 32769)))
        segs = split_segments(n, lanes, prime)
        assert sum(s.size for s in segs) == n
        start = 0
        for seg in segs:
            assert seg.start == start
            assert seg.size >= 1
            assert seg.prime == min(prime, seg.start)
            if seg.index >= 1:
                # The page: with n > 1 every segment starts at least 32 KiB in, so P_i = p.
                assert seg.start >= 32768
                assert seg.prime == prime
            start += seg.size
        lane_count = lanes if lanes else 4
        if len(segs) > lane_count:
            # One after another: 512 KiB segments, the last holds the rest.
            assert all(s.size == 524288 for s in segs[:-1])
            assert segs[-1].size <= 524288
        elif len(segs) > 1:
            # Side by side: every work boundary start_k + (k - 1) p is a multiple of 4096, and
            # a segment's positions (priming and own bytes) fit the 20-bit hash positions.
            assert all((s.start + (s.index - 1) * prime) % 4096 == 0 for s in segs[1:])
            assert all(s.prime + s.size <= 1 << 20 for s in segs)
        checked += 1
    assert checked == 3000


def test_large_unprimed_job():
    segs = split_segments((1 << 29) - 1, 4, 0)
    assert sum(s.size for s in segs) == (1 << 29) - 1
    assert all(s.size >= 1 for s in segs)


def test_large_primed_job():
    # More segments than lanes: they run one after another, 512 KiB each but the last.
    # n = ceil(67138851 / 524288) = 129; 128 * 524288 = 67108864 leaves 29987 bytes.
    segs = split_segments(67138851, 1, 32768)
    assert len(segs) == 129
    assert all(s.size == 524288 for s in segs[:-1])
    assert segs[-1].size == 67138851 - 128 * 524288
    assert all(s.prime == 32768 for s in segs[1:])
