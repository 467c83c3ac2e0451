"""Dispatch order of jobs at the top level, seen as the first source read of each job."""


class AmpDispatchLog:
    """Watches the host memory's read bursts and records, for each watched job, the cycle of
    the first AR into its source buffer. An engine reads a job's source only once it has
    taken the job, and each engine takes its jobs in dispatch order, so the order of these
    first reads over the jobs of one engine is the queue manager's dispatch order
    (doc/units/queue_manager.rst, *Dispatch*). ``order`` lists the jobs in that order."""

    def __init__(self, host):
        self.ranges = []
        self.pending = []
        self.first_read = {}
        self.order = []
        host.read_listeners.append(self._on_read)

    def watch(self, jobs):
        """Watch ``jobs``; may be called before they are posted (their source buffers are
        looked up once the driver has filled their descriptors)."""
        self.pending += list(jobs)

    def _resolve(self):
        still = []
        for job in self.pending:
            desc = getattr(job, "final_desc", None)
            if desc is None:
                still.append(job)
            elif desc.get("src_len", 0):
                self.ranges.append((desc["src_addr"], desc["src_addr"] + desc["src_len"], job))
        self.pending = still

    def _on_read(self, burst):
        addr = burst["addr"]
        if self.pending:
            self._resolve()
        for lo, hi, job in self.ranges:
            # A burst's address is bus-aligned: it may start up to a beat below the source.
            if lo - 64 < addr < hi and id(job) not in self.first_read:
                self.first_read[id(job)] = burst["cycle"]
                self.order.append(job)
                break

    def started(self, job):
        """Cycle of the job's first source read, or None."""
        return self.first_read.get(id(job))
