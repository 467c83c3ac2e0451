"""Base of the lane tests: environment, clock and reset, stimulus, cycle watchdog, end checks."""

import json
import traceback

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge
from pyuvm import ConfigDB, uvm_test

from ampmodel.config import get_config
from ml_cover import bank_cover, merge
from ml_env import MlEnv
from ml_seg_item import LEVEL_DEFAULT, LEVEL_FAST, MlSegItem
from ml_seg_seq import MlSegSeq
from unit_clock import PERIOD_PS, cycle, run_with_watchdog
from unit_params import UnitParams


class MlBaseTest(uvm_test):
    """Builds MlEnv for the configuration under test, resets the lane from random state, sends
    ``cases()`` (a list of MlSegItem), waits until the scoreboard has compared every segment
    and the lane is idle, then runs ``final_checks()``. Fails in the check phase on any
    scoreboard or monitor error, exception, or watchdog expiry (more than ``cycle_limit()``
    cycles), printing the seed and configuration."""

    tok_stall = 0.0  # chance that tok.ready is low in a cycle

    def build_phase(self):
        self.params = UnitParams(type(self).__name__)
        self.cfg = get_config(self.params.config)
        self.rng = self.params.rng
        self.dut = cocotb.top
        ConfigDB().set(None, "*", "DUT", self.dut)
        ConfigDB().set(None, "*", "W", self.cfg.W)
        ConfigDB().set(None, "*", "RNG", self.rng)
        ConfigDB().set(None, "*", "CONFIG", self.cfg)
        ConfigDB().set(None, "*", "TOK_STALL", self.tok_stall)
        self.env = MlEnv("env", self)
        self.failure = None
        self.items = []

    def cases(self):
        raise NotImplementedError

    def items_at_both_levels(self, cases):
        """MlSegItems of ``(buf, prime, label, kind)`` cases at level fast and level default;
        ``self.kinds`` maps each item's id to its kind, for ``final_checks``."""
        items = []
        self.kinds = {}
        for buf, prime, label, kind in cases:
            for level in (LEVEL_FAST, LEVEL_DEFAULT):
                item = MlSegItem(f"seg{len(items)}", buf, prime, level, label=label)
                self.kinds[id(item)] = kind
                items.append(item)
        return items

    def cycle_limit(self):
        total = sum(len(i.buf) for i in self.items)
        slow = 1 + 4 * (self.tok_stall + max([i.gap for i in self.items] + [0]))
        return 2000 + 40 * len(self.items) + int(slow * 2 * total / self.cfg.W)

    def final_checks(self):
        """Extra checks of a test after all segments; returns a list of problems."""
        return []

    def add_cover(self, item, cover, need_drops):
        """Adds the hash-table cover counts of ``item``'s bytes to ``cover``; with
        ``need_drops``, returns a problem if the model gives the item no bank drop."""
        merge(cover, bank_cover(item.buf, self.cfg, item.level))
        if need_drops and self.env.scoreboard.expected(item, self.cfg)[1] == 0:
            return [f"{item}: stimulus has no bank drop in the model"]
        return []

    def cover_missing(self, cover, points, cases):
        """A problem for each of ``points`` that ``cover`` (counted over ``cases``) lacks.
        The counts of ``points`` are also written to BUILD/cover/<test>_cfg<n>.json for the
        cover-point list of make coverage."""
        self.logger.info(f"hash-table cover points of the {cases}: {cover}")
        name = type(self).__name__
        record = {"test": f"{name} ({cases})", "config": self.params.config,
                  "points": {p: cover.get(p, 0) for p in points}}
        out = self.params.build / "cover"
        out.mkdir(parents=True, exist_ok=True)
        (out / f"{name}_cfg{self.params.config}.json").write_text(json.dumps(record))
        return [f"cover point {name} not reached by the {cases}"
                for name in points if not cover.get(name)]

    async def reset(self):
        dut = self.dut
        dut.rst_ni.value = 0
        dut.tok_ready_i.value = 1
        Clock(dut.clk_i, PERIOD_PS, unit="ps").start(start_high=False)
        await ClockCycles(dut.clk_i, 10)
        dut.rst_ni.value = 1
        await ClockCycles(dut.clk_i, 2)

    async def body(self):
        await self.reset()
        seq = MlSegSeq("seq", self.items)
        await seq.start(self.env.seqr)
        sb = self.env.scoreboard
        while sb.checked < len(self.items):
            await RisingEdge(self.dut.clk_i)
        for _ in range(8):
            await RisingEdge(self.dut.clk_i)
        if int(self.dut.busy_o.value):
            raise AssertionError("busy_o still high 8 cycles after the last segment's tokens")

    async def run_phase(self):
        self.raise_objection()
        self.items = self.cases()
        limit = self.cycle_limit()
        finished, error = await run_with_watchdog(self.dut.clk_i, limit, self.body)
        if error:
            self.failure = error
        if not finished:
            self.failure = (f"watchdog: {limit} cycles passed with "
                            f"{self.env.scoreboard.checked} of {len(self.items)} segments "
                            f"checked")
        self.drop_objection()

    def check_phase(self):
        self.env.scoreboard.check_drops()
        problems = []
        if self.failure:
            problems.append(self.failure)
        problems += self.env.monitor.errors
        problems += self.env.scoreboard.errors
        if not self.failure:
            try:
                problems += self.final_checks()
            except Exception:
                problems.append(traceback.format_exc())
        if self.env.scoreboard.checked == 0:
            problems.append("no segment was checked")
        if problems:
            head = (f"{type(self).__name__} FAILED at cycle {cycle()}; {self.params}; "
                    f"{len(problems)} problems")
            self.logger.error(head)
            for text in problems[:20]:
                self.logger.error(text)
            raise AssertionError(head + "\n" + "\n".join(str(p) for p in problems[:20]))
        sb = self.env.scoreboard
        self.logger.info(f"{type(self).__name__} passed: {sb.checked} segments, {sb.tokens} "
                         f"tokens, {sum(exp for _i, exp, _s, _e in sb.drop_expect)} bank "
                         f"drops ({sb.shared_drops} in cycles of two segments), {self.params}")
