"""The C driver of sw/ as a client of amp_cde_top, both configurations: the driver is
compiled with its warning rule (-std=c11 -Wall -Wextra -Werror, no target-specific flags) into
a shared library, which a top-level test loads with ctypes and runs in a cocotb bridge thread,
its register and memory accesses served by the testbench (tc_driver.TcDriver). Every job it
posts (compress, decompress, nop, a failing descriptor, a stateful stream of three jobs) is
checked against the reference model and Python's zlib; its counter, trace and halt calls
against the register map's meaning.
"""

import sys

import pytest

import amp_sim

if str(amp_sim.TB_DIR) not in sys.path:
    sys.path.insert(0, str(amp_sim.TB_DIR))

from amp_c_driver import build_library  # noqa: E402

CONFIGS = [pytest.param(c, id=f"cfg{c}") for c in (0, 1)]


@pytest.fixture(scope="session")
def driver_lib():
    return build_library(amp_sim.build_root() / "sw")


def test_top_driver_builds(driver_lib):
    """The driver compiles without a warning (build_library raises on one)."""
    assert driver_lib.is_file()


@pytest.mark.parametrize("config", CONFIGS)
def test_top_driver(top_build, driver_lib, config):
    amp_sim.run(top_build(config), "tc_driver", "TcDriver",
                {"config": config, "lib": str(driver_lib), "halt": True},
                seed=81 + config, name=f"driver_cfg{config}")


@pytest.mark.parametrize("config", CONFIGS)
def test_top_driver_gather(top_build, driver_lib, config):
    amp_sim.run(top_build(config), "tc_driver", "TcDriver",
                {"config": config, "lib": str(driver_lib), "gather": True},
                seed=83 + config, name=f"driver_gather_cfg{config}")
