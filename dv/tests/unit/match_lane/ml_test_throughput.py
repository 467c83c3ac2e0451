"""Lane test: sustained input rate with tok.ready high (the specification: W bytes a cycle)."""

import pyuvm

from amp_figures import AmpFigures
from ml_test_base import MlBaseTest
from ml_cases import text_binary_mix
from ml_seg_item import LEVEL_DEFAULT, LEVEL_FAST, MlSegItem


@pyuvm.test()
class MlThroughputTest(MlBaseTest):
    """A text-and-binary mix segment at both levels, and the same bytes primed with 1 KiB,
    with no input gap and tok.ready high; the tokens are checked as in every lane test. The
    rate of a segment is its input bytes (priming included) over the cycles from its first to
    its last accepted beat; the figure lane_input_rate_<configuration> (target W bytes a
    cycle) is the lowest of the three."""

    def cases(self):
        n = 2048 * self.cfg.W
        buf = text_binary_mix(self.rng, n)
        return [MlSegItem("fast", buf, 0, LEVEL_FAST, label="mix fast"),
                MlSegItem("default", buf, 0, LEVEL_DEFAULT, label="mix default"),
                MlSegItem("primed", buf, 1024, LEVEL_FAST, label="mix fast primed 1024")]

    def final_checks(self):
        w = self.cfg.W
        rates = []
        for item in self.items:
            cyc = item.accept_cycles
            span = cyc[-1] - cyc[0] + 1
            rates.append(len(item.buf) / span)
            gaps = [(i, cyc[i] - cyc[i - 1]) for i in range(1, len(cyc)) if cyc[i] - cyc[i - 1] > 1]
            self.logger.info(f"{item.label}: {len(item.buf)} bytes in {span} cycles from the "
                             f"first to the last beat; beats after an idle cycle "
                             f"(index, cycles): {gaps[:10]}")
        rate = round(min(rates), 3)
        AmpFigures(self.params.build).write(
            f"lane_input_rate_{self.cfg.name}", rate, "B/cycle", target=w, better="high",
            note=f"match-search lane unit test, {self.cfg.name} configuration, "
                 f"{len(self.items[0].buf)}-byte text-and-binary mix, tok.ready high, no "
                 f"input gap, levels fast and default (make test)")
        if rate < w:
            return [f"sustained input rate {rate} bytes a cycle, below W = {w}"]
        return []
