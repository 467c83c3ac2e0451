"""Read bursts each inflate lane keeps in flight, counted on the AXI port, against the cap of
doc/units/inflate_lane.rst ("Source reads and their cap")."""

import random

import pyuvm

import gen_inf_cases
from ampmodel.context import CTX_BYTES, StreamState
from ampmodel.records import FLAG_IRQ, Format, stateful_flags
from amp_base_test import AmpBaseTest
from amp_job import AmpJob

# From the page: chunk bytes K and cap C (chunks a lane has requested and not fully taken).
CHUNK_BYTES = {0: 256, 1: 512}
CAP = {0: 16, 1: 2}


@pyuvm.test()
class TcInfReads(AmpBaseTest):
    """Decompress jobs on every inflate lane at once under a 200-cycle read latency (the
    page's reason for the cap), with write back-pressure so that lanes stall: a stored-block
    stream (the source passes at the read rate), a zlib level-6 stream of text and, on the
    first queue, a stateful stream of a first and a last job (the last job reads the context
    record before its source). Sources lie at a 4 KiB boundary plus ``src_offset`` (0:
    every chunk is one burst; odd: a chunk may take two).

    At every AR the bursts in flight (AR taken, last R beat not yet sent) that fall in one
    job's reads (its source range, and its context record for a middle or last job) are
    counted. Since a lane asks for a chunk only while it holds fewer than C, and returns a
    chunk's credit only after taking its last beat, which follows the burst's last R beat,
    the count of any job must never exceed C bursts for aligned sources, 2 * C for odd
    ones, and its bytes in flight (whole beats of those bursts) never exceed C * (K + one
    beat). The jobs themselves are checked against the model by the scoreboards. The peak
    per job is logged."""

    max_cycles = 3_000_000

    def on_read(self, burst):
        for job in self.watch:
            ranges = job.read_ranges
            inside = [b for b in self.env.host.reads_in_flight.values()
                      if any(lo <= b["addr"] < hi for lo, hi in ranges)]
            if not inside:
                continue
            count = len(inside)
            beats = sum(b["len"] for b in inside)
            job.peak = max(job.peak, count)
            job.peak_bytes = max(job.peak_bytes, beats * self.beat)
            if count > self.burst_cap and len(self.errors) < 20:
                self.errors.append(f"{job.get_name()}: {count} read bursts in flight at cycle "
                                   f"{burst['cycle']}, above {self.burst_cap}")
            if beats * self.beat > self.byte_cap and len(self.errors) < 20:
                self.errors.append(f"{job.get_name()}: {beats * self.beat} bytes of reads in "
                                   f"flight at cycle {burst['cycle']}, above {self.byte_cap}")

    def place(self, data: bytes) -> int:
        addr = self.env.alloc.alloc("src", len(data) + 4096, 4096, self.offset)
        self.env.host.write(addr, data)
        return addr

    def source_job(self, name, queue, stream, fmt, cap, **extra):
        addr = self.place(stream)
        job = AmpJob(name, op="decompress", queue=queue, fmt=fmt, src=stream, src_addr=addr,
                     dst_cap=cap, dst_offset=self.rng.randrange(64), **extra)
        job.read_ranges = [(addr, addr + len(stream))]
        if extra.get("ctx_addr"):
            job.read_ranges.append((extra["ctx_addr"], extra["ctx_addr"] + CTX_BYTES))
        job.peak = 0
        job.peak_bytes = 0
        return job

    async def body(self):
        cfg = self.env.cfg
        config = self.params.config
        self.rng = random.Random(self.params.seed)
        self.offset = int(self.params.get("src_offset", 0))
        self.errors = []
        self.beat = cfg.axi_data_w // 8
        cap = CAP[config]
        self.burst_cap = cap if self.offset == 0 else 2 * cap
        self.byte_cap = cap * (CHUNK_BYTES[config] + self.beat)
        host = self.env.host
        host.set_read_latency(200)
        host.set_write_latency(20)
        host.set_backpressure(float(self.params.get("backpressure", 0.3)),
                              channels=("aw", "w", "b"))
        queues = self.queues(cfg.num_inf_lanes + 1)
        await self.setup(queues, ring_log2=3)
        text = gen_inf_cases.case("text100000.txt")
        stored = gen_inf_cases.text_binary_mix(8000, 5000)
        self.watch = [
            self.source_job("stored_l0", queues[-1], gen_inf_cases.zlib_stream(
                stored, 0, "default", "raw"), "raw", len(stored) + 64),
            self.source_job("text_l6", queues[0], gen_inf_cases.zlib_stream(
                text[:6000], 6, "default", "zlib"), "zlib", 6064),
        ]
        if cfg.num_inf_lanes > 1:
            self.watch.append(self.source_job("mix_l6", queues[1], gen_inf_cases.zlib_stream(
                gen_inf_cases.text_binary_mix(6000, 9000), 6, "default", "gzip"), "gzip",
                6064))
        data = text[40000:46000]
        stream = gen_inf_cases.zlib_stream(data, 6, "default", "gzip")
        ctx = self.env.alloc.alloc("ctx", CTX_BYTES, 64)
        state = StreamState(Format.GZIP, queues[0])
        cut = len(stream) // 3
        parts = []
        for pos, part in (("first", stream[:cut]), ("last", stream[cut:])):
            job = self.source_job(f"state_{pos}", queues[0], part, "gzip", len(data) + 64,
                                  flags=stateful_flags(pos) | FLAG_IRQ, ctx_addr=ctx)
            job.stream = state
            parts.append(job)
        self.watch += parts
        host.read_listeners.append(self.on_read)
        await self.post(self.watch, together=True)
        await self.env.wait_jobs(self.watch, self.max_cycles)
        for job in self.watch:
            self.logger.info(f"{job.get_name()}: peak {job.peak} bursts, {job.peak_bytes} "
                             f"bytes in flight (cap {self.burst_cap} bursts, "
                             f"{self.byte_cap} bytes)")
        if not any(job.peak for job in self.watch):
            self.errors.append("no read burst of the watched jobs was seen")
        if self.errors:
            raise AssertionError("\n".join(self.errors))
