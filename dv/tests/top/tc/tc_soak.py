"""Seeded random job mix at the top level: compress of every coding, level, lane count, prime
and format, inflate of Python's zlib streams of every strategy and level, nops, over every
queue in both priority classes with weights, under random memory timing; every byte of each
destination buffer checked."""

import random

import pyuvm

import gen_inf_cases
from ampmodel.segment import split_segments
from amp_base_test import AmpBaseTest
from amp_job import AmpJob
from amp_setup_seq import AmpSetupSeq

POISON = 0x5A
CODINGS = ("stored", "fixed", "dynamic", "auto")
LEVELS = ("fast", "default")
FORMATS = ("raw", "zlib", "gzip")
# Source sizes of the small jobs, and of the multi-segment compress jobs (a share of them).
MAX_SMALL = 6000
MULTI_SEG_BYTES = (65537, 90000)
MULTI_SEG_SHARE = 0.03
KINDS = (("compress", 0.5), ("decompress", 0.4), ("nop", 0.1))


@pyuvm.test()
class TcSoak(AmpBaseTest):
    """``jobs`` jobs (default 120) drawn from the seed, posted in batches of 1 to 8 at once
    over every queue of the configuration, each queue in a random priority class with a
    random weight (1 to 4). Compress: coding, level, format, lanes (1 to the lane count; a
    job of MULTI_SEG_BYTES runs on several lanes now and then), prime (0 to the
    configuration's largest), source from the text or the text-and-binary mix at a random
    offset and length, random source and destination offsets. Decompress: Python's zlib at a
    random level and strategy in a random format. Nops. The host memory returns reads after
    a random 2 to 300 cycles, out of order across IDs, write responses after 2 to 100, with
    back-pressure on every channel (``backpressure``, default 0.1).

    Before each job its whole destination buffer ``[dst, dst + cap)`` is filled with POISON;
    the scoreboards check the record and the output ``[dst, dst + produced)`` against the
    model (and through Python's zlib), and after the job every byte of ``[dst + produced,
    dst + cap)`` must still be POISON, except for a compress job of several segments, which
    stages segments in its destination buffer (doc/units/segment_scheduler.rst) and may
    leave staged bytes there (nothing outside the buffer, the data scoreboard). Not in the
    mix: stateful chains, gather, aborts."""

    max_cycles = 20_000_000

    async def body(self):
        env = self.env
        cfg = env.cfg
        rng = random.Random(self.params.seed)
        host = env.host
        host.set_read_latency(2, 300)
        host.set_read_reorder(True)
        host.set_max_reads(cfg.max_rd_outstanding)
        host.set_write_latency(2, 100)
        host.set_backpressure(float(self.params.get("backpressure", 0.1)))
        queues = list(range(cfg.num_queues))
        for q in queues:
            await AmpSetupSeq(f"setup_{q}", [q], 4, True, {q: rng.randrange(2)},
                              rng.randint(1, 4)).start(env.seqr)
        self.text = gen_inf_cases.case("text100000.txt")
        self.mix = gen_inf_cases.case("mix512k.bin")
        self.rng = rng
        self.poisoned = []
        self.staged_jobs = 0
        total = int(self.params.get("jobs", 120))
        posted = 0
        while posted < total:
            batch = [self.make_job(posted + i, rng.choice(queues))
                     for i in range(min(rng.randint(1, 8), total - posted))]
            await self.post(batch, together=True)
            await env.wait_jobs(batch, self.max_cycles)
            self.check_poison(batch)
            posted += len(batch)
        kinds = {}
        for job in self.poisoned:
            kinds[job.kind] = kinds.get(job.kind, 0) + 1
        self.logger.info(f"soak: {posted} jobs ({kinds}, {self.staged_jobs} of several "
                         f"segments), seed {self.params.seed}")

    def source(self, n: int) -> bytes:
        data = self.text if self.rng.random() < 0.5 else self.mix
        start = self.rng.randrange(0, len(data) - n)
        return data[start:start + n]

    def make_job(self, index: int, queue: int) -> AmpJob:
        rng = self.rng
        cfg = self.env.cfg
        r = rng.random()
        kind = next(k for k, share in self._cumulative() if r < share)
        name = f"soak{index}_{kind}"
        if kind == "nop":
            job = AmpJob(name, op="nop", queue=queue)
            job.kind = kind
            return job
        if kind == "compress":
            if rng.random() < MULTI_SEG_SHARE and cfg.num_cmp_lanes > 1:
                n = rng.randint(*MULTI_SEG_BYTES)
                lanes = rng.randint(2, cfg.num_cmp_lanes)
            else:
                n = rng.randint(0, MAX_SMALL)
                lanes = rng.randint(1, cfg.num_cmp_lanes)
            src = self.source(n)
            cap = n + n // 8 + 4096
            job = AmpJob(name, op="compress", queue=queue, src=src, fmt=rng.choice(FORMATS),
                         level=rng.choice(LEVELS), huff=rng.choice(CODINGS), lanes=lanes,
                         prime=rng.choice((0, 1024, cfg.max_prime)),
                         src_offset=rng.randrange(64), dst_cap=cap)
        else:
            data = self.source(rng.randint(1, MAX_SMALL))
            fmt = rng.choice(FORMATS)
            stream = gen_inf_cases.zlib_stream(data, rng.choice(gen_inf_cases.LEVELS),
                                               rng.choice(list(gen_inf_cases.STRATEGIES)), fmt)
            cap = len(data) + rng.randrange(1, 300)
            job = AmpJob(name, op="decompress", queue=queue, src=stream, fmt=fmt,
                         src_offset=rng.randrange(64), dst_cap=cap)
        dst = self.env.alloc.alloc("dst", cap, 64, rng.randrange(64))
        self.env.host.write(dst, bytes([POISON]) * cap)
        job.desc["dst_addr"] = dst
        job.desc["dst_cap"] = cap
        job.kind = kind
        self.poisoned.append(job)
        return job

    @staticmethod
    def _cumulative():
        total = 0.0
        for kind, share in KINDS:
            total += share
            yield kind, total
        yield KINDS[-1][0], 2.0

    def multi_segment(self, job) -> bool:
        desc = job.final_desc
        return job.kind == "compress" and len(split_segments(
            desc["src_len"], desc["lanes"], desc["prime_len"], self.env.cfg)) > 1

    def check_poison(self, jobs):
        for job in jobs:
            if job.kind == "nop":
                continue
            if self.multi_segment(job):
                # Staging in the destination buffer (doc/units/segment_scheduler.rst): a
                # segment's staged bytes may stay past the produced bytes.
                self.staged_jobs += 1
                continue
            desc = job.final_desc
            rec = job.expect.observed
            produced = min(rec["produced"], desc["dst_cap"])
            tail = self.env.host.read(desc["dst_addr"] + produced, desc["dst_cap"] - produced)
            bad = [i for i, b in enumerate(tail) if b != POISON]
            if bad:
                self.env.data_sb.error(f"{job}: {len(bad)} bytes of [dst + produced, dst + cap)"
                                       f" changed, the first at dst + {produced + bad[0]}")
