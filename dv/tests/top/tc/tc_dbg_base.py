"""Base of the debug and performance unit's tests: register helpers for the counters, the
trace and the halt control (doc/registers.rst), the known jobs, and an error list."""

import random
import zlib

import ampmodel
import cmp_inputs
from ampmodel import perf
from ampmodel.records import Format
from amp_base_test import AmpBaseTest
from amp_clocks import AmpClocks
from amp_job import AmpJob

RESP_OKAY = 0
RESP_SLVERR = 2
# Cycles the block is left idle after a job's completion before counters are stopped: the
# MSI write follows the record; nothing else is in flight after it.
SETTLE_CYCLES = 300
HALT_POLLS = 200


def known_compress_input(cfg) -> bytes:
    """The known compress job's source: text with a run and a binary tail, 6 KiB, so that
    literals, several match-length bins and (on the bring-up token buffer) blocks appear."""
    text = cmp_inputs.make_input("text:4K", cfg)
    return text + b"=" * 300 + cmp_inputs.make_input("random:1K", cfg) + text[:700]


def known_inflate_stream(size: int = 6144, seed: int = 21) -> tuple:
    """(data, zlib stream) of the known inflate job: Python's zlib at level 6 with a full
    flush in the middle, so that the stream holds dynamic blocks and an empty stored block."""
    rng = random.Random(seed)
    words = [b"counter ", b"event ", b"select ", b"trace ", b"halt ", b"step "]
    data = bytearray()
    while len(data) < size:
        data += rng.choice(words) if rng.random() < 0.8 else bytes([rng.randrange(256)])
    data = bytes(data[:size])
    comp = zlib.compressobj(6, zlib.DEFLATED, 15)
    stream = comp.compress(data[:size // 2]) + comp.flush(zlib.Z_FULL_FLUSH)
    stream += comp.compress(data[size // 2:]) + comp.flush()
    return data, stream


class AmpDbgTest(AmpBaseTest):
    """AmpBaseTest with the PERF, TRACE and DBG registers by name and an error list that the
    test raises at its end (``finish``)."""

    max_cycles = 3_000_000

    def fail(self, text: str):
        self.errors.append(text)
        self.logger.error(text)

    def expect_eq(self, what: str, got, want):
        if got != want:
            self.fail(f"{what}: {got} (want {want})")

    def finish(self):
        if self.errors:
            raise AssertionError(f"{len(self.errors)} errors, first: {self.errors[0]}")

    # Enumerations of the register dictionary --------------------------------------------
    def enum(self, name: str, item: str) -> int:
        return self.env.regs.map.enums[name][item]

    def event(self, name: str) -> int:
        return self.enum("amp_perf_event_e", name)

    # Performance counters -----------------------------------------------------------------
    async def perf_ctrl(self, enable=0, freeze=0, snapshot=0, clear=0):
        regs = self.env.regs
        await regs.write("PERF_CTRL", regs.map.pack("PERF_CTRL", ENABLE=enable, FREEZE=freeze,
                                                    SNAPSHOT=snapshot, CLEAR=clear))

    async def select(self, n: int, event: str, lane: int = 0, sub: int = 0):
        regs = self.env.regs
        await regs.write("PERF_SEL[n]", regs.map.pack("PERF_SEL[n]", EVENT=self.event(event),
                                                   LANE=lane, SUB=sub), n)

    async def counter(self, n: int) -> int:
        """PERF_CNT[n] (the last snapshot), low half first."""
        regs = self.env.regs
        lo = await regs.read("PERF.PERF_CNT[n].LO", n)
        hi = await regs.read("PERF.PERF_CNT[n].HI", n)
        return hi << 32 | lo

    async def snapshot_counters(self, count: int, enable=0, freeze=0, read=None):
        """Take a snapshot; return counters 0 to count-1 as a list, or with ``read`` those
        counters as a dict by index."""
        await self.perf_ctrl(enable=enable, freeze=freeze, snapshot=1)
        if read is not None:
            return {n: await self.counter(n) for n in read}
        return [await self.counter(n) for n in range(count)]

    async def measure(self, selections, action) -> dict:
        """Counts of ``selections`` ((event, lane, sub) triples) over ``action()``, in as
        many runs of the action as the configuration's counters need: per run, every counter
        selected (which sets it to 0), counters enabled, the action run, the block left idle
        for SETTLE_CYCLES, counters disabled, snapshot taken and read."""
        n = self.env.cfg.num_perf_counters
        counts = {}
        for first in range(0, len(selections), n):
            batch = selections[first:first + n]
            for i, (event, lane, sub) in enumerate(batch):
                await self.select(i, event, lane, sub)
            await self.perf_ctrl(enable=1)
            await action()
            await self.env.clocks.cycles(SETTLE_CYCLES)
            await self.perf_ctrl(enable=0)
            values = await self.snapshot_counters(len(batch))
            counts.update(zip(batch, values))
        return counts

    # Jobs -----------------------------------------------------------------------------------
    def compress_job(self, name: str, queue: int, data: bytes, huff: str = "dynamic",
                     level: str = "default", **kw) -> AmpJob:
        return AmpJob(name, op="compress", queue=queue, src=data, fmt="raw", level=level,
                      huff=huff, lanes=1, **kw)

    def inflate_job(self, name: str, queue: int, stream: bytes, size: int, **kw) -> AmpJob:
        return AmpJob(name, op="decompress", queue=queue, src=stream, fmt="zlib",
                      dst_cap=size + 256, **kw)

    async def run_jobs(self, jobs):
        for job in jobs:
            await self.post([job])
            await self.env.wait_jobs([job], self.max_cycles)

    def model_compress(self, data: bytes, huff: str = "dynamic", level: str = "default"):
        desc = {"opcode": ampmodel.Opcode.COMPRESS, "format": Format.RAW,
                "level": {"fast": 0, "default": 1}[level],
                "huff": {"stored": 0, "fixed": 1, "dynamic": 2, "auto": 3}[huff],
                "lanes": 1, "prime_len": 0, "src_len": len(data),
                "dst_cap": len(data) + len(data) // 8 + 4096}
        return perf.compress_counts(desc, data, self.env.cfg)

    # Halt -----------------------------------------------------------------------------------
    async def halt_status(self) -> tuple:
        """(DBG_STATUS.HALTED, DBG_STATUS.WHERE, GLOBAL STATUS.HALTED)."""
        regs = self.env.regs
        status = await regs.read("DBG_STATUS")
        glob = await regs.read("STATUS")
        return (regs.map.field("DBG_STATUS", "HALTED", status),
                regs.map.field("DBG_STATUS", "WHERE", status),
                regs.map.field("STATUS", "HALTED", glob))

    async def wait_halted(self, where: str, what: str) -> bool:
        want = self.enum("amp_halt_where_e", where)
        for _ in range(HALT_POLLS):
            halted, at, glob = await self.halt_status()
            if halted and at == want:
                if not glob:
                    self.fail(f"{what}: DBG_STATUS halted at {where} but STATUS.HALTED is 0")
                return True
            await self.env.clocks.cycles(50)
        self.fail(f"{what}: not halted at {where} after {HALT_POLLS} polls "
                  f"(DBG_STATUS HALTED {halted} WHERE {at}) at cycle {AmpClocks.cycle()}")
        return False

    async def set_halt(self, mode: str):
        await self.env.regs.write("DBG_HALT", self.enum("amp_halt_mode_e", mode))

    async def step(self):
        await self.env.regs.write("DBG_STEP", self.env.regs.map.pack("DBG_STEP", STEP=1))
