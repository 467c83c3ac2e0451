"""LZ4 block decompress jobs (format 4) over a set of blocks; records and output checked
against the model."""

import random

import pyuvm

import gen_inf_cases
from amp_base_test import AmpBaseTest
from amp_dispatch_log import AmpDispatchLog
from amp_dst_guard import AmpDstGuard
from amp_job import AmpJob
from amp_predictor import built


@pyuvm.test()
class TcLz4Jobs(AmpBaseTest):
    """Posts one decompress job per source of the set in ``set_file`` (written by
    test_top_lz4 with gen_inf_cases.save_set: ``name``, ``fmt`` "lz4", ``stream`` (the
    block), ``data`` (the original of a valid block, else None) and ``dst_cap`` (optional;
    the driver's default is the model's output plus 256)), spread over two queues at
    unaligned source and destination offsets, ``batch`` at a time (default 8) posted
    together, so that with two inflate lanes both run. The scoreboards compare every record
    (status, code, offset, consumed, produced, checksum) and the destination with the model,
    whose output for a valid block is checked here to be the original; AmpDstGuard and the
    data scoreboard report any byte written past the produced bytes or outside the buffer.

    ``lanes_busy``: fails unless two jobs of the set ran at once, each from its first source
    read to its completion record's last W beat (a lane runs one job at a time, so two such
    jobs ran on the two lanes); checked once the build has LZ4 (before, format-4 jobs end at
    the descriptor check and read no source)."""

    max_cycles = 4_000_000

    async def body(self):
        rng = random.Random(self.params.seed)
        host = self.env.host
        items = gen_inf_cases.load_set(self.params.get("set_file"))
        if not items:
            raise AssertionError(f"source set {self.params.get('set_file')} is empty")
        queues = self.queues(2)
        await self.setup(queues, ring_log2=5)
        guard = AmpDstGuard(host)
        log = AmpDispatchLog(host)
        batch = int(self.params.get("batch", 8))
        jobs = []
        for start in range(0, len(items), batch):
            chunk = items[start:start + batch]
            part = []
            for i, item in enumerate(chunk):
                part.append(AmpJob(item["name"], op="decompress", queue=queues[i % len(queues)],
                                   fmt=item.get("fmt", "lz4"), src=item["stream"],
                                   dst_cap=item.get("dst_cap"),
                                   src_offset=rng.randrange(64), dst_offset=rng.randrange(64)))
            guard.watch(part)
            log.watch(part)
            await self.post(part, together=True)
            for job, item in zip(part, chunk):
                if item["data"] is not None and built("lz4") and (
                        job.expect.output != item["data"] or job.expect.record["err_code"]):
                    raise AssertionError(f"{item['name']}: the model's output is not the "
                                         f"original")
            await self.env.wait_jobs(part, max_cycles=2_000_000)
            for job in part:
                for text in guard.check(job):
                    self.env.data_sb.error(text)
                rec = job.expect.observed
                self.logger.info(f"{job.get_name()}: {len(job.src)} B -> {rec['produced']} B, "
                                 f"err 0x{rec['err_code']:02x} at bit {rec['err_bit_offset']}, "
                                 f"doorbell to record {job.expect.latency} cycles")
            jobs += part
        self.logger.info(f"{len(jobs)} jobs, {guard.data_writes} data bursts")
        if self.params.get("lanes_busy") and built("lz4"):
            self.check_overlap(jobs, log)

    def check_overlap(self, jobs, log):
        spans = []
        for job in jobs:
            start = log.started(job)
            txn = job.expect.record_txn
            if start is not None and txn is not None:
                spans.append((start, txn.w_cycle, job.get_name()))
        spans.sort()
        for (a_start, a_end, a_name), (b_start, _, b_name) in zip(spans, spans[1:]):
            if b_start < a_end:
                self.logger.info(f"{a_name} and {b_name} ran at once (cycles {a_start} to "
                                 f"{a_end}, {b_name} from {b_start})")
                return
        raise AssertionError(f"no two of the {len(spans)} jobs ran at once: the second "
                             f"inflate lane was not used")
