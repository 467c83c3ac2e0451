"""Debug and performance unit at the top level (doc/registers.rst, doc/units/debug_perf.rst):
counters against the model's counts of known jobs, counter control, preload and overflow, the
job trace ring, the on-chip trace with each trigger kind, halt, step and resume on compress
and inflate jobs, and the cost of counters and trace in cycles.

Parts of the specification that the unit does not have yet (doc/known_issues.rst) are still
checked: the simulation writes what it found to a result file, every other check must pass,
and the test is then reported as an expected failure that names what is missing."""

import json
import os

import pytest

import amp_sim

# Added to every seed: AMP_SEED_OFFSET=n reruns the same tests on other seeds.
SEED_OFFSET = int(os.environ.get("AMP_SEED_OFFSET", "0"))
CONFIGS = [pytest.param(c, id=f"cfg{c}") for c in (0, 1)]
# Events whose mismatches are collected apart from the others (the inflate lane's own taps);
# since they are tapped, a mismatch of theirs fails the test like any other.
UNTAPPED_EVENTS = ("INF_SYMBOLS", "INF_BLOCKS")
RESP_OKAY = 0


def _result_file(label: str):
    path = amp_sim.build_root() / "dbg_results" / f"{label}.json"
    path.parent.mkdir(parents=True, exist_ok=True)
    if path.exists():
        path.unlink()
    return path


@pytest.mark.parametrize("job", ("compress", "inflate"))
@pytest.mark.parametrize("config", CONFIGS)
def test_top_dbg_counts(top_build, config, job):
    label = f"dbg_counts_{job}_cfg{config}"
    result = _result_file(label)
    amp_sim.run(top_build(config), "tc_dbg_counts", "TcDbgCounts",
                {"config": config, "job": job, "untapped": list(UNTAPPED_EVENTS),
                 "result_file": str(result)},
                seed=SEED_OFFSET + 301 + config + 2 * (job == "inflate"), name=label)
    misses = json.loads(result.read_text())["untapped_misses"]
    assert not misses, f"events not counted: {misses}"


@pytest.mark.parametrize("config", CONFIGS)
def test_top_dbg_controls(top_build, config):
    amp_sim.run(top_build(config), "tc_dbg_controls", "TcDbgControls",
                {"config": config, "overflow": True}, seed=SEED_OFFSET + 311 + config,
                name=f"dbg_controls_cfg{config}")


@pytest.mark.parametrize("config", CONFIGS)
def test_top_dbg_ring(top_build, config):
    amp_sim.run(top_build(config), "tc_dbg_ring", "TcDbgRing", {"config": config},
                seed=SEED_OFFSET + 321 + config, name=f"dbg_ring_cfg{config}")


TRIGGERS = ("queue", "job_id", "error", "error_any", "none")


@pytest.mark.parametrize("trigger", TRIGGERS)
def test_top_dbg_trace(top_build, trigger):
    """Server configuration for the triggers; the continuous trace in bring-up, whose
    256 entries wrap in fewer jobs."""
    config = 1 if trigger == "none" else 0
    amp_sim.run(top_build(config), "tc_dbg_trace", "TcDbgTrace",
                {"config": config, "trigger": trigger},
                seed=SEED_OFFSET + 331 + TRIGGERS.index(trigger),
                name=f"dbg_trace_{trigger}_cfg{config}")


def _halt(top_build, config, job, where):
    label = f"dbg_halt_{where}_{job}_cfg{config}"
    result = _result_file(label)
    amp_sim.run(top_build(config), "tc_dbg_halt", "TcDbgHalt",
                {"config": config, "job": job, "where": where, "result_file": str(result)},
                seed=SEED_OFFSET + 341 + config + 2 * (job == "inflate"), name=label)
    window = json.loads(result.read_text())["window"]
    assert window.get("halted") == RESP_OKAY, \
        f"debug window reads while halted answer {window.get('halted')}, not OKAY"


@pytest.mark.parametrize("job", ("compress", "inflate"))
def test_top_dbg_halt_job(top_build, job):
    _halt(top_build, 0, job, "job")


@pytest.mark.parametrize("job", ("compress", "inflate"))
def test_top_dbg_halt_block(top_build, job):
    _halt(top_build, 1, job, "block")


def test_top_dbg_cost(top_build):
    amp_sim.run(top_build(0), "tc_dbg_cost", "TcDbgCost",
                {"config": 0, "cmp_bytes": 65536, "inf_bytes": 32768},
                seed=SEED_OFFSET + 351, name="dbg_cost_cfg0")


@pytest.mark.parametrize("job", ("inflate", "compress"))
@pytest.mark.parametrize("config", CONFIGS)
def test_top_dbg_halt_window(top_build, config, job):
    """Window contents while halted: inflate history against the job's output, code tables
    against the model's last dynamic block (tc_dbg_halt_window.TcDbgHaltWindow)."""
    amp_sim.run(top_build(config), "tc_dbg_halt_window", "TcDbgHaltWindow",
                {"config": config, "job": job},
                seed=SEED_OFFSET + 361 + config + 2 * (job == "compress"),
                name=f"dbg_halt_window_{job}_cfg{config}")


@pytest.mark.parametrize("config", CONFIGS)
def test_top_dbg_halt_block_window(top_build, config):
    """Histograms and code tables of each closed block at the block boundaries of a compress
    job (tc_dbg_halt_window.TcDbgHaltWindow, ``where`` block)."""
    amp_sim.run(top_build(config), "tc_dbg_halt_window", "TcDbgHaltWindow",
                {"config": config, "job": "compress", "where": "block"},
                seed=SEED_OFFSET + 371 + config, name=f"dbg_halt_block_window_cfg{config}")


@pytest.mark.parametrize("config", CONFIGS)
def test_top_dbg_win_hash(top_build, config):
    """Hash-table rows through WIN_HASH at a job boundary against the model's table of a
    level-fast and a level-default job (tc_dbg_win_hash.TcDbgWinHash)."""
    amp_sim.run(top_build(config), "tc_dbg_win_hash", "TcDbgWinHash", {"config": config},
                seed=SEED_OFFSET + 381 + config, name=f"dbg_win_hash_cfg{config}")


@pytest.mark.long
def test_top_dbg_cost_bench_compress(top_build):
    """Counters and trace on against off on the 512 KiB compress benchmark (lanes 4, fast,
    dynamic, prime 8K, gzip, 200-cycle reads); three 512 KiB jobs, so under the ``long``
    marker (not in make test)."""
    amp_sim.run(top_build(0), "tc_dbg_cost_bench", "TcDbgCostBench",
                {"config": 0, "bench": "compress"}, seed=SEED_OFFSET + 391,
                name="dbg_cost_bench_compress_cfg0")


def test_top_dbg_cost_bench_inflate(top_build):
    """Counters and trace on against off on the inflate benchmark (zlib level-6 streams of
    the mix, both lanes busy, 200-cycle reads)."""
    amp_sim.run(top_build(0), "tc_dbg_cost_bench", "TcDbgCostBench",
                {"config": 0, "bench": "inflate"}, seed=SEED_OFFSET + 392,
                name="dbg_cost_bench_inflate_cfg0")


# Expected failures of this tree (doc/known_issues.rst), one reason each; the marks go when
# the trace, histogram and halt changes of the debug unit are merged.
TRIG_CASES = ("queue_dispatch", "job_id", "error_axi", "post_depth")


@pytest.mark.parametrize("case", TRIG_CASES)
def test_top_dbg_trig(top_build, case):
    """Trace triggers on every entry that carries their field, and a POST_DEPTH above the
    trace size (tc_dbg_trig.TcDbgTrig); bring-up, whose 256 entries fill in fewer jobs."""
    amp_sim.run(top_build(1), "tc_dbg_trig", "TcDbgTrig", {"config": 1, "case": case},
                seed=SEED_OFFSET + 401 + TRIG_CASES.index(case), name=f"dbg_trig_{case}_cfg1")


def test_top_dbg_lat_wrap(top_build):
    """Read latencies above 65,536 cycles count in the last AXI_RD_LAT_BIN bin
    (tc_dbg_lat_wrap.TcDbgLatWrap); bring-up."""
    amp_sim.run(top_build(1), "tc_dbg_lat_wrap", "TcDbgLatWrap",
                {"config": 1, "watchdog": 200000}, seed=SEED_OFFSET + 411,
                name="dbg_lat_wrap_cfg1")


STEP_CASES = ("step_one", "no_dispatch")


@pytest.mark.parametrize("case", STEP_CASES)
def test_top_dbg_step_one(top_build, case):
    """One DBG_STEP runs one block on one lane; HALT_BLOCK dispatches no job
    (tc_dbg_step_one.TcDbgStepOne); bring-up, two compression lanes."""
    amp_sim.run(top_build(1), "tc_dbg_step_one", "TcDbgStepOne", {"config": 1, "case": case},
                seed=SEED_OFFSET + 421 + STEP_CASES.index(case),
                name=f"dbg_step_one_{case}_cfg1")
