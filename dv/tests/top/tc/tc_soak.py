"""Seeded random job mix at the top level: compress of every coding, level, lane count, prime
and format, inflate of Python's zlib streams of every strategy and level, stateful chains,
gather lists, nops and queue aborts, over every queue in both priority classes with weights,
under random memory timing with out-of-order, interleaved read data and back-pressure."""

import random

import pyuvm

import gen_inf_cases
from ampmodel.context import CTX_BYTES, StreamState
from ampmodel.gather import gather_desc_fields, pack_gather_list
from ampmodel.records import FLAG_IRQ, ErrCode, stateful_flags
from amp_base_test import AmpBaseTest
from amp_job import FORMATS, AmpJob
from amp_setup_seq import AmpSetupSeq

CODINGS = ("stored", "fixed", "dynamic", "auto")
LEVELS = ("fast", "default")
FORMAT_NAMES = ("raw", "zlib", "gzip")
# Source sizes of the small jobs, and of the multi-segment compress jobs (a share of them).
MAX_SMALL = 6000
MULTI_SEG_BYTES = (65537, 90000)
MULTI_SEG_SHARE = 0.03
# Shares of the items of a batch; a "chain" is one stateful stream of 2 to 4 jobs, an
# "abort" a decompress job on a queue of its own that is aborted once its reads are in
# flight.
KINDS = (("compress", 0.38), ("decompress", 0.3), ("chain", 0.1), ("gather", 0.1),
         ("nop", 0.08), ("abort", 0.04))
ABORT_BYTES = 20000
WEIGHTS = (2, 15)


@pyuvm.test()
class TcSoak(AmpBaseTest):
    """``jobs`` jobs (default 120) drawn from the seed, in batches of 1 to 8 items posted at
    once over every queue of the configuration, each queue in a random priority class with a
    random weight (2 to 15). Items:

    * compress: coding, level, format, lanes (1 to the lane count; a job of MULTI_SEG_BYTES
      runs on several lanes now and then), prime (0 to the configuration's largest), source
      from the text or the text-and-binary mix at a random offset, length and alignment,
      destination at a random alignment;
    * decompress: Python's zlib at a random level and strategy in a random format;
    * chain: a stream of Python's zlib cut into 2 to 4 stateful jobs (first, middle, last) at
      random bytes, posted in order on one queue with one context record;
    * gather: a compress or decompress job whose source lies in 1 to 12 elements of a gather
      list (odd lengths and alignments, a zero-length element now and then);
    * nop;
    * abort: a stored-block decompress job of ABORT_BYTES on a queue that no other item of
      the batch uses, aborted (QCTRL.ABORT) once one of its source reads is in flight; it
      must complete with ABORTED (its counts, checksum and bytes under the model's rules,
      AmpPartial), QSTATUS.ABORTED is then cleared.

    Host memory: reads answered after a random 2 to 300 cycles, out of order across IDs, the
    R beats of up to four bursts of different IDs interleaved; write responses after 2 to
    100 cycles; back-pressure on every channel (``backpressure``, default 0.1).

    Checked for every job: its record and output against the model (and a compress output
    through Python's zlib) by the scoreboards; the host-memory guard's checks (destination
    poisoned before the job, every byte of it written as produced, nothing past it or after
    the record, context-record writes); the reads and writes outstanding at the AXI port
    never past the configuration's limits (AmpAxiLimits)."""

    max_cycles = 60_000_000

    async def body(self):
        env = self.env
        cfg = env.cfg
        rng = random.Random(self.params.seed)
        host = env.host
        host.set_read_latency(2, 300)
        host.set_read_reorder(True)
        host.set_read_interleave(4)
        host.set_write_latency(2, 100)
        host.set_backpressure(float(self.params.get("backpressure", 0.1)))
        self.limits = env.watch_axi_limits()
        queues = list(range(cfg.num_queues))
        for q in queues:
            await AmpSetupSeq(f"setup_{q}", [q], 5, True, {q: rng.randrange(2)},
                              rng.randint(*WEIGHTS)).start(env.seqr)
        self.text = gen_inf_cases.case("text100000.txt")
        self.mix = gen_inf_cases.case("mix512k.bin")
        self.rng = rng
        self.counts = {}
        total = int(self.params.get("jobs", 120))
        posted = 0
        while posted < total:
            items = []
            abort_queue = None
            for _ in range(rng.randint(1, 8)):
                kind = self.pick_kind()
                if kind == "abort" and items:
                    kind = "decompress"  # an abort victim is the first item of its batch
                queue = rng.choice([q for q in queues if q != abort_queue])
                if kind == "abort":
                    abort_queue = queue
                items.append((kind, queue, self.make_item(kind, queue, posted)))
                posted += len(items[-1][2])
            jobs = [job for _, _, item in items for job in item]
            abort = next(((q, item[0]) for k, q, item in items if k == "abort"), None)
            if abort is not None:
                others = [j for j in jobs if j.queue != abort[0]]
                await self.post([abort[1]])
                await self.post(others, together=True)
                await self.abort(*abort)
            else:
                await self.post(jobs, together=True)
            await env.wait_jobs(jobs, self.max_cycles)
            for kind, _, item in items:
                self.counts[kind] = self.counts.get(kind, 0) + len(item)
        self.logger.info(f"soak: {posted} jobs {self.counts}, seed {self.params.seed}; "
                         f"{env.mem_guard.checked} records guarded; {self.limits}")

    def pick_kind(self) -> str:
        r = self.rng.random()
        total = 0.0
        for kind, share in KINDS:
            total += share
            if r < total:
                return kind
        return KINDS[0][0]

    def source(self, n: int) -> bytes:
        data = self.text if self.rng.random() < 0.5 else self.mix
        start = self.rng.randrange(0, len(data) - n)
        return data[start:start + n]

    def stream(self, n: int, fmt: str) -> bytes:
        return gen_inf_cases.zlib_stream(self.source(n), self.rng.choice(gen_inf_cases.LEVELS),
                                         self.rng.choice(list(gen_inf_cases.STRATEGIES)), fmt)

    def make_item(self, kind: str, queue: int, index: int) -> list:
        rng = self.rng
        name = f"soak{index}_{kind}"
        if kind == "nop":
            return [AmpJob(name, op="nop", queue=queue)]
        if kind == "compress":
            return [self.compress_job(name, queue)]
        if kind == "decompress":
            fmt = rng.choice(FORMAT_NAMES)
            stream = self.stream(rng.randint(1, MAX_SMALL), fmt)
            return [AmpJob(name, op="decompress", queue=queue, src=stream, fmt=fmt,
                           src_offset=rng.randrange(64), dst_offset=rng.randrange(64))]
        if kind == "chain":
            return self.chain(name, queue)
        if kind == "gather":
            return [self.gather_job(name, queue)]
        if kind == "abort":
            data = self.text[rng.randrange(0, 60000):][:ABORT_BYTES]
            job = AmpJob(name, op="decompress", queue=queue, fmt="raw",
                         src=gen_inf_cases.zlib_stream(data, 0, "default", "raw"),
                         src_offset=rng.randrange(64), dst_offset=rng.randrange(64),
                         check="partial", expect_err=ErrCode.ABORTED)
            return [job]
        raise ValueError(kind)

    def compress_job(self, name: str, queue: int, src: bytes = None, **desc) -> AmpJob:
        rng = self.rng
        cfg = self.env.cfg
        if src is None and rng.random() < MULTI_SEG_SHARE and cfg.num_cmp_lanes > 1:
            src = self.source(rng.randint(*MULTI_SEG_BYTES))
            lanes = rng.randint(2, cfg.num_cmp_lanes)
        else:
            src = self.source(rng.randint(0, MAX_SMALL)) if src is None else src
            lanes = rng.randint(1, cfg.num_cmp_lanes)
        return AmpJob(name, op="compress", queue=queue, src=src,
                      fmt=rng.choice(FORMAT_NAMES), level=rng.choice(LEVELS),
                      huff=rng.choice(CODINGS), lanes=lanes,
                      prime=rng.choice((0, 1024, cfg.max_prime)),
                      src_offset=rng.randrange(64), dst_offset=rng.randrange(64),
                      dst_cap=len(src) + len(src) // 8 + 4096, **desc)

    def chain(self, name: str, queue: int) -> list:
        rng = self.rng
        fmt = rng.choice(FORMAT_NAMES)
        stream = self.stream(rng.randint(1, MAX_SMALL), fmt)
        parts = rng.randint(2, 4)
        cuts = sorted(rng.sample(range(1, len(stream)), min(parts - 1, len(stream) - 1)))
        bounds = [0] + cuts + [len(stream)]
        ctx = self.env.alloc.alloc("ctx", CTX_BYTES, 64)
        state = StreamState(FORMATS[fmt], queue)
        jobs = []
        count = len(bounds) - 1
        for i, (a, b) in enumerate(zip(bounds, bounds[1:])):
            pos = "first" if i == 0 else "last" if i == count - 1 else "middle"
            job = AmpJob(f"{name}_{i}", op="decompress", queue=queue, fmt=fmt,
                         src=stream[a:b], flags=stateful_flags(pos) | FLAG_IRQ,
                         ctx_addr=ctx, dst_cap=MAX_SMALL + 64,
                         src_offset=rng.randrange(64), dst_offset=rng.randrange(64))
            job.stream = state
            jobs.append(job)
        return jobs

    def gather_job(self, name: str, queue: int) -> AmpJob:
        rng = self.rng
        host = self.env.host
        alloc = self.env.alloc
        decompress = rng.random() < 0.5
        fmt = rng.choice(FORMAT_NAMES)
        n = rng.randint(1, MAX_SMALL)
        src = self.stream(n, fmt) if decompress else self.source(n)
        pieces = min(len(src), rng.randint(1, 12))
        cuts = sorted(rng.sample(range(1, len(src)), pieces - 1)) if pieces > 1 else []
        bounds = [0] + cuts + [len(src)]
        entries = []
        for a, b in zip(bounds, bounds[1:]):
            if rng.random() < 0.1:
                entries.append((alloc.alloc("src", 1, 64, rng.randrange(64)), 0))
            addr = alloc.alloc("src", b - a, 64, rng.randrange(64))
            host.write(addr, src[a:b])
            entries.append((addr, b - a))
        list_addr = alloc.alloc("src", 16 * len(entries), 64, rng.randrange(64))
        host.write(list_addr, pack_gather_list(entries))
        fields = gather_desc_fields(list_addr, entries, FLAG_IRQ, len(src))
        if decompress:
            return AmpJob(name, op="decompress", queue=queue, src=src, fmt=fmt,
                          dst_offset=rng.randrange(64), **fields)
        fields.pop("src_len")
        return self.compress_job(name, queue, src, **fields)

    async def abort(self, queue: int, job: AmpJob):
        env = self.env
        desc = job.final_desc
        lo = desc["src_addr"]
        await env.wait_for(lambda: env.host.reads_in_range(lo - 64, lo + desc["src_len"]) > 0
                           or job.expect.done.is_set(), "the abort victim's reads", 400000)
        await self.abort_queue(queue)
        await env.wait_jobs([job], self.max_cycles)
        await self.wait_qstatus(queue, "ABORTED", "the abort")
        await env.regs.write("QSTATUS", env.regs.map.pack("QSTATUS", ABORTED=1), queue)
