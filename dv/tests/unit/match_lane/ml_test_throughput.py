"""Lane test: sustained input rate with tok.ready high (the specification: W bytes a cycle)."""

import pyuvm

from amp_figures import AmpFigures
from ml_test_base import MlBaseTest
from ml_cases import text_like
from ml_seg_item import LEVEL_DEFAULT, LEVEL_FAST, MlSegItem


@pyuvm.test()
class MlThroughputTest(MlBaseTest):
    """Long text-like segments at both levels with no input gap and tok.ready high. The rate
    is bytes / cycles from the first to the last accepted beat of a segment; the figure
    lane_throughput (target W bytes a cycle) takes the lower of the two levels."""

    def cases(self):
        n = 2048 * self.cfg.W
        buf = text_like(self.rng, n)
        return [MlSegItem("fast", buf, 0, LEVEL_FAST, label="throughput fast"),
                MlSegItem("default", buf, 0, LEVEL_DEFAULT, label="throughput default")]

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
            "lane_throughput", rate, "B/cycle", target=w, better="high",
            note=f"{self.cfg.name} configuration, {len(self.items[0].buf)}-byte text-like "
                 f"segment, tok.ready high, no input gap, levels fast and default")
        if rate < w:
            return [f"sustained input rate {rate} bytes a cycle, below W = {w}"]
        return []
