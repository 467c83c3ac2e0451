"""Four-lane compress rate and placement (requirements, "Targets"; doc/units/
segment_scheduler.rst): the specification's benchmark with, on the same data in the same run,
the lanes=1 and lanes=4 prime=32K output sizes (the 3% rule), random data on four lanes, and
data whose later segments overflow any on-chip holding of segment output (a compressible
head, an incompressible tail).

Written from the specification, the segment scheduler's page and the reference model, not
from the RTL. Every output is compared byte for byte with the model and inflated by Python's
zlib; nothing may be written outside ``[dst, dst + cap)``, nor, for the jobs whose segments
fit on chip, past the produced bytes (seg4_checks.py, which says why that check is an expected
failure of this release). The 512 KiB and 768 KiB runs are marked long (make test-long);
make test runs the 256 KiB benchmark and random-data jobs and the bring-up overflow case.
"""

import pytest

import seg4_checks
from seg4_checks import xfail_staged

# The specification's figure conditions: level fast, huff dynamic, prime 8K, gzip (as the
# existing figure of test_top_segments.py), on the benchmark's memory (TcSeg4Jobs "bench").
BENCH = {"fmt": "gzip", "level": "fast", "huff": "dynamic"}
TARGET_RATE = 27  # input bytes a cycle, doorbell to completion, the 512 KiB job
SIZE_RULE_PCT = 3  # lanes=4 prime=32K output within 3% of lanes=1


def bench_jobs(size: int, figure: str, target=None) -> list:
    """The benchmark job, then lanes=1 and lanes=4 prime=32K on the same bytes."""
    data = "case:mix512k.bin" if size == 524288 else f"slice=0+{size}"
    return [dict(BENCH, name="bench", input=data, lanes=4, prime=8192, min_segments=4,
                 figure=figure, target=target),
            dict(BENCH, name="lanes1", input=data, lanes=1, prime=0),
            dict(BENCH, name="lanes4_p32k", input=data, lanes=4, prime=32768, min_segments=4)]


BENCH_CASES = [
    pytest.param(524288, "seg4_bench_512k", TARGET_RATE, marks=pytest.mark.long, id="512k"),
    pytest.param(262144, "seg4_bench_256k", None, id="256k"),
]


@xfail_staged
@pytest.mark.parametrize("size,figure,target", BENCH_CASES)
def test_top_seg4_bench(top_build, size, figure, target):
    """The benchmark (512 KiB of the mix, lanes=4, fast, dynamic, prime 8K; 200-cycle reads
    out of order) as a figure against the target of 27 B/cycle, and on the same data, one job
    after the other in one run, lanes=1 and lanes=4 prime=32K: the second's output within 3% of
    the first's (the specification's rule; a failure above it). The 256 KiB version (make
    test) is the same with the first half of the mix, as a figure without a target."""
    params = {"jobs": bench_jobs(size, figure, target), "memory": "bench",
              "size_rule": ["lanes4_p32k", "lanes1", 100 + SIZE_RULE_PCT],
              "size_figure": f"{figure}_size_lanes4_p32k_share"}
    seg4_checks.run_jobs(top_build, 0, params, seed=1701 + size // 65536,
                         name=f"seg4_bench_{size // 1024}k_cfg0")


RANDOM_CASES = [
    pytest.param(524288, marks=pytest.mark.long, id="512k"),
    pytest.param(262144, id="256k"),
]


@pytest.mark.parametrize("size", RANDOM_CASES)
def test_top_seg4_random(top_build, size):
    """Random bytes on four lanes, huff=auto (every block stored, checked on the model's
    stream), fast, prime 8K, gzip, on the benchmark's memory: the rate as a figure (no
    target). Segment output of random bytes is about as large as the segment, which may not
    fit the storage of a held-output scheme, so only [dst, dst + cap) is checked here."""
    jobs = [dict(BENCH, name="random", input=f"random:{size}", huff="auto", lanes=4,
                 prime=8192, min_segments=4, stream={"all": "stored"},
                 figure=f"seg4_random_{size // 1024}k")]
    seg4_checks.run_jobs(top_build, 0, {"jobs": jobs, "memory": "bench"},
                         seed=1711 + size // 65536, name=f"seg4_random_{size // 1024}k_cfg0",
                         past_check=False)


# (configuration, input, lanes, prime, huff, least output of each later segment, memory): each
# later segment's output well above the token buffer's two halves (server 2 x 16K tokens,
# about 128 KB; bring-up 2 x 4K, about 32 KB), whatever split the job layer takes. The
# bring-up case runs on 20-cycle memory: with 200-cycle reads its 8 reads in flight, not the
# placement, bound its rate.
OVERFLOW_CASES = [
    pytest.param(0, "head=text:128K+random:640K", 4, 8192, "dynamic", 140000,
                 {"memory": "bench"}, marks=pytest.mark.long, id="cfg0-768k"),
    pytest.param(1, "head=text:32K+random:160K", 2, 1024, "auto", 40000,
                 {"memory": "plain", "latency": 20}, id="cfg1-192k"),
]


@pytest.mark.parametrize("config,data,lanes,prime,huff,least,memory", OVERFLOW_CASES)
def test_top_seg4_held_overflow(top_build, config, data, lanes, prime, huff, least, memory):
    """A compressible head and an incompressible tail, so that every segment after the first
    produces more than a lane could hold on chip: the job must still complete, bit-exact, its
    writes inside [dst, dst + cap) (the default cap, source size plus an eighth plus 4 KiB),
    with its rate as a figure (no target)."""
    size = sum(int(part.split(":")[1][:-1]) for part in data[5:].split("+"))
    jobs = [dict(BENCH, name="overflow", input=data, lanes=lanes, prime=prime, huff=huff,
                 min_segments=lanes, min_later_out=least,
                 figure=f"seg4_held_overflow_{size}k")]
    seg4_checks.run_jobs(top_build, config, dict(memory, jobs=jobs),
                         seed=1721 + config, name=f"seg4_overflow_{size}k_cfg{config}",
                         past_check=False)
