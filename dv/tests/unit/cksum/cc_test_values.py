"""Checksum-combine test: directed lengths and values, one request at a time."""

import pyuvm

from cc_cases import value_cases
from cc_test_base import CcBaseTest


@pyuvm.test()
class CcValuesTest(CcBaseTest):
    """Every directed request of cc_cases.value_cases (lengths 0 to 2**32 - 1, empty parts,
    modulus wraps), each after a random idle gap, results taken at once."""

    async def body(self):
        items = value_cases(self.rng)
        for item in items:
            item.gap = self.rng.randint(0, 3)
        await self.run_items(items)
