"""Environment of the inflate-lane bench: source memory, destination sink, timing probe."""

from pyuvm import uvm_env

from inf_dst_sink import InfDstSink
from inf_probe import InfProbe
from inf_src_mem import InfSrcMem


class InfEnv(uvm_env):
    """The lane's memory sides and its block-layer probe; the jobs are driven by the test."""

    def build_phase(self):
        self.src = InfSrcMem("src", self)
        self.dst = InfDstSink("dst", self)
        self.probe = InfProbe("probe", self)
