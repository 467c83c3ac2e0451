"""Job trace ring records of jobs that the descriptor checks end (tc_dbg_ring_checked.py),
in both configurations, with the checkers bound.

The opcode of a nop's record is judged on the pytest side: every other field and record must
pass in the simulation, and a nop that the checks ended whose record's opcode is not 0xFF
(doc/units/debug_perf.rst, record layout) then raises NopOpcodeNotFF."""

import json
import os

import pytest

import amp_sim

# Added to every seed: AMP_SEED_OFFSET=n reruns the same tests on other seeds.
SEED_OFFSET = int(os.environ.get("AMP_SEED_OFFSET", "0"))


class NopOpcodeNotFF(AssertionError):
    """A nop that the descriptor checks ended has a ring record whose opcode is not 0xFF."""


@pytest.mark.parametrize("config", (1, 0))
def test_top_dbg_ring_checked(top_build, config):
    label = f"dbg_ring_checked_cfg{config}"
    result = amp_sim.result_file("dbg_results", label)
    amp_sim.run(top_build(config), "tc_dbg_ring_checked", "TcDbgRingChecked",
                {"config": config, "result_file": str(result)},
                seed=SEED_OFFSET + 327 + config, name=label)
    if not result.is_file():
        raise AssertionError(f"{label}: the test wrote no result file {result}")
    nops = json.loads(result.read_text())["nop_opcodes"]
    if nops:
        raise NopOpcodeNotFF(f"{len(nops)} nops ended by the descriptor checks with a ring "
                             f"record opcode other than 0xFF: {nops}")
