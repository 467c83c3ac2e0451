"""Environment of the read-DMA testbench: per requester a sequencer, driver, response monitor
and request log; the AXI memory model; the scoreboard."""

from pyuvm import ConfigDB, uvm_env, uvm_sequencer

from rd_axi_mem import RdAxiMem
from rd_req_driver import RdReqDriver
from rd_req_log import RdReqLog
from rd_rsp_monitor import RdRspMonitor
from rd_scoreboard import RdScoreboard


class RdEnv(uvm_env):
    """``seqr[i]``, ``driver[i]``, ``monitor[i]``, ``log[i]`` for each requester ``i``;
    ``mem`` and ``scoreboard``."""

    def build_phase(self):
        n = ConfigDB().get(self, "", "CONFIG").num_rd_requesters
        self.seqr = []
        self.driver = []
        self.monitor = []
        self.log = []
        for i in range(n):
            self.seqr.append(uvm_sequencer(f"seqr{i}", self))
            drv = RdReqDriver(f"driver{i}", self)
            drv.index = i
            self.driver.append(drv)
            mon = RdRspMonitor(f"monitor{i}", self)
            mon.index = i
            self.monitor.append(mon)
            self.log.append(RdReqLog(f"log{i}", self))
        self.mem = RdAxiMem("mem", self)
        self.scoreboard = RdScoreboard("scoreboard", self)
        for drv, mon in zip(self.driver, self.monitor):
            drv.mem = self.mem
            drv.monitor = mon

    def connect_phase(self):
        for i, drv in enumerate(self.driver):
            drv.seq_item_port.connect(self.seqr[i].seq_item_export)
            drv.ap.connect(self.log[i].analysis_export)
