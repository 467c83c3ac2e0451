"""Monitor of the AXI4 write channels: every burst, cycle-stamped and classified."""

from pyuvm import ConfigDB, uvm_analysis_port, uvm_monitor

from amp_mem_alloc import AmpMemAlloc


class AmpWriteMonitor(uvm_monitor):
    """Publishes each write burst that the host memory takes (AmpAxiWrite, with AW, last-W
    and B cycles) on ``ap``, with ``kind`` "cmpl" for bursts into the completion-record region,
    "msi" for the MSI region, "ctx" for the context-record region of stateful jobs, "trace"
    for the job trace ring's region and "data" for anything else. Keeps counts per kind and the
    MSI bursts in ``msi_log`` (queue order checks use the cycles)."""

    def build_phase(self):
        self.ap = uvm_analysis_port("ap", self)
        self.counts = {"cmpl": 0, "msi": 0, "ctx": 0, "trace": 0, "data": 0}
        self.msi_log = []
        self.writes = []

    def connect_phase(self):
        env = ConfigDB().get(self, "", "ENV")
        env.host.write_listeners.append(self._on_write)
        self.keep = env.keep_writes

    def _on_write(self, txn):
        region = AmpMemAlloc.region_of(txn.addr)
        txn.kind = region if region in ("cmpl", "msi", "ctx", "trace") else "data"
        self.counts[txn.kind] += 1
        if txn.kind == "msi":
            self.msi_log.append(txn)
        if self.keep:
            self.writes.append(txn)
        self.ap.write(txn)
