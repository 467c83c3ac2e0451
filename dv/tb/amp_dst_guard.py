"""Checks that a job writes nothing in its destination buffer past the bytes it produced."""

from amp_mem_alloc import AmpMemAlloc


class AmpDstGuard:
    """Listens to every write burst the host memory takes and keeps, per destination buffer of
    the jobs handed to ``watch``, the highest byte written (write responses OKAY or not).

    The data scoreboard already flags a write outside every destination buffer; this adds the
    bound inside the buffer: ``check(job)`` reports a write at or past ``dst_addr + produced``,
    with ``produced`` the model's count (or the record's, for jobs whose count depends on
    timing: checks "status" and "partial"). After a burst of the job took an error response,
    ``produced`` counts the bytes before the first failed burst and the bursts issued after it
    may lie past it (doc/descriptors.rst, "Completion record"): such a job is held to its
    buffer only. ``data_writes`` counts the bursts into the destination region."""

    def __init__(self, host):
        self.host = host
        self.jobs = []
        self.high = {}
        self.failed = set()
        self.data_writes = 0
        host.write_listeners.append(self._on_write)

    def watch(self, jobs):
        self.jobs += list(jobs)

    def _buffer_of(self, addr: int):
        """The job whose destination starts at or below ``addr`` and nearest to it."""
        best = None
        for job in self.jobs:
            desc = getattr(job, "final_desc", None)
            if desc is None or desc["dst_addr"] > addr:
                continue
            if best is None or desc["dst_addr"] > best.final_desc["dst_addr"]:
                best = job
        return best

    def _on_write(self, txn):
        if AmpMemAlloc.region_of(txn.addr) != "dst":
            return
        self.data_writes += 1
        for addr, chunk in txn.ops:
            job = self._buffer_of(addr)
            if job is not None:
                key = id(job)
                self.high[key] = max(self.high.get(key, addr), addr + len(chunk))
                if txn.bresp:
                    self.failed.add(key)

    def check(self, job, produced: int = None) -> list:
        """Problems of one finished job: a write past its produced bytes (a write below its
        buffer is past the end of the buffer before it, or outside every buffer)."""
        desc = job.final_desc
        if produced is None:
            produced = job.expect.record["produced"]
            if job.check in ("status", "partial") and job.expect.observed is not None:
                produced = job.expect.observed["produced"]
        high = self.high.get(id(job))
        if id(job) in self.failed:
            return []
        if high is not None and high > desc["dst_addr"] + produced:
            return [f"{job}: wrote up to byte {high - desc['dst_addr']} of its destination, "
                    f"past the {produced} bytes produced (dst_cap {desc['dst_cap']})"]
        return []
