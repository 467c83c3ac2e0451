"""RRESP and BRESP SLVERR/DECERR on the descriptor fetch, a source read, a destination write
and a completion-record write of one job, with other requesters' reads in flight."""

import os

import pytest

import amp_sim

# Added to every seed: AMP_SEED_OFFSET=n reruns the same tests on other seeds.
SEED_OFFSET = int(os.environ.get("AMP_SEED_OFFSET", "0"))

WHERE = ("src", "dst", "desc", "cmpl")


def _params():
    out = []
    for where in WHERE:
        for resp in ("SLVERR", "DECERR"):
            out.append(pytest.param(0, where, resp, "inflate", id=f"cfg0-{where}-{resp}"))
    # With one inflate lane (bring-up) the victim runs first on it, beside a longer compress
    # job whose reads are in flight at the error (tc_err_axi.TcErrAxi.background).
    for where in ("src", "dst"):
        out.append(pytest.param(0, where, "SLVERR", "mixed", id=f"cfg0-{where}-SLVERR-mixed"))
        out.append(pytest.param(1, where, "DECERR", "mixed", id=f"cfg1-{where}-DECERR-mixed"))
    return out


@pytest.mark.parametrize("config,where,resp,bg", _params())
def test_top_errors_axi(top_build, config, where, resp, bg):
    amp_sim.run(top_build(config), "tc_err_axi", "TcErrAxi",
                {"config": config, "where": where, "resp": resp, "bg": bg},
                seed=SEED_OFFSET + 61 + config + 2 * WHERE.index(where),
                name=f"err_axi_{where}_{resp}_{bg}_cfg{config}")
