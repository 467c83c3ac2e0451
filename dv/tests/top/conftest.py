"""Session fixtures of the top-level tests: one build per configuration, with assertions."""

import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
if str(HERE) not in sys.path:
    sys.path.insert(0, str(HERE))

import amp_sim  # noqa: E402


@pytest.fixture(scope="session")
def top_build():
    """top_build(config) -> build folder of amp_cde_top in that configuration, assertions on;
    built once per session and pytest-xdist worker group (shared through a file lock)."""
    cache = {}

    def get(config: int, asserts: bool = True):
        key = (config, asserts)
        if key not in cache:
            cache[key] = amp_sim.build(config, asserts)
        return cache[key]

    return get
