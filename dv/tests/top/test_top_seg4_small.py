"""Many small compress jobs: 64 KiB and 4 KiB jobs over 16 queues, lanes=1 each, posted at once
on the benchmark's memory, so that whole jobs keep all four lanes busy (doc/units/
segment_scheduler.rst: jobs of one segment go whole to free lanes). The aggregate input bytes a
cycle, from the first doorbell to the last record, is a figure (design aim 28, not a
specification target, so not a pass/fail line); that four jobs ran at once is checked.

Written from the specification and the segment scheduler's page, not from the RTL. Every
output is compared byte for byte with the model and inflated by Python's zlib; no job writes
outside [dst, dst + cap) or at or past its produced bytes (jobs of one segment). The long
version (make test-long) posts four times the 64 KiB jobs and twice the 4 KiB jobs.
"""

import pytest

import seg4_checks

QUEUES = 16
FORMATS = ("raw", "zlib", "gzip")
MIX_BYTES = 524288


def small_jobs(big: int, small: int, big_every: int) -> list:
    """Per queue ``big`` jobs of 64 KiB (on every ``big_every``-th queue) and ``small`` of
    4 KiB (level fast, huff dynamic, one lane), each a different slice of the mix, queue by
    queue in posting order."""
    jobs = []
    n = 0
    for q in range(QUEUES):
        for k in range(big + small):
            if k < big and q % big_every:
                continue
            size = 65536 if k < big else 4096
            off = (n * 36864 + 4096 * q) % (MIX_BYTES - size)
            jobs.append({"name": f"q{q}_{k}_{size // 1024}k", "input": f"slice={off}+{size}",
                         "lanes": 1, "prime": 0, "huff": "dynamic", "level": "fast",
                         "fmt": FORMATS[n % len(FORMATS)], "queue": q})
            n += 1
    return jobs


# (64 KiB jobs a queue, 4 KiB jobs a queue, 64 KiB jobs on every n-th queue): make test's
# version has 8 jobs of 64 KiB and 32 of 4 KiB (640 KiB), the long one 32 and 64 (2.25 MiB).
SMALL_CASES = [pytest.param(1, 2, 2, id="short"),
               pytest.param(2, 4, 1, marks=pytest.mark.long, id="long")]


@pytest.mark.parametrize("big,small,big_every", SMALL_CASES)
def test_top_seg4_small_jobs(top_build, request, big, small, big_every):
    jobs = small_jobs(big, small, big_every)
    case = request.node.callspec.id
    params = {"jobs": jobs, "mode": "together", "memory": "bench", "queues": QUEUES,
              "min_concurrent": 4, "aggregate": f"small_jobs_{case}_aggregate_rate",
              "aim": 28}
    seg4_checks.run_jobs(top_build, 0, params, seed=1761 + big, name=f"seg4_small_{case}_cfg0")
