"""Zstandard decompress jobs (format 3) at the frame layer's block-size and content-size
corners, both configurations (tc_zstd_block_edges.TcZstdBlockEdges, sources and expected
answers from dv/tests/cases/gen_zstd_block_edges.py): empty raw and RLE blocks first, last,
between others and alone; RLE blocks of 1 byte and of the block maximum (128 KiB, and the
window's); raw blocks of 1 byte and of the window; runs of tiny blocks and frames; blocks one
over the maximum (ZSTD_BLOCK_SIZE); Frame_Content_Size of every field size equal to the
content and off by one either way after a raw, RLE, compressed or empty last block
(ZSTD_CONTENT_SIZE at the last block header); the content checksum right and wrong
(ZSTD_CHECKSUM) after an empty last block; several frames and skippable frames in one job.
Every error job is followed on its queue by a valid one.

Expected answers come from the rule of doc/descriptors.rst, section "Zstandard frames", with
the zstandard package (valid frames decoded, failing ones rejected) and xxhash (checksums); the
reference model must agree with them before the run.
"""

import json
import os
import sys
from pathlib import Path

import pytest

REPO = Path(__file__).resolve().parents[3]
sys.path[:0] = [str(REPO / "dv" / d) for d in ("model", "tests/cases")]

import amp_sim  # noqa: E402
import gen_zstd_block_edges as edges  # noqa: E402

SEED_OFFSET = int(os.environ.get("AMP_SEED_OFFSET", "0"))
GROUPS = tuple(edges.GROUPS)
# Groups run again under memory stalls: (the group whose jobs they take, test parameters):
# 150-cycle reads, 40-cycle write responses, 30% paused cycles on every AXI channel.
STALLED = {f"{g}_stall": (g, {"latency": 150, "wr_latency": 40, "backpressure": 0.3})
           for g in ("empty_blocks", "content_size")}
RUNS = GROUPS + tuple(STALLED)

# Known mismatches: (configuration, group) to {job name: [fields]}, each with its reason in
# doc/known_issues.rst. A run with exactly these mismatches raises KnownMismatch.
ACCEPT = {}


class KnownMismatch(AssertionError):
    """Every check passed but the accepted fields of the accepted jobs, which differed from
    the rule."""


def _params():
    out = []
    for config in (0, 1):
        for group in RUNS:
            marks = []
            if (config, group) in ACCEPT:
                marks.append(pytest.mark.xfail(strict=True, raises=KnownMismatch,
                                               reason=f"known mismatches: "
                                                      f"{ACCEPT[(config, group)]}"))
            out.append(pytest.param(config, group, marks=marks, id=f"cfg{config}-{group}"))
    return out


def save(items: list, path: Path) -> None:
    path.parent.mkdir(parents=True, exist_ok=True)
    rows = [{"name": i["name"], "stream": i["stream"].hex(), "dst_cap": i["dst_cap"],
             "expect": i["expect"], "output": i["output"].hex()} for i in items]
    path.write_text(json.dumps(rows))


@pytest.mark.parametrize("config,group", _params())
def test_top_zstd_block_edges(top_build, config, group):
    """One group of jobs on one queue (a ``_stall`` group under memory stalls)."""
    source, stalls = STALLED.get(group, (group, {}))
    items = edges.groups(source)
    label = f"zstd_block_edges_{group}_cfg{config}"
    set_file = amp_sim.build_root() / "zstd_sets" / f"{label}.json"
    save(items, set_file)
    result = amp_sim.result_file("zstd_block_edges", label)
    accept = ACCEPT.get((config, group), {})
    amp_sim.run(top_build(config), "tc_zstd_block_edges", "TcZstdBlockEdges",
                dict(stalls, config=config, set_file=str(set_file), result_file=str(result),
                     accept=accept),
                seed=SEED_OFFSET + 3951 + config + 2 * RUNS.index(group), name=label)
    if not result.is_file():
        raise AssertionError(f"{label}: the simulation passed but wrote no {result}")
    found = json.loads(result.read_text())
    if found["jobs"] != len(items):
        raise AssertionError(f"{label}: {found['jobs']} of {len(items)} jobs were run")
    if found["mismatches"]:
        raise KnownMismatch(f"{label}: {found['mismatches']}")
