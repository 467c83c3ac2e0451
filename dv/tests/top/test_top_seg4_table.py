"""Jobs that overlap at the job layer (doc/units/segment_scheduler.rst, "Job layer" and
"Scheduler function"; the four-lane rate work: a job table of two entries, lanes that never
idle between jobs): two multi-segment jobs back to back, on one queue and on two (and on one
queue in bring-up), and a multi-segment job with whole small jobs behind it on other queues.

Written from the specification and the segment scheduler's page, not from the RTL. The runs
use TcSeg4Overlap (TcSeg4Jobs: every output byte for byte against the model and inflated by
Python's zlib, every record field against the model, writes inside [dst, dst + cap) and none
after a job's record), on the benchmark's memory (200-cycle reads out of order across IDs,
200-cycle write responses). What the job table adds is checked here from the testbench's
observations: the AR cycles of each segment's source reads and the cycles of each completion
record's AW and last W beat.

The bound of the lane-idle check, from the schedule the specification gives a segment's end:
after a lane's last source read its bytes return one read latency later (200 cycles) and are
searched in 32 cycles (a 256-byte burst at 8 B a cycle); what may follow the search is the
last block's table build (the table builder issues a table at least every 250 cycles) and
its encode (the tail-block rule leaves at most G + 257 = 2,305 bytes, so at most 2,305 tokens,
289 cycles at 8 tokens a cycle). A lane that never idles between jobs has the next job's
descriptor, split and first source reads overlap that tail and the last write responses, so
its next source read comes at most 200 + 32 + 250 + 289 = 771 cycles after its last one; the
check allows 800. The lanes are matched in order: the k-th earliest first read of the small
jobs against the k-th earliest last read of the multi-segment job's segments (a lane freed
k-th can start at most the k-th next job), which needs no lane number from the design.
"""

import json
import sys

import pytest

import amp_sim

for _d in (amp_sim.TB_DIR,):
    if str(_d) not in sys.path:
        sys.path.insert(0, str(_d))

from amp_figures import AmpFigures  # noqa: E402

LANE_GAP_BOUND = 800  # cycles, derived above
SMALL_QUEUES = 4
SMALL_JOBS = 8


class JobsNotOverlapped(AssertionError):
    """Every check of the run passed, but the second multi-segment job's first source read
    came after the first job's completion record."""


class LanesIdle(AssertionError):
    """A lane's next source read came later than the bound after its last one."""


def run_overlap(top_build, config: int, params: dict, seed: int, name: str):
    """Runs TcSeg4Overlap and returns (summary rows, the simulation's failure or None): the
    summary is written before the end-of-test checks, so the overlap is measured also when
    a scoreboard check fails; the caller raises that failure after its own checks."""
    folder = amp_sim.build_root() / "summaries"
    folder.mkdir(parents=True, exist_ok=True)
    summary = folder / f"{name}.json"
    if summary.exists():
        summary.unlink()
    failure = None
    try:
        amp_sim.run(top_build(config), "tc_seg4_overlap", "TcSeg4Overlap",
                    dict(params, config=config, summary=str(summary)), seed=seed, name=name)
    except AssertionError as exc:
        failure = exc
    if not summary.is_file():
        raise AssertionError(f"{name}: no summary {summary}"
                             + (f" ({failure})" if failure else ""))
    return {row["name"]: row for row in json.loads(summary.read_text())["jobs"]}, failure


def first_read(row) -> int:
    spans = [s for s in row["segment_reads"] if s]
    if not spans:
        raise AssertionError(f"{row['name']}: no source read seen")
    return min(s[0] for s in spans)


def figures() -> AmpFigures:
    return AmpFigures(str(amp_sim.build_root()))


TWO_JOBS = [{"name": "first", "input": "slice=0+262144", "lanes": 4, "prime": 8192,
             "huff": "fixed", "fmt": "gzip", "min_segments": 4, "queue": 0},
            {"name": "second", "input": "slice=262144+262144", "lanes": 4, "prime": 32768,
             "huff": "fixed", "fmt": "zlib", "min_segments": 4}]
# Bring-up: two jobs of two segments (140,000 bytes each), on 20-cycle memory (with 200-cycle
# reads its 8 reads in flight, not the job layer, bound the rate).
TWO_JOBS_BRINGUP = [{"name": "first", "input": "slice=0+140000", "lanes": 2, "prime": 1024,
                     "huff": "fixed", "fmt": "gzip", "min_segments": 2, "queue": 0},
                    {"name": "second", "input": "slice=262144+140000", "lanes": 2,
                     "prime": 4096, "huff": "fixed", "fmt": "zlib", "min_segments": 2}]
MEMORY = {0: {"memory": "bench"}, 1: {"memory": "plain", "latency": 20}}


@pytest.mark.parametrize("config,queues", [(0, 1), (0, 2), (1, 1)],
                         ids=("cfg0-q1", "cfg0-q2", "cfg1-q1"))
def test_top_seg4_table_back_to_back(top_build, config, queues):
    """Two multi-segment jobs (server: four-lane jobs of 256 KiB; bring-up: two-lane jobs of
    140,000 bytes; fixed codes, so that the blocks do not depend on the tail rule), the
    second posted once every segment of the first has read its source, on the first job's
    queue or on a second queue. With a job table of two entries the second job's search
    starts while the first one's tail runs: its first source read comes before the first
    job's completion record (AW). Both outputs equal the model's and inflate."""
    two = TWO_JOBS if config == 0 else TWO_JOBS_BRINGUP
    jobs = [dict(two[0]), dict(two[1], queue=queues - 1)]
    params = dict(MEMORY[config], jobs=jobs, mode="together", after_first=True, queues=queues)
    name = f"seg4_table_back_to_back_q{queues}_cfg{config}"
    rows, failure = run_overlap(top_build, config, params, seed=1751 + queues + 4 * config,
                                name=name)
    if failure:
        raise failure
    start = first_read(rows["second"])
    record = rows["first"]["record_aw_cycle"]
    cfg_name = ("server", "bringup")[config]
    figures().write(f"seg4_table_overlap_q{queues}_{cfg_name}", record - start, "cycles", None,
                    better="high",
                    note="job 1's record AW minus job 2's first source read (positive: job 2 "
                         "started before job 1 completed); two multi-segment fixed jobs, "
                         + ("200-cycle memory" if config == 0 else "20-cycle memory"))
    if start >= record:
        raise JobsNotOverlapped(f"{name}: job 2's first source read at cycle {start}, job 1's "
                                f"record AW at {record} (W at "
                                f"{rows['first']['record_cycle']})")


def small_jobs() -> list:
    jobs = []
    for i in range(SMALL_JOBS):
        jobs.append({"name": f"small{i}", "input": f"slice={65536 * i + 4096}+4096",
                     "lanes": 1, "prime": 0, "huff": ("dynamic", "fixed")[i % 2],
                     "fmt": ("raw", "zlib", "gzip")[i % 3], "queue": 1 + i % SMALL_QUEUES})
    return jobs


@pytest.mark.xfail(strict=True, raises=LanesIdle,
                   reason="a lane takes its next job only once its own encoder is done (its "
                          "feeder and match lane idle through the lane's last table builds "
                          "and encoding), so each lane's next source read comes 2,500 to "
                          "4,000 cycles after its last, past the 800-cycle bound")
def test_top_seg4_table_small_behind(top_build):
    """A four-lane dynamic job of 256 KiB (prime 8K, gzip) on queue 0, then, once each of
    its segments has read its source, eight whole 4 KiB jobs (lanes=1) on four other queues:
    every lane's next source read comes within the bound of the module text (800 cycles)
    after its last source read of the four-lane job, so no small job is held behind the job
    layer; the largest gap is a figure. Every output equals the model's."""
    jobs = [{"name": "multi", "input": "slice=0+262144", "lanes": 4, "prime": 8192,
             "huff": "dynamic", "fmt": "gzip", "min_segments": 4, "queue": 0}]
    jobs += small_jobs()
    params = {"jobs": jobs, "mode": "together", "after_first": True, "memory": "bench",
              "queues": 1 + SMALL_QUEUES}
    name = "seg4_table_small_behind_cfg0"
    rows, failure = run_overlap(top_build, 0, params, seed=1761, name=name)
    lasts = sorted(s[1] for s in rows["multi"]["segment_reads"] if s)
    if len(lasts) != 4:
        raise AssertionError(f"{name}: source reads seen in {len(lasts)} of 4 segments")
    firsts = sorted(first_read(rows[j["name"]]) for j in jobs[1:])
    gaps = [f - t for f, t in zip(firsts, lasts)]
    figures().write("seg4_table_lane_next_read_gap_server", max(gaps), "cycles", None,
                    better="low",
                    note=f"per lane, in order: {gaps}; bound {LANE_GAP_BOUND} (module text of "
                         f"test_top_seg4_table.py); four-lane dynamic 256 KiB job, then eight "
                         f"4 KiB jobs on four queues, 200-cycle memory")
    problems = [f"lane freed {k}-th: last read of the four-lane job at {t}, next job's first "
                f"read at {f} ({f - t} cycles)"
                for k, (f, t) in enumerate(zip(firsts, lasts)) if f - t > LANE_GAP_BOUND]
    # A wrong answer fails the test whatever the lanes did (the expected failure is
    # LanesIdle alone).
    if failure:
        raise failure
    if problems:
        raise LanesIdle(f"{name}: " + "; ".join(problems))
