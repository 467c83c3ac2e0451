"""Multi-segment compress jobs (doc/compressed_output.rst, "Segments"; doc/units/
segment_scheduler.rst): lanes 2, 3, 4 and 0 with prime 0 to 32 KiB, job sizes at the split
edges, the three codings and the three formats, the match of length 258 at distance WIN across
a segment boundary into primed history, errors and staging limits, and the 512 KiB four-lane
rate figure.

Every output is compared byte for byte with the reference model's and inflated by Python's
zlib (which checks the zlib and gzip trailers: the job's combined Adler-32, CRC-32 and
ISIZE); every completion record field (consumed, produced, checksum, status) is checked
against the model. The expectations are the specification's (``build_limits`` off), so while
the build answers multi-segment jobs with UNSUPPORTED these tests fail, and are marked as
expected failures by ``xfail_unbuilt``, decided from the testbench's statement of the build's
limits (amp_predictor.unsupported). Once that statement no longer lists multi-segment jobs,
the mark is gone and the tests must pass.
"""

import json
import sys

import pytest

import amp_sim

for _d in (amp_sim.TB_DIR, amp_sim.MODEL_DIR, amp_sim.CASES_DIR):
    if str(_d) not in sys.path:
        sys.path.insert(0, str(_d))

import ampmodel  # noqa: E402
import seg_cases  # noqa: E402
from amp_predictor import unsupported  # noqa: E402
from ampmodel.records import Opcode, make_desc  # noqa: E402
from ampmodel.segment import split_segments  # noqa: E402

SEGMENTS_BUILT = not unsupported(make_desc(opcode=Opcode.COMPRESS, lanes=2, src_len=65537))

xfail_unbuilt = pytest.mark.xfail(
    not SEGMENTS_BUILT, strict=True,
    reason="multi-lane segmenting is not built: jobs of more than one segment complete with "
           "UNSUPPORTED (doc/known_issues.rst)")

# (fmt, huff) rotated over the jobs of a test, so that every lanes value sees each format and
# each coding.
CODINGS = (("raw", "fixed"), ("zlib", "dynamic"), ("gzip", "auto"), ("gzip", "dynamic"))
PRIMES = {0: (0, 1024, 8192, 32768), 1: (0, 1024, 4096)}
# Smallest job with n segments: n started 64 KiB units (doc/compressed_output.rst).
MIN_BYTES = {1: 1, 2: 65537, 3: 131073, 4: 196609}


def _segments(config: int, size: int, lanes: int, prime: int) -> int:
    return len(split_segments(size, lanes, prime, ampmodel.get_config(config)))


def lane_jobs(config: int, lanes: int) -> list:
    cfg = ampmodel.get_config(config)
    want = lanes or cfg.num_cmp_lanes
    jobs = []
    for k, prime in enumerate(PRIMES[config]):
        size = MIN_BYTES[want] + 12345 * k
        fmt, huff = CODINGS[(k + lanes) % len(CODINGS)]
        jobs.append({"input": f"mix:{size}", "fmt": fmt, "huff": huff, "lanes": lanes,
                     "prime": prime, "level": "default" if k == 1 else "fast",
                     "queue": k % 2, "src_offset": 7 * k, "dst_offset": 5 * k})
        if _segments(config, size, lanes, prime) != want:
            raise AssertionError(f"{size} bytes on lanes {lanes}: not {want} segments")
    return jobs


LANE_CASES = [pytest.param(0, lanes, {"latency": 100}, id=f"cfg0-lanes{lanes}")
              for lanes in (2, 3)]
LANE_CASES += [pytest.param(0, 4, {"backpressure": 0.2}, id="cfg0-lanes4")]
LANE_CASES += [pytest.param(0, 0, {"together": True, "queues": 2}, id="cfg0-lanes0")]
LANE_CASES += [pytest.param(1, 2, {"latency": 100}, id="cfg1-lanes2"),
               pytest.param(1, 0, {"together": True, "queues": 2}, id="cfg1-lanes0")]


def test_top_segments_cases():
    """The inputs hold what the tests below are built for, by the model alone (no simulation,
    so no expected-failure mark hides a case that went wrong): each lanes job has one segment
    per lane, and segment 1 of the far-match job starts with the 258-byte match at WIN."""
    for case in LANE_CASES:
        config, lanes, _ = case.values
        lane_jobs(config, lanes)
    for case in (ONE_LANE_TWO_SEGMENTS, ONE_LANE_1M):
        check_one_lane(case)
    for config in (0, 1):
        cfg = ampmodel.get_config(config)
        data = seg_cases.boundary_far_match(cfg)
        for level in (0, 1):
            seg_cases.expect_boundary_match(data, cfg, 2, cfg.WIN, level)


@xfail_unbuilt
@pytest.mark.parametrize("config,lanes,extra", LANE_CASES)
def test_top_segments_lanes(top_build, config, lanes, extra):
    """One job per prime length, each just past the size that gives one segment per lane;
    with ``together`` all jobs at once on two queues (two or more multi-lane jobs in flight),
    with a small single-segment job of another queue among them."""
    jobs = lane_jobs(config, lanes)
    if extra.get("together"):
        jobs.append({"input": "text:3000", "lanes": 1, "queue": 1, "fmt": "zlib"})
    params = dict(extra, config=config, jobs=jobs, build_limits=False)
    amp_sim.run(top_build(config), "tc_cmp_jobs", "TcCmpJobs", params, seed=171 + lanes,
                name=f"seg_lanes{lanes}_cfg{config}")


EDGE_JOBS = [
    {"input": "mix:65536", "lanes": 2, "prime": 8192, "fmt": "gzip"},
    {"input": "mix:65537", "lanes": 2, "prime": 8192, "fmt": "zlib", "huff": "dynamic"},
    {"input": "mix:131073", "lanes": 3, "prime": 1024, "fmt": "raw", "huff": "auto"},
    {"input": "mix:524289", "lanes": 1, "prime": 32768, "fmt": "gzip", "huff": "dynamic"},
]
# The one-segment side of the one-lane edge: 524288 bytes, one segment whatever the prime
# (a job's first segment is never primed). In make test the 512 KiB one-lane job of
# test_top_compress_rate_mix512k is that segment (prime 0: the same split, checked below);
# make test-long also runs it with prime 32 KiB.
EDGE_512K = {"input": "mix:524288", "lanes": 1, "prime": 32768, "fmt": "raw", "huff": "fixed"}


def test_top_segments_edge_512k_split():
    """By the model alone: 524288 bytes on one lane are one unprimed segment with prime 0 and
    with prime 32 KiB (the rate test's job and EDGE_512K split alike), 524289 are two."""
    cfg = ampmodel.get_config(0)
    for prime in (0, EDGE_512K["prime"]):
        segs = split_segments(524288, 1, prime, cfg)
        if [(s.size, s.prime) for s in segs] != [(524288, 0)]:
            raise AssertionError(f"524288 bytes, prime {prime}: segments {segs}")
    if len(split_segments(524289, 1, EDGE_512K["prime"], cfg)) != 2:
        raise AssertionError("524289 bytes on one lane: not two segments")


@xfail_unbuilt
def test_top_segments_edges(top_build):
    """Sizes at the split edges (server): 65536 and 65537 bytes on two lanes (one segment,
    then two), 131073 on three, 524289 on one lane (two segments one after the other, the
    second of one byte primed with 32 KiB)."""
    params = {"config": 0, "jobs": EDGE_JOBS, "build_limits": False}
    amp_sim.run(top_build(0), "tc_cmp_jobs", "TcCmpJobs", params, seed=181,
                name="seg_edges_cfg0")


@pytest.mark.long
@xfail_unbuilt
def test_top_segments_edge_512k(top_build):
    """524288 bytes on one lane with prime 32 KiB: one segment (make test-long)."""
    params = {"config": 0, "jobs": [EDGE_512K], "build_limits": False}
    amp_sim.run(top_build(0), "tc_cmp_jobs", "TcCmpJobs", params, seed=185,
                name="seg_edge_512k_cfg0")


# One-lane jobs of two segments one after the other, the second a whole segment primed from
# the first: (bytes, the segment sizes the model gives). make test runs the second segment at
# 64 KiB (the same two segments in a row on one lane, the second primed from the first);
# make test-long runs the 1 MiB job of two 512 KiB segments.
ONE_LANE_TWO_SEGMENTS = 589824, (524288, 65536)
ONE_LANE_1M = 1048576, (524288, 524288)


def check_one_lane(case):
    size, segments = case
    sizes = tuple(s.size for s in split_segments(size, 1, 8192, ampmodel.get_config(0)))
    if sizes != segments:
        raise AssertionError(f"{size} bytes on one lane: segments {sizes}, not {segments}")


def one_lane_two_segments(top_build, case, name):
    check_one_lane(case)
    size = case[0]
    jobs = [{"input": f"mix:{size}", "lanes": 1, "prime": 8192, "fmt": "zlib"}]
    amp_sim.run(top_build(0), "tc_cmp_jobs", "TcCmpJobs",
                {"config": 0, "jobs": jobs, "build_limits": False}, seed=182, name=name)


@xfail_unbuilt
def test_top_segments_576k(top_build):
    """A job of 576 KiB on one lane (a 512 KiB segment, then a 64 KiB one primed with 8 KiB of
    the first, one after the other), zlib, fixed."""
    one_lane_two_segments(top_build, ONE_LANE_TWO_SEGMENTS, "seg_576k_cfg0")


@pytest.mark.long
@xfail_unbuilt
def test_top_segments_1m(top_build):
    """One 1 MiB job on one lane (two 512 KiB segments one after the other), zlib, fixed;
    make test-long (test_top_segments_576k runs the same sequence in make test)."""
    one_lane_two_segments(top_build, ONE_LANE_1M, "seg_1m_cfg0")


@xfail_unbuilt
@pytest.mark.parametrize("config", (0, 1), ids=("cfg0", "cfg1"))
def test_top_segments_far_match(top_build, config, tmp_path):
    """The corner case: segment 1 of a two-lane job primed with WIN bytes starts with a match
    of length 258 at distance exactly WIN (32768 server, 4096 bring-up) into its primed
    history; checked in the model's tokens before the run, then at level fast and default."""
    cfg = ampmodel.get_config(config)
    data = seg_cases.boundary_far_match(cfg)
    for level in (0, 1):
        seg_cases.expect_boundary_match(data, cfg, 2, cfg.WIN, level)
    path = tmp_path / "far258_boundary.bin"
    path.write_bytes(data)
    jobs = [{"input": f"file:{path}", "lanes": 2, "prime": cfg.WIN, "fmt": "gzip",
             "huff": "dynamic"},
            {"input": f"file:{path}", "lanes": 2, "prime": cfg.WIN, "fmt": "zlib",
             "huff": "fixed", "level": "default"}]
    amp_sim.run(top_build(config), "tc_cmp_jobs", "TcCmpJobs",
                {"config": config, "jobs": jobs, "build_limits": False}, seed=183 + config,
                name=f"seg_far258_cfg{config}")


class LanesNotStopped(AssertionError):
    """The job's other lanes read too much of its source after the read error (the record,
    the output and the next job were right)."""


# The read error's share bounds (0.6, bring-up 0.8) are the test's own: the scheduler page
# stops the job's other lanes at the failing feeder's read error and gives no bound.
ERROR_CASES = [pytest.param(0, "read_err", {}, id="cfg0-read_err"),
               pytest.param(0, "abort", {}, id="cfg0-abort"),
               pytest.param(0, "overflow", {}, id="cfg0-overflow"),
               pytest.param(1, "read_err", {"lanes": 2, "prime": 4096, "size": 200000,
                                            "err_seg": 1, "stop_share": 0.8},
                            id="cfg1-read_err"),
               pytest.param(1, "overflow", {}, id="cfg1-overflow")]


@xfail_unbuilt
@pytest.mark.parametrize("config,case,extra", ERROR_CASES)
def test_top_segments_errors(top_build, config, case, extra):
    """Read error in segment 2 (bring-up: segment 1 of two), abort with three lanes of the job
    reading, and staging-slot overflow with guard bytes (tc_seg_errors.py)."""
    name = f"seg_err_{case}_cfg{config}"
    params = dict(extra, config=config, case=case)
    result = amp_sim.build_root() / "seg_errors" / f"{name}.json"
    if case == "read_err":
        result.parent.mkdir(parents=True, exist_ok=True)
        result.unlink(missing_ok=True)
        params["result_file"] = str(result)
    amp_sim.run(top_build(config), "tc_seg_errors", "TcSegErrors", params,
                seed=191 + config, name=name)
    if case == "read_err":
        share = json.loads(result.read_text())["share"]
        bound = float(extra.get("stop_share", 0.6))
        if share >= bound:
            raise LanesNotStopped(f"{name}: the job read {share:.3f} of its source ranges, not "
                                  f"under {bound}: the other lanes did not stop after the "
                                  f"read error")


@xfail_unbuilt
def test_top_segments_rate_512k(top_build):
    """The specification's figure: 512 KiB of the mix, lanes=4, fast, dynamic, prime 8K,
    200-cycle reads out of order across IDs; written to the figure report."""
    amp_sim.run(top_build(0), "tc_seg_rate", "TcSegRate", {"config": 0}, seed=199,
                name="seg_rate_512k_cfg0")


# A multi-segment job with jobs behind it in dispatch order (all posted at once on one queue,
# and on two): (name, the multi-segment job's coding, the codings of the small jobs behind it).
# A coding with "@n" is a job of n segments (4 KiB more than the least that gives n) behind
# the first, waiting for its result (one multi-segment job at a time).
SEG_BEHIND = (("stored_then_all", "stored", ("stored", "fixed", "dynamic", "auto")),
              ("dynamic_then_stored", "dynamic", ("stored",)),
              ("stored_then_multi", "stored", ("fixed@2", "stored", "dynamic@2", "auto@2",
                                               "stored@2")))


# (configuration, lanes of the multi-segment job): two segments in both configurations, and
# four (every lane) in the server configuration.
SEG_BEHIND_LANES = ((0, 2), (1, 2), (0, 4))


@pytest.mark.parametrize("queues", (1, 2))
@pytest.mark.parametrize("name,first,behind", [pytest.param(*c, id=c[0]) for c in SEG_BEHIND])
@pytest.mark.parametrize("config,lanes", [pytest.param(c, n, id=f"{c}" if n == 2 else f"{c}-l{n}")
                                          for c, n in SEG_BEHIND_LANES])
def test_top_segments_jobs_behind(top_build, config, lanes, name, first, behind, queues):
    """A job of ``lanes`` segments (prime 4K; 4 KiB more than the least that gives ``lanes``
    segments) with small jobs of the named codings posted behind it at once: every job
    completes and every output equals the model's (the scoreboards; a hang is caught by the
    cycle watchdog)."""
    first_kib = 64 * (lanes - 1) + 4
    if _segments(config, first_kib * 1024, lanes, 4096) != lanes:
        raise AssertionError(f"{first_kib} KiB on {lanes} lanes: not {lanes} segments")
    jobs = [{"input": f"text:{first_kib}K", "fmt": "zlib", "huff": first, "lanes": lanes,
             "prime": 4096, "queue": 0}]
    for i, coding in enumerate(behind):
        huff, _, segs = coding.partition("@")
        segs = int(segs or 1)
        # A job of several segments: 4 KiB more than the least that gives it ``segs``.
        size = 64 * (segs - 1) + 4 if segs > 1 else 3 + i
        fmt = "raw" if segs == 1 else ("zlib", "gzip")[i % 2]
        if segs > 1 and _segments(config, size * 1024, segs, 1024) != segs:
            raise AssertionError(f"{size} KiB on {segs} lanes: not {segs} segments")
        jobs.append({"input": f"text:{size}K", "fmt": fmt, "huff": huff,
                     "level": "default", "lanes": segs, "prime": 1024 if segs > 1 else 0,
                     "queue": (i + 1) % queues})
    amp_sim.run(top_build(config), "tc_cmp_jobs", "TcCmpJobs",
                {"config": config, "jobs": jobs, "together": True, "queues": queues},
                seed=441 + config + 2 * queues + (lanes - 2),
                name=f"seg_behind_{name}{'' if lanes == 2 else f'_l{lanes}'}_q{queues}"
                     f"_cfg{config}")


@pytest.mark.parametrize("first", ("stored", "dynamic"))
@pytest.mark.parametrize("config,lanes", [pytest.param(1, 2, id="cfg1"),
                                          pytest.param(0, 4, id="cfg0-l4")])
def test_top_segments_behind_delays(top_build, config, lanes, first):
    """Jobs behind a multi-segment job posted at several moments of its run
    (tc_seg_behind.TcSegBehind): all complete with the model's output."""
    amp_sim.run(top_build(config), "tc_seg_behind", "TcSegBehind",
                {"config": config, "first": first, "lanes": lanes},
                seed=471 + config + 2 * (first == "dynamic"),
                name=f"seg_behind_delays_{first}_cfg{config}")
