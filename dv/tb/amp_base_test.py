"""Base of the top-level tests: environment, start-up, end checks and the failure report."""

import traceback

import cocotb
from pyuvm import ConfigDB, uvm_test

from amp_clocks import AmpClocks
from amp_env import AmpEnv
from amp_figures import AmpFigures
from amp_job_seq import AmpJobSeq
from amp_params import AmpParams
from amp_setup_seq import AmpSetupSeq


class AmpBaseTest(uvm_test):
    """Builds the AmpEnv, starts clocks and reset, runs ``body()`` (the test's stimulus), waits
    for every posted job and fails in the check phase on any scoreboard error, memory protocol
    fault, exception or watchdog expiry, printing the seed and parameters."""

    max_cycles = 400000  # per test; the watchdog's no-progress limit is separate
    enable_dispatch = True  # write CTRL.ENABLE after reset

    def build_phase(self):
        self.params = AmpParams()
        ConfigDB().set(None, "*", "DUT", cocotb.top)
        ConfigDB().set(None, "*", "PARAMS", self.params)
        self.env = AmpEnv("env", self)
        self.figures = AmpFigures(self.params.build)
        self.failure = None

    def end_of_elaboration_phase(self):
        self.env.watchdog.max_cycles = self.max_cycles
        if self.params.get("watchdog"):
            self.env.watchdog.limit = int(self.params.get("watchdog"))

    async def body(self):
        raise NotImplementedError

    def queues(self, count: int):
        """``count`` queue numbers spread over the configuration's queues (0 first, the last
        queue last)."""
        n = self.env.cfg.num_queues
        count = min(count, n)
        if count == 1:
            return [0]
        return sorted({round(i * (n - 1) / (count - 1)) for i in range(count)})

    async def check_ring_end(self, q: int, index: int, done: int):
        """Fails unless QHEAD and QTAIL of queue ``q`` read ``index`` and QDONE_COUNT reads
        ``done`` (after every posted job of the queue has completed)."""
        regs = self.env.regs
        head = await regs.read("QHEAD", q)
        tail = await regs.read("QTAIL", q)
        count = await regs.read("QDONE_COUNT", q)
        if head != index or tail != index or count != done:
            raise AssertionError(f"queue {q}: QHEAD {head}, QTAIL {tail}, QDONE_COUNT "
                                 f"{count}; want {index}, {index}, {done}")

    async def wait_qstatus(self, q: int, field: str, what: str, polls: int = 400):
        """Poll QSTATUS of queue ``q`` every 100 cycles until ``field`` reads 1; fails after
        ``polls`` reads, naming ``what`` it waited for."""
        regs = self.env.regs
        for _ in range(polls):
            status = await regs.read("QSTATUS", q)
            if regs.map.field("QSTATUS", field, status):
                return
            await self.env.clocks.cycles(100)
        raise AssertionError(f"queue {q}: QSTATUS.{field} not set after {what}")

    async def abort_queue(self, q: int):
        """Set QCTRL.ABORT of queue ``q`` (its other QCTRL fields kept)."""
        regs = self.env.regs
        qctrl = await regs.read("QCTRL", q)
        await regs.write("QCTRL", qctrl | regs.map.pack("QCTRL", ABORT=1), q)

    async def setup(self, queues, ring_log2=4, msi=True, prio=None, weight=1):
        await AmpSetupSeq("setup", queues, ring_log2, msi, prio, weight).start(self.env.seqr)

    async def post(self, jobs, together=False):
        await AmpJobSeq("jobs", jobs, together).start(self.env.seqr)
        return jobs

    def apply_memory_params(self):
        """Host-memory timing from the parameters: ``latency`` (read latency, and write
        response latency unless ``wr_latency`` is given) and ``backpressure`` (share of paused
        cycles on every AXI channel)."""
        host = self.env.host
        latency = self.params.get("latency")
        if latency:
            host.set_read_latency(int(latency))
            host.set_write_latency(int(self.params.get("wr_latency", latency)))
        elif self.params.get("wr_latency"):
            host.set_write_latency(int(self.params.get("wr_latency")))
        prob = float(self.params.get("backpressure", 0))
        if prob:
            host.set_backpressure(prob)

    async def run_phase(self):
        self.raise_objection()
        try:
            if self.params.get("axi_limits"):
                self.env.watch_axi_limits()
            self.apply_memory_params()
            await self.env.start(self.enable_dispatch)
            await self.body()
            await self.env.wait_all(self.max_cycles)
        except Exception:  # reported in the check phase with the seed
            self.failure = traceback.format_exc()
        finally:
            self.drop_objection()

    def check_phase(self):
        problems = []
        if self.failure:
            problems.append(self.failure)
        problems += self.env.cmpl_sb.errors
        problems += self.env.data_sb.errors
        problems += [f"host-memory guard: {e}" for e in self.env.mem_guard.errors]
        if self.env.axi_limits is not None:
            problems += [f"AXI limits: {e}" for e in self.env.axi_limits.errors]
        problems += [f"host memory: {v}" for v in self.env.host.violations]
        if self.env.watchdog.fired.is_set():
            problems.append(self.env.watchdog.reason)
        if problems:
            head = (f"{type(self).__name__} FAILED at cycle {AmpClocks.cycle()}; seed "
                    f"{self.params.seed}, parameters {self.params}")
            self.logger.error(head)
            for text in problems[:30]:
                self.logger.error(text)
            raise AssertionError(head + "\n" + "\n".join(str(p) for p in problems[:30]))
        self.logger.info(f"{type(self).__name__} passed: {len(self.env.finished)} jobs, "
                         f"{self.env.data_sb.checked} outputs checked, seed {self.params.seed}")
