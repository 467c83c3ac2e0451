"""Lane test: random token back-pressure and input gaps must not change the tokens."""

import pyuvm

from ml_test_base import MlBaseTest
from ml_cases import bank_conflicts, mix, overlaps, period_w, window_match
from ml_seg_item import LEVEL_DEFAULT, LEVEL_FAST, MlSegItem


@pyuvm.test()
class MlStallTest(MlBaseTest):
    """Mixed, corner and window-distance cases with tok.ready low in 40% of cycles and the
    input idle before 30% of beats; the tokens must equal the model's (the same tokens as
    without stalls)."""

    tok_stall = 0.4

    def cases(self):
        cfg = self.cfg
        rng = self.rng
        cases = [c for c in mix(rng, cfg) if len(c[0]) > 200 or rng.random() < 0.3]
        cases += bank_conflicts(rng, cfg, 80) + period_w(rng, cfg) + overlaps(rng, cfg)[::3]
        buf, prime = window_match(rng, cfg, 2 * cfg.W, cfg.WIN, 300)
        cases.append((buf, prime, "258 at WIN"))
        items = []
        for i, (buf, prime, label) in enumerate(cases):
            level = LEVEL_DEFAULT if i % 2 else LEVEL_FAST
            items.append(MlSegItem(f"seg{i}", buf, prime, level, gap=0.3, label=label))
        return items
