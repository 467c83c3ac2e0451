"""The synthesized bring-up netlist of amp_cde_top runs one top-level test (make netlist).

The netlist (AMP_NETLIST, written by make synth SYNTH_TOP=amp_cde_top CONFIG=1) is simulated
with the ASAP7 standard-cell Verilog models (AMP_CELLS, a colon-separated list) and the
project's RAM macro models, in Verilator from random initial state. The test is the RTL
top-level test TcCmpJobs on a dynamic-Huffman zlib job, a fixed-code gzip job and a
stored raw job: the same testbench, scoreboards and reference model as make test, so the
netlist must give the model's bytes and records. It is not part of make test: it needs the
synthesis output. A missing netlist or cell list fails the test.
"""

import os
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
TOP_TESTS = HERE.parent / "tests" / "top"
if str(TOP_TESTS) not in sys.path:
    sys.path.insert(0, str(TOP_TESTS))

import amp_sim  # noqa: E402

JOBS = [
    {"input": "text:700", "fmt": "zlib", "huff": "dynamic", "level": "default"},
    {"input": "period:3:200", "fmt": "gzip", "huff": "fixed", "level": "fast"},
    {"input": "random:257", "fmt": "raw", "huff": "stored", "level": "fast"},
]


def test_netlist_top_compress():
    netlist = os.environ.get("AMP_NETLIST", "")
    cells = [c for c in os.environ.get("AMP_CELLS", "").split(":") if c]
    assert netlist, "AMP_NETLIST is not set (make netlist sets it)"
    assert cells, "AMP_CELLS is not set (make netlist sets it)"
    bdir = amp_sim.build_netlist(Path(netlist), [Path(c) for c in cells])
    amp_sim.run(bdir, "tc_cmp_jobs", "TcCmpJobs", {"config": 1, "jobs": JOBS}, seed=71,
                name="netlist_cmp_cfg1")
