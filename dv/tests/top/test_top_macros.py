"""Top-level jobs on the macro branch of the RAM wrappers: amp_cde_top built with
AMP_ASAP7_MACROS, so that every RAM over 4,096 bits is tiled from the ASAP7 macros and simulated
by their models in dv/models (read-during-write returns an unknown word, the read port holds
nothing). One compress job set (zlib, fixed Huffman, level default, the small inputs of
test_top_compress) and the static-block inflate sets "basic" and "copies" of test_top_inflate,
in both configurations, on the seeds of those tests, against the same reference model and
Python's zlib."""

import pytest

import amp_sim
import test_top_compress as tcmp
import test_top_inflate as tinf


def macro_build(config: int):
    return amp_sim.build(config, True, macros=True)


@pytest.mark.parametrize("config", (0, 1), ids=("cfg0", "cfg1"))
def test_top_macros_compress(config):
    params = {"config": config, "jobs": tcmp.jobs("zlib", "fixed", "default")}
    amp_sim.run(macro_build(config), "tc_cmp_jobs", "TcCmpJobs", params, seed=44 + config,
                name=f"cmp_zlib_fixed_default_cfg{config}")


@pytest.mark.parametrize("name", ("basic", "copies"))
@pytest.mark.parametrize("config", (0, 1), ids=("cfg0", "cfg1"))
def test_top_macros_inflate(config, name):
    seed = tinf.SEED_OFFSET + 41 + config + 4 * tinf.SETS.index(name)
    items = tinf.gen_inf_cases.split(list(tinf.stream_set(name)), False)
    assert items, f"stream set {name}: no static streams"
    label = f"inf_{name}_static_cfg{config}_macros"
    set_file = amp_sim.build_root() / "inf_sets" / f"{label}.json"
    tinf.gen_inf_cases.save_set(items, set_file)
    amp_sim.run(macro_build(config), "tc_inf_streams", "TcInfStreams",
                dict(config=config, set_file=str(set_file), selftest=name == "basic"),
                seed=seed, name=label)
