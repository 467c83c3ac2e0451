"""Lane test: random, text-like, all-zero, short and around-W segments at both levels."""

import pyuvm

from ml_test_base import MlBaseTest
from ml_cases import mix
from ml_seg_item import LEVEL_DEFAULT, LEVEL_FAST, MlSegItem


@pyuvm.test()
class MlMixTest(MlBaseTest):
    """Every case of ``ml_cases.mix`` at level fast and level default, without back-pressure
    or input gaps; a segment whose length is a multiple of W alternately ends on its last full
    beat or with an extra beat of 0 bytes."""

    def cases(self):
        items = []
        w = self.cfg.W
        for i, (buf, prime, label) in enumerate(mix(self.rng, self.cfg)):
            for level in (LEVEL_FAST, LEVEL_DEFAULT):
                zero_tail = len(buf) % w == 0 and (i + level) % 2 == 1
                items.append(MlSegItem(f"seg{len(items)}", buf, prime, level,
                                       zero_tail=zero_tail, label=label))
        return items
