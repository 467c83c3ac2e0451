"""Decompress jobs over a set of streams; every record and output checked against the model."""

import json
import random
from pathlib import Path

import pyuvm

import gen_inf_cases
from amp_axi_write import AmpAxiWrite
from amp_base_test import AmpBaseTest
from amp_dst_guard import AmpDstGuard
from amp_job import AmpJob
from ampmodel.records import ErrCode
from tc_inf_unsupported import check_unsupported


@pyuvm.test()
class TcInfStreams(AmpBaseTest):
    """Posts one decompress job per stream of the set in ``set_file`` (written by the pytest
    side with gen_inf_cases.save_set), spread over two queues at unaligned source and
    destination offsets, in batches. The scoreboards compare every completion record (status,
    error code and bit offset, consumed, produced, checksum) and the destination bytes with the
    reference model, whose output for a valid stream is checked here to be the original. No
    byte may be written past a job's produced bytes (AmpDstGuard) or outside its buffer (data
    scoreboard).

    Parameters: ``set_file``; ``latency``, ``wr_latency`` and ``backpressure`` (applied by the
    base test); ``rd_latency_range`` ([lo, hi]: a random read latency per burst); ``batch``
    (streams posted before waiting, default 8); ``follow``: each stream job is followed on its
    queue by a job on a small valid stream, which must complete normally (after an error, the
    queue and the lane go on); ``selftest``: at the end, planted writes show that the out-of-buffer checks
    report; ``unsupported_ok``: a job on a stream with a dynamic Huffman block may instead
    complete with UNSUPPORTED, which is then checked in full (check_unsupported) and counted;
    ``result_file``: where the count and the names of such jobs are written (JSON), for the
    pytest side to mark the test as an expected failure."""

    max_cycles = 3_000_000

    async def body(self):
        rng = random.Random(self.params.seed)
        host = self.env.host
        if self.params.get("rd_latency_range"):
            host.set_read_latency(*self.params.get("rd_latency_range"))
        items = gen_inf_cases.load_set(self.params.get("set_file"))
        if not items:
            raise AssertionError(f"stream set {self.params.get('set_file')} is empty")
        queues = self.queues(2)
        await self.setup(queues, ring_log2=5)
        guard = AmpDstGuard(host)
        batch = int(self.params.get("batch", 8))
        follow = bool(self.params.get("follow"))
        unsupported_ok = bool(self.params.get("unsupported_ok"))
        self.unsupported = []
        self.unsupported_ids = set()
        follow_data = gen_inf_cases.case("text100000.txt")[60000:60300]
        follow_stream = gen_inf_cases.zlib_stream(follow_data, 6, "fixed", "zlib")
        jobs = []
        for start in range(0, len(items), batch):
            part = []
            for i, item in enumerate(items[start:start + batch]):
                job = AmpJob(item["name"], op="decompress", queue=queues[i % len(queues)],
                             fmt=item["fmt"], src=item["stream"], src_offset=rng.randrange(64),
                             dst_offset=rng.randrange(64))
                if "dst_cap" in item:
                    job.dst_cap = item["dst_cap"]
                part.append(job)
                if follow:
                    part.append(AmpJob(f"after_{item['name']}", op="decompress",
                                       queue=job.queue, fmt="zlib", src=follow_stream,
                                       dst_offset=rng.randrange(64)))
            guard.watch(part)
            await self.post(part)
            stream_jobs = part[::2] if follow else part
            for job, item in zip(stream_jobs, items[start:start + batch]):
                exp = job.expect
                if item["data"] is not None and (exp.output != item["data"]
                                                 or exp.record["err_code"]):
                    raise AssertionError(f"{item['name']}: the model does not inflate the "
                                         f"stream to its original")
            await self.env.wait_jobs(part, max_cycles=600000)
            jobs += part
            for job, item in zip(stream_jobs, items[start:start + batch]):
                rec = job.expect.observed
                if (unsupported_ok and item["dynamic"] and rec is not None
                        and rec["err_code"] == ErrCode.UNSUPPORTED):
                    self._unsupported(job, item)
            for job in part:
                answered = job.expect.observed if id(job) in self.unsupported_ids else None
                for text in guard.check(job, None if answered is None
                                        else answered["produced"]):
                    self.env.data_sb.error(text)
                exp = job.expect
                rec = exp.observed
                self.logger.info(f"{job.get_name()}: {exp.record['produced']} B, err "
                                 f"0x{rec['err_code']:02x}, doorbell to record {exp.latency} "
                                 f"cycles")
            if follow:
                for job in part[1::2]:
                    if job.expect.output != follow_data:
                        raise AssertionError(f"{job}: the model's output is not the original")
        self.logger.info(f"{len(jobs)} jobs, {guard.data_writes} data bursts, "
                         f"{len(self.unsupported)} answered UNSUPPORTED")
        if self.params.get("result_file"):
            Path(self.params.get("result_file")).write_text(json.dumps(
                {"jobs": len(items), "unsupported": self.unsupported}))
        if self.params.get("selftest"):
            self.check_the_checks(guard, jobs[0])

    def _unsupported(self, job, item):
        check_unsupported(self.env, job, item["fmt"])
        self.unsupported.append(item["name"])
        self.unsupported_ids.add(id(job))

    def check_the_checks(self, guard, job):
        """Offers the data scoreboard and the guard a write past the end of a finished job's
        buffer and one past its produced bytes: each must be reported (and is then removed)."""
        desc = job.final_desc
        produced = job.expect.record["produced"]
        sb = self.env.data_sb
        for addr, must in ((desc["dst_addr"] + desc["dst_cap"], "data scoreboard"),
                           (desc["dst_addr"] + produced, "destination guard")):
            txn = AmpAxiWrite("planted")
            txn.addr = addr // 64 * 64
            txn.ops = [(addr, b"\x5a")]
            before = len(sb.errors)
            guard._on_write(txn)
            sb._data(txn)
            found = sb.errors[before:] + guard.check(job)
            del sb.errors[before:]
            guard.high.pop(id(job), None)
            if not found:
                raise AssertionError(f"a planted write at byte {addr - desc['dst_addr']} of "
                                     f"{job.get_name()}'s destination was not reported by the "
                                     f"{must}")
            if must == "data scoreboard" and not any("outside" in t for t in found):
                raise AssertionError(f"the data scoreboard did not report a write outside the "
                                     f"destination buffers: {found}")
        self.logger.info("planted writes past the buffer and past the produced bytes were "
                         "reported")
