"""Lane test: 258-byte match at the window distance into primed history, bank conflicts,
buckets written by one window and read by the next, overlapping matches at distances 1..15."""

import pyuvm

from ml_cover import COVER_POINTS
from ml_test_base import MlBaseTest
from ml_cases import bank_conflicts, overlaps, period_w, window_match


@pyuvm.test()
class MlCornerTest(MlBaseTest):
    """The corner cases of ``ml_cases`` at both levels. The final checks confirm from the
    model's expected tokens that each case holds its construct: a (258, WIN) match in each
    window-distance case and none at WIN + 1 in the case beyond the window, bank drops in the
    conflict cases, and a match longer than its distance in each overlap case; and that the
    conflict cases together reach every hash-table cover point of ``ml_cover`` (among them a
    bucket written by one window and read by the next while a second position of the reading
    window updates the same bank)."""

    def cases(self):
        cfg = self.cfg
        w = cfg.W
        rng = self.rng
        cases = []
        buf, prime = window_match(rng, cfg, 0, cfg.WIN, 300)
        cases.append((buf, prime, "258 at WIN from priming byte 0", "win"))
        buf, prime = window_match(rng, cfg, 5 * w, cfg.WIN, 258)
        cases.append((buf, prime, "258 at WIN, aligned start in the segment", "win"))
        buf, prime = window_match(rng, cfg, 3 * w + 3, cfg.WIN, 270)
        cases.append((buf, prime, "258 at WIN, unaligned start in the segment", "win"))
        buf, prime = window_match(rng, cfg, 8, cfg.WIN + 1, 300)
        cases.append((buf, prime, "copy at WIN + 1 (beyond the window)", "beyond"))
        for buf, prime, label in bank_conflicts(rng, cfg) + period_w(rng, cfg):
            cases.append((buf, prime, label, "drops" if "bank" in label else ""))
        for buf, prime, label in overlaps(rng, cfg):
            cases.append((buf, prime, label, "overlap"))
        return self.items_at_both_levels(cases)

    def final_checks(self):
        problems = []
        win = self.cfg.WIN
        cover = {}
        for item, exp, _act in self.env.scoreboard.results:
            kind = self.kinds[id(item)]
            if kind == "win" and (1, 258, win) not in exp:
                problems.append(f"{item}: stimulus has no (258, {win}) match in the model")
            if kind == "beyond" and any(t[0] and t[2] > win for t in exp):
                problems.append(f"{item}: model gives a match beyond the window")
            if kind == "overlap" and not any(t[0] and t[1] > t[2] for t in exp):
                problems.append(f"{item}: stimulus has no overlapping match in the model")
            if kind == "drops":
                problems += self.add_cover(item, cover, True)
        problems += self.cover_missing(cover, COVER_POINTS, "conflict cases")
        return problems
