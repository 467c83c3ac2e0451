"""Environment of the builder testbench: a sequencer, driver and monitor per lane, one
scoreboard."""

from pyuvm import ConfigDB, uvm_env, uvm_sequencer

from hb_driver import HbHistDriver
from hb_monitor import HbHtabMonitor
from hb_scoreboard import HbScoreboard


class HbEnv(uvm_env):
    """Connects each lane's driven requests and collected results to the scoreboard."""

    def build_phase(self):
        self.lanes = ConfigDB().get(self, "", "LANES")
        self.seqr = [uvm_sequencer(f"seqr{i}", self) for i in range(self.lanes)]
        self.driver = [HbHistDriver(f"driver{i}", self, i) for i in range(self.lanes)]
        self.monitor = [HbHtabMonitor(f"monitor{i}", self, i) for i in range(self.lanes)]
        self.scoreboard = HbScoreboard("scoreboard", self, self.lanes)

    def connect_phase(self):
        for i in range(self.lanes):
            self.driver[i].seq_item_port.connect(self.seqr[i].seq_item_export)
            self.driver[i].ap.connect(self.scoreboard.exp_fifo[i].analysis_export)
            self.monitor[i].ap.connect(self.scoreboard.act_fifo[i].analysis_export)
