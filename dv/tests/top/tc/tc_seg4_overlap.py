"""Compress jobs whose overlap is measured: each segment's source reads and each job's
completion record, for the job-table and lane-idle checks of test_top_seg4_table.py."""

import pyuvm

from ampmodel.segment import split_segments
from tc_seg4_jobs import TcSeg4Jobs


@pyuvm.test()
class TcSeg4Overlap(TcSeg4Jobs):
    """TcSeg4Jobs (the same checks and summary); with ``after_first`` in mode "together", the
    first job is posted alone, and the others all at once as soon as every segment of the
    first job has issued a source read (so that the first job holds its lanes before the
    others reach dispatch). Every summary row also carries ``segment_reads``: per segment
    of the job's split (doc/compressed_output.rst, "Segments"), the AR cycles of the first
    and the last read burst that starts inside the segment's own bytes (priming reads of
    segment i + 1 lie in the last bytes of segment i and come early, so they never move the
    last read), and ``record_aw_cycle``, the AW cycle of the job's completion record."""

    def listen_reads(self, jobs):
        super().listen_reads(jobs)
        self.seg_reads = {}
        cfg = self.env.cfg
        self.splits = {id(job): split_segments(len(job.src), job.desc["lanes"],
                                               job.desc["prime_len"], cfg) for job in jobs}

        def listen(burst):
            for job in jobs:
                desc = getattr(job, "final_desc", None)
                if not desc:
                    continue
                off = burst["addr"] - desc["src_addr"]
                if not -64 < off < desc["src_len"]:
                    continue
                spans = self.seg_reads.setdefault(id(job), {})
                for seg in self.splits[id(job)]:
                    if seg.start <= max(off, 0) < seg.start + max(seg.size, 1):
                        first, _ = spans.get(seg.index, (burst["cycle"], 0))
                        spans[seg.index] = (first, burst["cycle"])
                return
        self.env.host.read_listeners.append(listen)

    def finish(self, job) -> dict:
        row = super().finish(job)
        spans = self.seg_reads.get(id(job), {})
        row["segment_reads"] = [spans.get(seg.index) for seg in self.splits[id(job)]]
        row["record_aw_cycle"] = job.expect.record_txn.aw_cycle
        return row

    async def post(self, jobs, together=False):
        """With ``after_first`` (and mode "together"), the first job is posted alone and the
        others at once as soon as every segment of the first job has read its source."""
        if not (together and self.params.get("after_first") and len(jobs) > 1):
            await super().post(jobs, together)
            return
        first = jobs[0]
        await super().post([first])
        count = len(self.splits[id(first)])
        await self.env.wait_for(
            lambda: len(self.seg_reads.get(id(first), {})) == count,
            "a source read in every segment of the first job", 400000)
        await super().post(jobs[1:], together=True)
