"""Base of the read-DMA tests: environment, memory, clock and reset, per-requester stimulus,
cycle watchdog and end checks."""

import traceback

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge
from pyuvm import ConfigDB, uvm_test

from ampmodel.config import get_config
from rd_env import RdEnv
from rd_item import KIND_ABORT, KIND_DELAY, KIND_IDLE, KIND_RANGE, RdItem
from rd_mem_image import RdMemImage
from rd_pins import RdPins
from rd_seq import RdSeq
from unit_clock import PERIOD_PS, cycle, run_with_watchdog
from unit_params import UnitParams

REGION_BASE = 0x0000_1000_0000
REGION_STRIDE = 0x0000_0100_0000
JOB_STRIDE = 0x0000_0010_0000
PAGE = 4096


class RdBaseTest(uvm_test):
    """Builds RdEnv, fills the memory, resets the DMA from random state, runs ``plan()`` (per
    requester a list of RdItem) on every requester at once together with ``control()``, waits
    until every sequence has ended, every requester is idle and no burst is in flight, then
    replays the scoreboard. Fails in the check phase on any scoreboard, monitor or memory
    error, exception or watchdog expiry (more than ``cycle_limit`` cycles), with the seed and
    configuration. Class attributes set the memory's latency, reorder, R and AR idling and the
    response stall chance of every requester."""

    latency = (20, 120)
    reorder = True
    switch = 0.3
    r_gap = 0.1
    ar_pause = 0.1
    rsp_stall = 0.2
    cycle_limit = 60000

    def build_phase(self):
        self.params = UnitParams(type(self).__name__)
        self.cfg = get_config(self.params.config)
        self.rng = self.params.rng
        self.dut = cocotb.top
        self.db = self.cfg.axi_data_w // 8
        self.n = self.cfg.num_rd_requesters
        self.pins = RdPins(self.dut, self.cfg)
        ConfigDB().set(None, "*", "DUT", self.dut)
        ConfigDB().set(None, "*", "CONFIG", self.cfg)
        ConfigDB().set(None, "*", "RNG", self.rng)
        ConfigDB().set(None, "*", "PINS", self.pins)
        self.env = RdEnv("env", self)
        self.failure = None
        self.image = None

    # Stimulus helpers -------------------------------------------------------------------
    def region(self, req, job=0):
        return REGION_BASE + req * REGION_STRIDE + job * JOB_STRIDE

    def fill(self, req, job=0, size=0x10000):
        base = self.region(req, job)
        self.image.fill(base, size)
        return base

    def abort_plan(self, jobs, held, prefix):
        """Requesters 1 and 2 run ``jobs`` jobs of four random ranges each in turn, each job
        but the last ended by an abort (after 0 to 300 cycles, or ``held``: pulsed while a
        beat is held) and a wait for idle; the other requesters read 16 random ranges."""
        plans = {}
        for i in range(self.n):
            if i not in (1, 2):
                base = self.fill(i)
                plans[i] = [self.random_range(base, label=f"req{i}.{k}") for k in range(16)]
                continue
            items = []
            for job in range(jobs):
                base = self.fill(i, job=job)
                items += [self.random_range(base, label=f"{prefix}{i}.{job}.{k}")
                          for k in range(4)]
                if job < jobs - 1:
                    if not held:
                        items.append(self.delay(self.rng.randint(0, 300)))
                    items.append(RdItem("abort", KIND_ABORT, held=held))
                    items.append(RdItem("wait_idle", KIND_IDLE))
            plans[i] = items
        return plans

    def random_range(self, base, size=0x10000, label=""):
        """A range inside [base, base + size): lengths from 1 byte to a few KiB, starts
        unaligned, aligned, and just before a 4 KiB boundary."""
        rng = self.rng
        kind = rng.random()
        if kind < 0.3:
            length = rng.randint(1, 2 * self.db)
        elif kind < 0.7:
            length = rng.randint(2 * self.db, 1024)
        else:
            length = rng.randint(1024, 5000)
        where = rng.random()
        if where < 0.3:
            page = rng.randrange(1, size // PAGE - 2)
            addr = base + page * PAGE - rng.randint(1, min(length, 3 * self.db))
        elif where < 0.5:
            addr = base + rng.randrange(0, size - length - PAGE, self.db)
        else:
            addr = base + rng.randrange(0, size - length - PAGE)
        return RdItem(label or "range", KIND_RANGE, addr=addr, length=length)

    def delay(self, cycles):
        return RdItem("delay", KIND_DELAY, cycles=cycles)

    # Hooks --------------------------------------------------------------------------------
    def plan(self):
        raise NotImplementedError

    async def control(self):
        """Runs beside the sequences (e.g. holds and releases a requester's rsp_ready)."""

    def final_checks(self):
        return []

    def failure_note(self, problems):
        """A note that opens the failure's first line, given the problems found (None: no
        note); an expected-failure mark can then take that failure and no other."""
        return None

    # Run ----------------------------------------------------------------------------------
    async def reset(self):
        dut = self.dut
        dut.rst_ni.value = 0
        self.pins.flush()
        Clock(dut.clk_i, PERIOD_PS, unit="ps").start(start_high=False)
        await ClockCycles(dut.clk_i, 10)
        dut.rst_ni.value = 1
        await ClockCycles(dut.clk_i, 2)

    def all_idle(self):
        idle = int(self.dut.idle_o.value)
        return idle == (1 << self.n) - 1 and not self.env.mem.in_flight

    async def body(self):
        mem = self.env.mem
        ram = mem.start_ram()
        self.image = RdMemImage(ram, self.db, self.rng)
        mem.err_beats = self.image.err_beats
        mem.latency = self.latency
        mem.reorder = self.reorder
        mem.switch = self.switch
        mem.r_gap = self.r_gap
        mem.ar_pause = self.ar_pause
        self.env.scoreboard.mem = self.image
        for mon in self.env.monitor:
            mon.stall = self.rsp_stall
        plans = self.plan()
        await self.reset()
        tasks = []
        for i, items in plans.items():
            seq = RdSeq(f"seq{i}", items)
            tasks.append(cocotb.start_soon(seq.start(self.env.seqr[i])))
        tasks.append(cocotb.start_soon(self.control()))
        for task in tasks:
            await task
        quiet = 0
        while quiet < 20:
            await RisingEdge(self.dut.clk_i)
            quiet = quiet + 1 if self.all_idle() else 0
        self.plans = plans

    async def run_phase(self):
        self.raise_objection()
        finished, error = await run_with_watchdog(self.dut.clk_i, self.cycle_limit, self.body)
        if error:
            self.failure = error
        if not finished:
            busy = [i for i in range(self.n) if not self.pins.bit(self.dut.idle_o, i)]
            self.failure = (f"watchdog: {self.cycle_limit} cycles passed; requesters not idle "
                            f"{busy}, bursts in flight {sorted(self.env.mem.in_flight)}, "
                            f"ranges ended {[m.ranges_done for m in self.env.monitor]}")
        self.drop_objection()

    def id_counter_checks(self):
        """At the end (every requester idle, no burst in flight) the reorder buffer's ID
        counters are back at their reset values: no ID held by any requester, all ``MO`` IDs
        free (doc/units/read_dma.rst, *IDs, the ID cap and the guaranteed IDs*)."""
        rob = self.dut.u_rdma.u_rob
        mo = self.cfg.max_rd_outstanding
        held = [int(rob.held_q[i].value) for i in range(self.n)]
        free = int(rob.free_cnt_q.value)
        busy = int(rob.busy_q.value)
        if any(held) or free != mo or busy:
            return [f"ID counters not at their reset values at the end: held per requester "
                    f"{held}, free {free} (want {mo}), busy IDs {busy:#x}"]
        return []

    def check_phase(self):
        problems = []
        if self.failure:
            problems.append(self.failure)
        sb = self.env.scoreboard
        for i in range(self.n):
            problems += self.env.monitor[i].errors
            sb.check(i, self.env.log[i].items, self.env.monitor[i].beats)
        problems += self.env.mem.errors
        problems += sb.errors
        if not self.failure:
            try:
                problems += self.final_checks()
            except Exception:
                problems.append(traceback.format_exc())
        if sb.ranges == 0:
            problems.append("no range was checked")
        if not self.failure:
            problems += self.id_counter_checks()
        mem = self.env.mem
        summary = (f"{sb.ranges} ranges, {sb.beats} beats, {sb.err_ranges} ended by an error, "
                   f"{sb.aborted} cancelled; {mem.ar_count} bursts, at most "
                   f"{mem.max_in_flight} in flight (limit {mem.mo}); {self.params}")
        if problems:
            note = self.failure_note(problems)
            name = f"{type(self).__name__} FAILED" + (f" ({note})" if note else "")
            head = f"{name} at cycle {cycle()}; {len(problems)} problems; {summary}"
            self.logger.error(head)
            for text in problems[:20]:
                self.logger.error(text)
            raise AssertionError(head + "\n" + "\n".join(str(p) for p in problems[:20]))
        self.logger.info(f"{type(self).__name__} passed: {summary}")
