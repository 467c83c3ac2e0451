"""Base of the builder tests: environment, clock and reset, stimulus, cycle watchdog, checks."""

import traceback

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge
from pyuvm import ConfigDB, uvm_test

from ampmodel.config import get_config
from hb_env import HbEnv
from hb_epoch import HbEpoch
from hb_pins import HbPins
from hb_seq import HbReqSeq
from unit_clock import PERIOD_PS, cycle, run_with_watchdog
from unit_params import UnitParams

K = 8  # bins a histogram beat and code-table entries a beat (amp_cfg_pkg)
CYCLES_PER_REQUEST = 3000  # watchdog allowance per request, all lanes' requests in a row


class HbBaseTest(uvm_test):
    """Builds HbEnv for the configuration under test (one lane per compression lane), resets
    the builder from random state, sends ``cases()`` (a list of HbReq, each naming its lane;
    every lane's requests go in list order, the lanes at once), waits until the scoreboard has
    compared every request and busy_o is low, then runs ``final_checks()``. Fails in the check
    phase on any scoreboard or monitor error, exception, or watchdog expiry, printing the seed
    and configuration."""

    htab_stall = 0.0  # chance that htab.ready is low in a cycle
    htab_hold = {}  # lane: (first cycle, end cycle) of a window with htab.ready low

    def build_phase(self):
        self.params = UnitParams(type(self).__name__)
        self.cfg = get_config(self.params.config)
        self.lanes = self.cfg.num_cmp_lanes
        self.rng = self.params.rng
        self.dut = cocotb.top
        self.pins = HbPins(self.dut, self.lanes, K)
        self.epoch = HbEpoch()
        ConfigDB().set(None, "*", "EPOCH", self.epoch)
        ConfigDB().set(None, "*", "DUT", self.dut)
        ConfigDB().set(None, "*", "PINS", self.pins)
        ConfigDB().set(None, "*", "K", K)
        ConfigDB().set(None, "*", "LANES", self.lanes)
        ConfigDB().set(None, "*", "RNG", self.rng)
        ConfigDB().set(None, "*", "HTAB_STALL", self.htab_stall)
        ConfigDB().set(None, "*", "HTAB_HOLD", self.htab_hold)
        self.env = HbEnv("env", self)
        self.failure = None
        self.items = []

    def cases(self):
        raise NotImplementedError

    def cycle_limit(self):
        return 10000 + CYCLES_PER_REQUEST * len(self.items) * (1 + int(4 * self.htab_stall))

    def final_checks(self):
        """Extra checks of a test after all requests; returns a list of problems."""
        return []

    async def reset(self):
        dut = self.dut
        dut.rst_ni.value = 0
        self.pins.flush()
        Clock(dut.clk_i, PERIOD_PS, unit="ps").start(start_high=False)
        await ClockCycles(dut.clk_i, 10)
        dut.rst_ni.value = 1
        await ClockCycles(dut.clk_i, 2)

    async def body(self):
        await self.reset()
        per_lane = [[i for i in self.items if i.lane == lane] for lane in range(self.lanes)]
        tasks = [cocotb.start_soon(HbReqSeq(f"seq{lane}", reqs).start(self.env.seqr[lane]))
                 for lane, reqs in enumerate(per_lane) if reqs]
        for task in tasks:
            await task
        sb = self.env.scoreboard
        while sb.checked < len(self.items):
            await RisingEdge(self.dut.clk_i)
        for _ in range(8):
            await RisingEdge(self.dut.clk_i)
        if int(self.dut.busy_o.value):
            raise AssertionError("busy_o still high 8 cycles after the last result")
        extra = [m.results for m in self.env.monitor]
        if sum(extra) != len(self.items):
            raise AssertionError(f"{sum(extra)} results for {len(self.items)} requests")

    async def run_phase(self):
        self.raise_objection()
        self.items = self.cases()
        limit = self.cycle_limit()
        finished, error = await run_with_watchdog(self.dut.clk_i, limit, self.body)
        if error:
            self.failure = error
        if not finished:
            self.failure = (f"watchdog: {limit} cycles passed with "
                            f"{self.env.scoreboard.checked} of {len(self.items)} requests "
                            f"checked")
        self.drop_objection()

    def check_phase(self):
        problems = []
        if self.failure:
            problems.append(self.failure)
        for mon in self.env.monitor:
            problems += mon.errors
        problems += self.env.scoreboard.errors
        if not self.failure:
            try:
                problems += self.final_checks()
            except Exception:
                problems.append(traceback.format_exc())
        if self.env.scoreboard.checked == 0:
            problems.append("no request was checked")
        if problems:
            head = (f"{type(self).__name__} FAILED at cycle {cycle()}; {self.params}; "
                    f"{len(problems)} problems")
            self.logger.error(head)
            for text in problems[:20]:
                self.logger.error(text)
            raise AssertionError(head + "\n" + "\n".join(str(p) for p in problems[:20]))
        self.logger.info(f"{type(self).__name__} passed: {self.env.scoreboard.checked} "
                         f"requests, {self.params}")
