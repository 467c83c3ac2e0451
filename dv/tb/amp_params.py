"""Test parameters handed from pytest to the simulation (environment variable AMP_PARAMS)."""

import json
import os
from pathlib import Path


class AmpParams:
    """``config`` (0 server, 1 bring-up), ``seed`` and any test-specific keys, from the JSON in
    AMP_PARAMS; ``build`` is $AMP_BUILD (where figures go)."""

    def __init__(self, values=None):
        if values is None:
            values = json.loads(os.environ.get("AMP_PARAMS", "{}"))
        self.values = dict(values)
        self.config = int(self.values.get("config", 0))
        self.seed = int(self.values.get("seed", 1))
        self.build = os.environ.get(
            "AMP_BUILD", str(Path(__file__).resolve().parents[2] / "build" / "dv"))

    def get(self, key, default=None):
        return self.values.get(key, default)

    def __str__(self):
        return json.dumps(self.values, sort_keys=True)
