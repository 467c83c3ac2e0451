"""Zstandard jobs ended while far read-backs are requested, each followed at once on the
inflate lanes by Deflate and Zstandard jobs, under three memory timing profiles, in both
configurations, with the checkers bound (tc_inf_far_drain.py). The pytest side fails unless
some job ended with far reads in flight at its planted error (else the stimulus missed the
case)."""

import json
import os

import pytest

import amp_sim

# Added to every seed: AMP_SEED_OFFSET=n reruns the same tests on other seeds.
SEED_OFFSET = int(os.environ.get("AMP_SEED_OFFSET", "0"))
PROFILES = ("fast", "stall", "ar_stall")
# The AR-stall profile under the ``long`` marker (make test-long), for make test's time.
LONG_PROFILES = ("ar_stall",)


@pytest.mark.parametrize("profile", [pytest.param(p, marks=pytest.mark.long)
                                     if p in LONG_PROFILES else p for p in PROFILES])
@pytest.mark.parametrize("config", (1, 0))
def test_top_inf_far_drain(top_build, config, profile):
    label = f"inf_far_drain_{profile}_cfg{config}"
    result = amp_sim.result_file("inf_far_drain", label)
    amp_sim.run(top_build(config), "tc_inf_far_drain", "TcInfFarDrain",
                {"config": config, "profile": profile, "result_file": str(result)},
                seed=SEED_OFFSET + 471 + config + 2 * PROFILES.index(profile), name=label)
    if not result.is_file():
        raise AssertionError(f"{label}: the test wrote no result file {result}")
    rows = json.loads(result.read_text())["far_jobs"]
    ended = [r for r in rows if r["mode"] != "none" and r["far_in_flight_at_error"]]
    if not ended:
        raise AssertionError(f"{label}: no job ended with far reads in flight at its error "
                             f"(the stimulus missed the case): {rows}")
