"""Environment of the checksum-combine bench: sequencer, driver, monitor, scoreboard."""

from pyuvm import uvm_env, uvm_sequencer

from cc_driver import CcDriver
from cc_monitor import CcMonitor
from cc_scoreboard import CcScoreboard


class CcEnv(uvm_env):
    def build_phase(self):
        self.seqr = uvm_sequencer("seqr", self)
        self.driver = CcDriver("driver", self)
        self.monitor = CcMonitor("monitor", self)
        self.scoreboard = CcScoreboard("scoreboard", self)

    def connect_phase(self):
        self.driver.seq_item_port.connect(self.seqr.seq_item_export)
        self.monitor.ap.connect(self.scoreboard.analysis_export)
