"""The top-level environment of amp_cde_top."""

import random

from cocotb.triggers import Event, First, RisingEdge
from pyuvm import ConfigDB, uvm_env, uvm_sequencer

import ampmodel
from amp_axi_limits import AmpAxiLimits
from amp_clocks import AmpClocks, CoreCycles
from amp_cmpl_scoreboard import AmpCmplScoreboard
from amp_data_scoreboard import AmpDataScoreboard
from amp_driver import AmpDriver
from amp_host_mem import AmpHostMem
from amp_mem_alloc import AmpMemAlloc
from amp_mem_guard import AmpMemGuard
from amp_predictor import AmpPredictor
from amp_reg_agent import AmpRegAgent
from amp_watchdog import AmpWatchdog
from amp_write_monitor import AmpWriteMonitor


class AmpEnv(uvm_env):
    """Host memory (AxiRam) on m_axi, register agent on s_axil, driver and sequencer, write
    monitor, completion and data scoreboards, the host-memory guard (AmpMemGuard: poisoned
    destinations, every write against its job's buffers), cycle watchdog.

    ConfigDB: "DUT" (the cocotb handle) and "PARAMS" (AmpParams) come from the test; the env
    puts itself under "ENV" for its children."""

    def build_phase(self):
        self.dut = ConfigDB().get(self, "", "DUT")
        self.params = ConfigDB().get(self, "", "PARAMS")
        self.cfg = ampmodel.get_config(self.params.config)
        self.rng = random.Random(self.params.seed)
        self.keep_writes = bool(self.params.get("keep_writes", False))
        ConfigDB().set(self, "*", "ENV", self)
        self.clocks = AmpClocks(self.dut)
        self.host = AmpHostMem(self.dut, self.dut.clk_i, self.dut.rst_ni,
                               seed=self.params.seed)
        self.host.max_burst_len = self.cfg.axi_max_burst_beats
        self.alloc = AmpMemAlloc(self.rng)
        self.mem_guard = AmpMemGuard(self)
        self.predictor = AmpPredictor(self.cfg)
        self.regs = AmpRegAgent("regs", self)
        self.seqr = uvm_sequencer("seqr", self)
        self.driver = AmpDriver("driver", self)
        self.monitor = AmpWriteMonitor("monitor", self)
        self.cmpl_sb = AmpCmplScoreboard("cmpl_sb", self)
        self.data_sb = AmpDataScoreboard("data_sb", self)
        self.watchdog = AmpWatchdog("watchdog", self)
        self.finished = []
        self.finish_event = Event()
        # Testbench cycle minus the block's cycle counter, as a range (calibrate_stamps).
        self.stamp_offset = None
        self.axi_limits = None

    def watch_axi_limits(self) -> AmpAxiLimits:
        """Count reads and writes outstanding at m_axi from here on (AmpAxiLimits); the base
        test fails on a count past the configuration's limits."""
        if self.axi_limits is None:
            self.axi_limits = AmpAxiLimits(self.dut, self.cfg.max_rd_outstanding,
                                           self.cfg.max_wr_outstanding).start()
        return self.axi_limits

    def connect_phase(self):
        self.driver.seq_item_port.connect(self.seqr.seq_item_export)
        self.driver.exp_ap.connect(self.cmpl_sb.exp_fifo.analysis_export)
        self.driver.exp_ap.connect(self.data_sb.exp_fifo.analysis_export)
        self.monitor.ap.connect(self.cmpl_sb.wr_fifo.analysis_export)
        self.monitor.ap.connect(self.data_sb.wr_fifo.analysis_export)
        self.regs.watchdog = self.watchdog
        self.regs.write_listeners.append(self.mem_guard.reg_write)

    def job_finished(self, exp):
        self.finished.append(exp)
        self.finish_event.set()

    async def start(self, enable: bool = True):
        """Clocks, reset, the stamp calibration and, with ``enable``, dispatch enable
        (CTRL.ENABLE)."""
        self.stamp_offset = None
        await self.clocks.start()
        await self.clocks.reset()
        await self.calibrate_stamps()
        if enable:
            await self.regs.write("CTRL", 1)

    async def calibrate_stamps(self, reads: int = 3):
        """Learn the offset between the testbench's cycle count and the block's cycle counter
        (CYCLE_LO, the counter that stamps completion records): each read's value was taken
        between the cycle the read was issued and the cycle its response came back, so the
        offset lies in the intersection of those ranges. The scoreboards check the record
        stamps against the doorbell and write cycles through it."""
        lo, hi = None, None
        for _ in range(reads):
            issue = AmpClocks.cycle()
            value = await self.regs.read("CYCLE_LO")
            done = AmpClocks.cycle()
            r_lo, r_hi = issue - value, done - value
            lo = r_lo if lo is None else max(lo, r_lo)
            hi = r_hi if hi is None else min(hi, r_hi)
        if lo > hi:
            raise AssertionError(f"CYCLE_LO reads do not fit one free-running counter (offset "
                                 f"range {lo} .. {hi})")
        self.stamp_offset = (lo, hi)

    async def wait_for(self, predicate, what: str, max_cycles: int = 200000):
        """Wait until ``predicate()`` holds, checking at each job completion and every 64
        cycles; fails on the watchdog or after ``max_cycles``."""
        start = AmpClocks.cycle()
        tick = 0
        while not predicate():
            if self.watchdog.fired.is_set():
                raise AssertionError(f"{self.watchdog.reason} while waiting for {what}")
            if AmpClocks.cycle() - start > max_cycles:
                raise AssertionError(f"{what}: not reached within {max_cycles} cycles")
            self.finish_event.clear()
            tick += 1
            await First(self.finish_event.wait(), self.watchdog.fired.wait(),
                        self._cycles(64))
        return AmpClocks.cycle() - start

    def _cycles(self, n):
        return CoreCycles(self.dut.clk_i, n)

    async def wait_jobs(self, jobs, max_cycles: int = 200000):
        exps = [j.expect for j in jobs]
        return await self.wait_for(lambda: all(e.done.is_set() for e in exps),
                                   f"completion of {len(exps)} jobs", max_cycles)

    async def wait_all(self, max_cycles: int = 200000):
        await RisingEdge(self.dut.clk_i)
        return await self.wait_for(lambda: self._all_done(), "all posted jobs", max_cycles)

    def _all_done(self):
        self.cmpl_sb._take_expects()
        return self.cmpl_sb.outstanding == 0
