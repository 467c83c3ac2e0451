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
