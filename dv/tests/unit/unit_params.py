"""Run parameters of a unit test, from the environment set by the pytest entry file."""

import os
import random
from pathlib import Path


class UnitParams:
    """``config`` (AMP_CONFIG, 0 server or 1 bring-up), ``seed`` (AMP_SEED), ``build``
    (AMP_BUILD, where figures go) and a ``random.Random`` seeded from the seed and the test."""

    def __init__(self, test_name: str):
        self.config = int(os.environ.get("AMP_CONFIG", "0"))
        self.seed = int(os.environ.get("AMP_SEED", "1"))
        self.build = Path(os.environ.get("AMP_BUILD", "build"))
        self.rng = random.Random(f"{self.seed}:{self.config}:{test_name}")

    def __str__(self):
        return f"config {self.config}, seed {self.seed}"
