"""One file through amp_cde_top as one job, or as stateful decompress jobs, for dv/run_job.py
(make run)."""

import json
import zlib
from pathlib import Path

import pyuvm
import lz4.block
import zstandard

import gen_zstd_cases
from amp_base_test import AmpBaseTest
from amp_dst_guard import AmpDstGuard
from amp_job import FORMATS, AmpJob
from ampmodel.context import CTX_BYTES, StreamState
from ampmodel.records import stateful_flags

ZLIB_WBITS = {"raw": -15, "zlib": 15, "gzip": 31}


def reference_output(fmt: str, data: bytes, cap: int = 0):
    """The content of a decompress input by an independent implementation (Python's zlib, the
    zstandard package for Zstandard frames, or the lz4 package for an LZ4 block, which needs
    the job's ``dst_cap`` as its bound): ``(content, None)``, or ``(None, reason)`` when it
    rejects the input."""
    names = {"zstd": "the zstandard package", "lz4": "the lz4 package"}
    name = names.get(fmt, "Python's zlib")
    try:
        if fmt == "zstd":
            content, complete = gen_zstd_cases.package_content(data)
            if not complete:
                return None, "the zstandard package finds the source's last frame incomplete"
            return content, None
        if fmt == "lz4":
            return lz4.block.decompress(data, uncompressed_size=cap), None
        return zlib.decompress(data, ZLIB_WBITS[fmt]), None
    except (zlib.error, zstandard.ZstdError, lz4.block.LZ4BlockError) as err:
        return None, f"{name} cannot decompress the input: {err}"


# Counters make run selects (PERF_SEL: event, lane), as many as the configuration has: the
# block-wide ones, then each lane's of the job's kind, lane 0 first.
RUN_EVENTS_COMMON = (("CYCLES", 0), ("JOBS_DONE", 0), ("AXI_RD_BEATS", 0), ("AXI_WR_BEATS", 0))
RUN_EVENTS_LANE = {
    "compress": ("CMP_BYTES_IN", "CMP_BYTES_OUT", "TOKENS_LIT", "TOKENS_MATCH",
                 "HASH_BANK_DROP", "BLOCKS_STORED", "BLOCKS_FIXED", "BLOCKS_DYNAMIC"),
    "decompress": ("INF_BYTES_IN", "INF_BYTES_OUT", "INF_SYMBOLS", "INF_BLOCKS"),
}


@pyuvm.test()
class TcCmpRun(AmpBaseTest):
    """Posts one compress or decompress job on the bytes of parameter ``in`` with the
    descriptor fields of the parameters (``op``, ``fmt``, ``level``, ``huff``, ``lanes``,
    ``prime``, ``dst_cap``), with ``latency``-cycle memory. With ``chunk`` (decompress only)
    the source goes as stateful jobs of ``chunk`` bytes (first, middle, last) on one context
    record, each posted after the record of the one before; their outputs, concatenated, are
    checked against Python's zlib. A Zstandard job (``fmt`` zstd) or LZ4 job (``fmt`` lz4) that
    completes is checked against the zstandard or lz4 package as well.

    The scoreboards check every job against the reference model as in every test. Whatever
    the outcome (a job that fails, answers UNSUPPORTED, differs from the model or never
    completes), ``summary`` (JSON) receives each job's record as the block wrote it (or None),
    its cycles, the bytes it wrote, and the problems found; the destination bytes go to
    ``out``. The job's counters (RUN_EVENTS_*), selected and enabled before the first job
    and read through the register port after the last, go to ``summary`` too.

    The test itself fails on any problem, as every test does."""

    max_cycles = 20_000_000

    async def body(self):
        p = self.params.values
        self.env.watchdog.max_cycles = self.max_cycles
        await self.setup([0], msi=False)
        data = Path(p["in"]).read_bytes()
        self.guard = AmpDstGuard(self.env.host)
        self.jobs = []
        self.extra = []
        self.counters = {}
        await self.start_counters(p["op"])
        try:
            if p["op"] == "compress":
                await self.run_one(self.compress_job(p, data))
            elif p.get("chunk"):
                await self.run_chunks(p, data, int(p["chunk"]))
            else:
                await self.run_one(AmpJob("run", op="decompress", src=data, fmt=p["fmt"],
                                          irq=False, **self.cap_kwargs(p)))
                if p["fmt"] in ("zstd", "lz4"):
                    self.check_package(p["fmt"], data)
            await self.read_counters()
        except Exception as exc:  # reported in the summary, then by the base test
            self.extra.append(f"{type(exc).__name__}: {exc}")
            raise
        finally:
            self.write_summary(p, data)

    async def start_counters(self, op: str):
        """Selects the run's counters (which clears them) and enables them."""
        cfg = self.env.cfg
        lanes = cfg.num_cmp_lanes if op == "compress" else cfg.num_inf_lanes
        events = list(RUN_EVENTS_COMMON)
        events += [(e, lane) for lane in range(lanes) for e in RUN_EVENTS_LANE[op]]
        self.selected = events[:cfg.num_perf_counters]
        regs = self.env.regs
        for n, (event, lane) in enumerate(self.selected):
            value = regs.map.pack("PERF_SEL[n]", EVENT=regs.map.enums["amp_perf_event_e"][event],
                                  LANE=lane, SUB=0)
            await regs.write("PERF_SEL[n]", value, n)
        await regs.write("PERF_CTRL", regs.map.pack("PERF_CTRL", ENABLE=1, FREEZE=0, SNAPSHOT=0,
                                                    CLEAR=0))

    async def read_counters(self):
        """Stops the counters, takes a snapshot and reads it (PERF_CNT, low half first)."""
        regs = self.env.regs
        await regs.write("PERF_CTRL", regs.map.pack("PERF_CTRL", ENABLE=0, FREEZE=0, SNAPSHOT=1,
                                                    CLEAR=0))
        for n, (event, lane) in enumerate(self.selected):
            lo = await regs.read("PERF.PERF_CNT[n].LO", n)
            hi = await regs.read("PERF.PERF_CNT[n].HI", n)
            common = (event, lane) in RUN_EVENTS_COMMON
            self.counters[event if common else f"{event}.lane{lane}"] = hi << 32 | lo

    @staticmethod
    def cap_kwargs(p):
        return {"dst_cap": int(p["dst_cap"])} if p.get("dst_cap") is not None else {}

    def compress_job(self, p, data):
        return AmpJob("run", op="compress", src=data, fmt=p["fmt"], level=p["level"],
                      huff=p["huff"], lanes=int(p["lanes"]), prime=int(p["prime"]), irq=False,
                      **self.cap_kwargs(p))

    async def run_one(self, job):
        self.jobs.append(job)
        self.guard.watch([job])
        await self.post([job])
        await self.env.wait_jobs([job], self.max_cycles)

    async def run_chunks(self, p, data, chunk):
        """The stateful jobs of one stream: one context record, each job after the last."""
        if chunk <= 0:
            raise AssertionError(f"chunk {chunk}: a stateful job takes at least one byte")
        parts = [data[i:i + chunk] for i in range(0, len(data), chunk)] or [b""]
        ctx = self.env.alloc.alloc("ctx", CTX_BYTES, 64)
        state = StreamState(FORMATS[p["fmt"]])
        want, reason = reference_output(p["fmt"], data)
        if reason:
            self.extra.append(reason)
        # Each job's capacity: the whole stream's output (any job's output is part of it).
        cap = int(p["dst_cap"]) if p.get("dst_cap") is not None else (
            len(want) + 64 if want is not None else 8 * chunk + 4096)
        for i, part in enumerate(parts):
            position = "whole" if len(parts) == 1 else (
                "first" if i == 0 else "last" if i == len(parts) - 1 else "middle")
            job = AmpJob(f"run{i}", op="decompress", src=part, fmt=p["fmt"], irq=False,
                         flags=stateful_flags(position), ctx_addr=ctx, dst_cap=cap)
            job.stream = state
            await self.run_one(job)
            if job.expect.observed is None or job.expect.observed["status"]:
                break
        got = b"".join(self.output_of(j) for j in self.jobs)
        if want is not None and got != want:
            first = next((i for i, (a, b) in enumerate(zip(got, want)) if a != b),
                         min(len(got), len(want)))
            self.extra.append(f"the jobs' outputs, {len(got)} bytes, differ from Python's zlib's"
                              f" {len(want)} at byte {first}")
            self.env.data_sb.error(self.extra[-1])

    def check_package(self, fmt: str, data: bytes):
        """A Zstandard or LZ4 job's output against the zstandard or lz4 package: equal when
        the block completed it; a job that the block completes and the package rejects is a
        problem."""
        job = self.jobs[-1]
        rec = job.expect.observed
        want, reason = reference_output(fmt, data, job.expect.dst_cap)
        name = "zstandard" if fmt == "zstd" else "lz4"
        if rec is None or rec["status"]:
            if reason:
                self.logger.info(f"{reason} (the block reported an error too)")
            return
        got = self.output_of(job)
        if want is None:
            self.extra.append(f"the block completed the job, but {reason}")
            self.env.data_sb.error(self.extra[-1])
        elif got != want:
            first = next((i for i, (a, b) in enumerate(zip(got, want)) if a != b),
                         min(len(got), len(want)))
            self.extra.append(f"the output, {len(got)} bytes, differs from the {name} "
                              f"package's {len(want)} at byte {first}")
            self.env.data_sb.error(self.extra[-1])
        else:
            self.logger.info(f"the output equals the {name} package's ({len(want)} bytes)")

    def output_of(self, job) -> bytes:
        """The bytes a job wrote: its record's produced bytes, or, without a record, up to the
        highest byte it wrote."""
        exp = job.expect
        if exp is None:
            return b""
        rec = exp.observed
        if rec is not None:
            size = min(rec["produced"], exp.dst_cap)
        else:
            high = self.guard.high.get(id(job))
            size = 0 if high is None else high - exp.dst_addr
        return bytes(self.env.host.read(exp.dst_addr, size))

    def write_summary(self, p, data):
        jobs = []
        outputs = []
        for job in self.jobs:
            exp = job.expect
            out = self.output_of(job)
            outputs.append(out)
            jobs.append({"name": job.get_name(), "record": exp.observed if exp else None,
                         "model": exp.record if exp else None, "cycles": exp.latency
                         if exp else None, "src_bytes": len(job.src), "written": len(out)})
        Path(p["out"]).write_bytes(b"".join(outputs))
        problems = list(self.env.cmpl_sb.errors) + list(self.env.data_sb.errors)
        if self.env.watchdog.fired.is_set():
            problems.append(self.env.watchdog.reason)
        problems += [t for t in self.extra if t not in problems]
        summary = {"jobs": jobs, "in_bytes": len(data), "out_bytes": sum(map(len, outputs)),
                   "counters": self.counters, "problems": problems}
        Path(p["summary"]).write_text(json.dumps(summary, indent=1))
