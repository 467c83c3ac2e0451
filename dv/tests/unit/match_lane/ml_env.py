"""Environment of the lane testbench: sequencer, driver, token monitor, scoreboard."""

from pyuvm import uvm_env, uvm_sequencer

from ml_driver import MlDriver
from ml_scoreboard import MlScoreboard
from ml_tok_monitor import MlTokMonitor


class MlEnv(uvm_env):
    """Connects the driver's items and the monitor's results to the scoreboard."""

    def build_phase(self):
        self.seqr = uvm_sequencer("seqr", self)
        self.driver = MlDriver("driver", self)
        self.monitor = MlTokMonitor("monitor", self)
        self.scoreboard = MlScoreboard("scoreboard", self)

    def connect_phase(self):
        self.driver.seq_item_port.connect(self.seqr.seq_item_export)
        self.driver.ap.connect(self.scoreboard.exp_fifo.analysis_export)
        self.monitor.ap.connect(self.scoreboard.act_fifo.analysis_export)
        self.scoreboard.drop_log = self.monitor.drop_log
