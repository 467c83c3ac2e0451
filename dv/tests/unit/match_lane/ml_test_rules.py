"""Lane test: the hash-table rules of doc/compressed_output.rst, "Hash table": shared reads
of the owner's bucket (runs), drops of other rows of a bank, the hash width by level (three-byte
repeats that match only at level fast, one exact 3-byte match) and the unhashed last positions
of a segment."""

import pyuvm

from ml_test_base import MlBaseTest
from ml_cases import bank_conflicts, exact_three, near_three, runs, segment_tails
from ml_seg_item import LEVEL_DEFAULT, LEVEL_FAST

SHARE_POINTS = ("conflict_same_bucket", "share_reread", "share_with_match", "share_and_drop",
                "conflict_other_row")


@pyuvm.test()
class MlRulesTest(MlBaseTest):
    """The cases of ``ml_cases.runs``, ``near_three``, ``exact_three``, ``segment_tails`` and a
    short ``bank_conflicts`` segment, each at both levels. The final checks confirm from the
    model's expected tokens that each case holds its construct: the run of 100,000 bytes is W
    literals and then 258-byte matches back to back; at level default no planted three-byte
    repeat is a match start and no expected match anywhere is 3 bytes long; at level fast
    planted repeats start 3-byte matches, and the exact-three case is literals and one match
    of length 3 (length code 257) at its planted position, all literals at level default; the
    last three positions of each trap segment hold no match start at level default, and at
    level fast only a match of the 3 bytes left; each E - 4 case ends with a 4-byte match;
    the conflict segment has bank drops; and the run and conflict cases reach the shared-read
    cover points of ``ml_cover``."""

    def cases(self):
        cfg = self.cfg
        rng = self.rng
        cases = [(buf, prime, label, "run") for buf, prime, label in runs(rng, cfg)]
        near, self.planted = near_three(rng, cfg)
        cases.append(near + ("near3",))
        exact, self.exact_pos = exact_three(rng, cfg)
        cases.append(exact)
        cases += segment_tails(rng, cfg)
        cases += [(buf, prime, label, "drops")
                  for buf, prime, label in bank_conflicts(rng, cfg, 40)[:1]]
        return self.items_at_both_levels(cases)

    def final_checks(self):
        problems = []
        w = self.cfg.W
        cover = {}
        for item, exp, _act in self.env.scoreboard.results:
            kind = self.kinds[id(item)]
            fast = item.level == LEVEL_FAST
            starts = {}
            pos = item.prime
            for tok in exp:
                starts[pos] = tok
                pos += tok[1] if tok[0] else 1
            if item.level == LEVEL_DEFAULT and any(t[0] and t[1] == 3 for t in exp):
                problems.append(f"{item}: the model gives a 3-byte match at level default")
            if kind == "run":
                problems += self.add_cover(item, cover, False)
            if item.label.startswith("run of 100000"):
                full = (len(item.buf) - w) // 258
                shape = [t[0] for t in exp[:w]] == [0] * w
                shape = shape and all(t[:2] == (1, 258) for t in exp[w:w + full])
                self.logger.info(f"{item}: model tokens {len(exp)}: {w} literals, "
                                 f"{sum(1 for t in exp if t[0] and t[1] == 258)} matches of "
                                 f"258, last {exp[-1]}")
                if not shape:
                    problems.append(f"{item}: model tokens are not W literals and then "
                                    f"258-byte matches back to back")
            if kind == "near3":
                problems += self.near_three_problems(item, starts, fast)
            if kind == "exact3":
                problems += self.exact_three_problems(item, exp, fast)
            if kind == "trap":
                end = len(item.buf)
                tail = [starts[q] for q in range(end - 3, end) if starts.get(q, (0,))[0]]
                if fast and tail and tail != [starts.get(end - 3)]:
                    problems.append(f"{item}: a match starts in the last two positions")
                if not fast and tail:
                    problems.append(f"{item}: a match starts in the last three positions")
                if sum(t[1] if t[0] else 1 for t in exp[-3:]) != 3 and not tail:
                    problems.append(f"{item}: the last three positions are not literals")
            if kind == "last4" and not (exp[-1][0] and exp[-1][1] == 4):
                problems.append(f"{item}: the model does not end with a 4-byte match")
            if kind == "drops":
                problems += self.add_cover(item, cover, True)
        problems += self.cover_missing(cover, SHARE_POINTS, "run and conflict cases")
        return problems

    def near_three_problems(self, item, starts, fast):
        """At level default every planted position is a literal; at level fast most start a
        3-byte match (at least a quarter: a planted position whose bank another position of
        its window owns is dropped, and so is an earlier position that does not own its bank)."""
        if not fast:
            return [f"{item}: planted position {q} is not a literal in the model"
                    for q in self.planted if q not in starts or starts[q][0]]
        found = sum(1 for q in self.planted if starts.get(q, (0, 0))[:2] == (1, 3))
        self.logger.info(f"{item}: {found} of {len(self.planted)} planted positions start a "
                         f"3-byte match in the model")
        if 4 * found < len(self.planted):
            return [f"{item}: only {found} of {len(self.planted)} planted positions start a "
                    f"3-byte match at level fast"]
        return []

    def exact_three_problems(self, item, exp, fast):
        """Level fast: literals and one (3, d) match at the planted position; level default:
        literals only."""
        q = self.exact_pos
        if fast:
            lits = [t[0] for t in exp[:q]] + [t[0] for t in exp[q + 1:]]
            if len(exp) != len(item.buf) - 2 or exp[q][:2] != (1, 3) or any(lits):
                return [f"{item}: the model does not give literals and one 3-byte match at "
                        f"position {q} at level fast"]
        elif any(t[0] for t in exp):
            return [f"{item}: the model gives a match at level default"]
        return []
