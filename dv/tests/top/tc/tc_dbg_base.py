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
# Events selected round robin over every counter while counters and trace are on
# (AmpDbgTest.trace_on).
EVENTS_ON = ("CYCLES", "CMP_BYTES_IN", "CMP_BYTES_OUT", "TOKENS_LIT", "TOKENS_MATCH",
             "MATCH_LEN_BIN", "HASH_BANK_DROP", "BLOCKS_DYNAMIC", "INF_BYTES_IN",
             "INF_BYTES_OUT", "STALL", "AXI_RD_BEATS", "AXI_WR_BEATS", "AXI_RD_LAT_BIN",
             "DOORBELLS", "JOBS_DONE")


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

    # Counters and trace together ------------------------------------------------------------
    async def trace_on(self, on: bool):
        """Counters and trace on or off. "On": every counter selected (EVENTS_ON over every
        lane and sub-select, round robin) and enabled, the on-chip trace enabled with
        TRIG_NONE, and the job trace ring written (16 entries)."""
        regs = self.env.regs
        n = self.env.cfg.num_perf_counters
        if on:
            lanes = max(self.env.cfg.num_cmp_lanes, 1)
            for i in range(n):
                event = EVENTS_ON[i % len(EVENTS_ON)]
                await self.select(i, event, lane=(i // len(EVENTS_ON)) % lanes, sub=i % 8)
            base = self.env.alloc.alloc("trace", 32 * 16, align=64)
            await regs.write("TRACE_RING_BASE_LO", base & 0xFFFFFFC0)
            await regs.write("TRACE_RING_BASE_HI", base >> 32)
            await regs.write("TRACE_RING_SIZE", 4)
            await regs.write("TRACE_TRIG", 0)
        await self.perf_ctrl(enable=int(on))
        await regs.write("TRACE_CTRL", regs.map.pack("TRACE_CTRL", ENABLE=int(on),
                                                     RING_EN=int(on)))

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

    # Debug window ---------------------------------------------------------------------------
    async def win_read(self, target: str, lane: int, addr: int, select: bool = True):
        """(DBG_WIN_DATA, response) of word ``addr`` of ``target`` of ``lane``; with
        ``select`` False DBG_WIN_SEL is not written (it already names that target and lane)."""
        regs = self.env.regs
        if select:
            await regs.write("DBG_WIN_SEL", regs.map.pack(
                "DBG_WIN_SEL", TARGET=self.enum("amp_win_target_e", target), LANE=lane))
        await regs.write("DBG_WIN_ADDR", addr)
        return await regs.read_addr(regs.map.addr("DBG_WIN_DATA"))

    # On-chip trace ------------------------------------------------------------------------
    async def trace_status(self) -> dict:
        regs = self.env.regs
        value = await regs.read("TRACE_STATUS")
        return {f: regs.map.field("TRACE_STATUS", f, value)
                for f in ("WR_IDX", "WRAPPED", "TRIGGERED", "STOPPED", "DROPS")}

    async def trace_start(self, kind: str, value: int, post_depth: int):
        """Restart the on-chip trace with trigger ``kind`` (an amp_trig_kind_e name) on
        ``value`` and POST_DEPTH ``post_depth``."""
        regs = self.env.regs
        await regs.write("TRACE_TRIG", regs.map.pack(
            "TRACE_TRIG", KIND=self.enum("amp_trig_kind_e", kind), VALUE=value))
        await regs.write("TRACE_CTRL", 0)
        await regs.write("TRACE_CTRL", regs.map.pack("TRACE_CTRL", ENABLE=1,
                                                     POST_DEPTH=post_depth))

    async def trace_words(self, st: dict) -> list:
        """Every recorded entry, oldest first: (RAM index, 64-bit word)."""
        total = self.env.cfg.trace_entries
        if st["WRAPPED"]:
            order = [(st["WR_IDX"] + i) % total for i in range(total)]
        else:
            order = list(range(st["WR_IDX"]))
        regs = self.env.regs
        out = []
        for idx in order:
            await regs.write("TRACE_RD_IDX", idx)
            lo = await regs.read("TRACE_RD_DATA_LO")
            hi = await regs.read("TRACE_RD_DATA_HI")
            out.append((idx, hi << 32 | lo))
        return out

    async def trace_read(self, st: dict) -> list:
        """Every recorded entry, oldest first, unpacked by the model (perf.unpack_trace_entry)
        with its RAM index under "index"."""
        return [dict(perf.unpack_trace_entry(word), index=idx)
                for idx, word in await self.trace_words(st)]
