"""The expected outcome of one posted job, and what was observed of it."""

from cocotb.triggers import Event
from pyuvm import uvm_object

STATUS_FIELDS = ("status", "err_code", "queue", "flags", "job_id")
FULL_FIELDS = STATUS_FIELDS + ("consumed", "produced", "checksum", "err_bit_offset")


class AmpExpect(uvm_object):
    """Expected record, output and MSI of one job (from the reference model), plus the
    observed record, its cycles and the doorbell cycle.

    ``record`` is None when the job cannot report (unusable cmpl_addr: the queue takes a fault).
    ``output`` is the expected destination bytes (None: not checked). ``inflate_to`` is the
    source that Python's zlib must get back from a compress output (None: no check).
    """

    def __init__(self, name="expect"):
        super().__init__(name)
        self.job = None
        self.queue = 0
        self.qseq = 0
        self.cmpl_addr = 0
        self.record = None
        self.fields = FULL_FIELDS
        self.output = None
        self.inflate_to = None
        self.inflate_wbits = 15
        self.dst_addr = 0
        self.dst_cap = 0
        self.msi = None  # (addr, data) when an MSI must follow the record
        self.doorbell_cycle = None
        self.doorbell_done = None  # cycle of the doorbell write's response
        self.stamp_floor = None  # earliest cycle the start stamp may name
        self.observed = None
        self.partial = None  # AmpPartial of a job ended early (check "partial")
        self.record_txn = None
        self.msi_txn = None
        self.done = Event()
        self.errors = []

    @property
    def latency(self):
        """Core cycles from the doorbell write to the record's last W beat."""
        if self.record_txn is None or self.doorbell_cycle is None:
            return None
        return self.record_txn.w_cycle - self.doorbell_cycle

    def describe(self) -> str:
        desc = getattr(self.job, "final_desc", None) or self.job.desc
        return f"q{self.queue}#{self.qseq} job_id 0x{desc.get('job_id', 0):x} {self.job}"
