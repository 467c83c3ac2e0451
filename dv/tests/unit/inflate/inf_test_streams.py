"""Inflate-lane test: a covering set of valid and invalid streams against the model."""

import pyuvm

from inf_cases import covering_streams
from inf_test_base import InfBaseTest


@pyuvm.test()
class InfStreamsTest(InfBaseTest):
    """covering_streams() with the source returning a beat a cycle and the destination
    always ready."""

    def jobs(self):
        return covering_streams()
