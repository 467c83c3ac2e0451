"""Zstandard jobs with far read-backs that end (far read error, destination write error, or
at their end) while far reads are requested, each followed at once on the lanes by Deflate
and Zstandard jobs; every read of a job must lie inside that job's time on the bus."""

import json
import random
import zlib
from collections import defaultdict, deque
from pathlib import Path

import cocotb
import pyuvm
from cocotb.triggers import RisingEdge

import gen_cases
import gen_zstd_cases as zc
import gen_zstd_far as zf
from ampmodel import perf
from ampmodel.records import ErrCode
from ampmodel.zstd import zstd_decompress
from amp_base_test import AmpBaseTest
from amp_clocks import AmpClocks
from amp_dst_guard import AmpDstGuard
from amp_job import AmpJob
from amp_mem_alloc import AmpMemAlloc
from amp_mem_error import RESP_DECERR, RESP_SLVERR

# Frame of a far match with a short source: a raw block of HEAD random bytes, an RLE block of
# RLE_BYTES, a compressed block of one sequence (no literals, a MATCH-byte match reaching
# into the raw block, past the lane's 32 KiB of history), a raw block of TAIL bytes.
HEAD = 600
RLE_BYTES = 33000
RLE_BYTE = 0x5A
MATCH = 3000
MATCH_FROM = 100  # content offset of the match's first source byte
TAIL = 300
# A planted write error lies in one of WR_ERR_WORDS bus words from WR_ERR_BEFORE words before
# the far match's output (bytes whose write responses come back while the match's far reads
# are in flight); a planted far-read error on one of the first RD_ERR_BURSTS far bursts.
WR_ERR_BEFORE = 12
WR_ERR_WORDS = 16
RD_ERR_BURSTS = 8
# A planted write error in the bytes the far match reads, every WR_ERR_SRC_STEP bytes from its
# first source byte: the write responses of those bytes stop there, so the match's later
# pieces wait for them while its earlier ones are in flight, and the response ends the job.
WR_ERR_SRC_STEP = 128
# An abort of the far-match job's queue, ABORT_DELAY_MAX cycles at most after its first far AR.
ABORT_DELAY_MAX = 60
MODES = ("rd_slverr", "wr_slverr", "rd_decerr", "wr_slverr_src", "abort", "none")
# Memory timing profiles: read latency range, write latency range, paused share per channel.
PROFILES = {
    "fast": {"read": (2, 12), "write": (2, 30), "pause": {}},
    "stall": {"read": (5, 60), "write": (5, 60),
              "pause": {"ar": 0.3, "r": 0.3, "aw": 0.3, "w": 0.3, "b": 0.3}},
    "ar_stall": {"read": (10, 10), "write": (10, 40), "pause": {"ar": 0.6, "r": 0.2}},
}
RING_LOG2 = 7


def _high(signal) -> bool:
    value = signal.value
    return value.is_resolvable and bool(int(value))


def short_far_frame(seed: int) -> dict:
    """``frame``, ``content``, ``block_at`` (the compressed block's header) and ``far_at``
    (the content offset of the far match's first output byte) of the short-source frame; the
    zstandard package must decode it to ``content``."""
    rng = gen_cases._Xorshift(seed)
    head = rng.raw(HEAD)
    tail = rng.raw(TAIL)
    fb = zc.FrameBuilder(window_desc=zf.WINDOW_128K)
    fb.raw(head)
    fb.rle(RLE_BYTE, RLE_BYTES)
    so_far = bytes(fb.content)
    offset = len(so_far) - MATCH_FROM
    body = zf.sequence_body(b"", 0, MATCH, offset)
    block_at = len(fb.out)
    fb.compressed(body, so_far[MATCH_FROM:MATCH_FROM + MATCH])
    fb.raw(tail, last=True)
    case = {"frame": fb.end(), "content": bytes(fb.content), "block_at": block_at,
            "far_at": len(so_far), "far_from": MATCH_FROM}
    zf.check(case)
    return case


def long_far_frame(seed: int) -> dict:
    """The same keys for gen_zstd_far's "literals" frame (33,000 raw literals and a far match
    of 2,000 bytes in one compressed block, then 12,000 raw bytes): a source longer than a
    lane's reads in flight, so source beats are dropped in far mode and read again."""
    case = zf.far_frame("literals", seed=seed)
    zf.check(case)
    return dict(case, far_at=33000, far_from=0)


def deflate_job(name: str, queue: int, seed: int, size: int) -> AmpJob:
    rng = random.Random(seed)
    words = [b"drain ", b"far ", b"read ", b"lane ", b"job ", b"end "]
    data = b"".join(rng.choice(words) for _ in range(size // 5))[:size]
    fmt = ("zlib", "raw", "gzip")[seed % 3]
    wbits = {"zlib": 15, "raw": -15, "gzip": 31}[fmt]
    comp = zlib.compressobj(6, zlib.DEFLATED, wbits)
    stream = comp.compress(data) + comp.flush()
    return AmpJob(name, op="decompress", queue=queue, fmt=fmt, src=stream, dst_cap=size + 64)


@pyuvm.test()
class TcInfFarDrain(AmpBaseTest):
    """doc/units/zstd_decoder.rst (*History past 32 KiB*): a far match is read back from the
    job's destination; "a request it has taken goes to the read DMA only while the job runs
    ... and the next job's start clears it". doc/units/inflate_lane.rst (*Handshakes and
    hazards*, *Far reads*): "when the job ends before the last chunk's last beat arrived, the
    lane stops requesting, pulses abort and waits for idle before it reports"; "the read drain
    at a job's end is unchanged (a far read still in flight is cancelled by abort with the
    rest)". So every read of a job ends before its result, and no read of a job reaches the
    next job of its lane.

    Rounds of jobs posted together on two queues: per inflate lane one Zstandard job with a
    far match (the short-source frame, whose source is in flight whole before the match, or
    the long-source frame, whose source beats are dropped in far mode and read again), ended
    by one of MODES (``failing_job``): a far read answered SLVERR or DECERR at one of the first
    far bursts, a destination write answered SLVERR near the match's output or in the bytes
    the match reads, or nothing; behind them Deflate jobs (zlib, raw and gzip streams of
    Python's zlib) and a valid far-match job, so that each lane starts its next job as soon as
    the one before ends. Memory timing from ``profile`` (PROFILES: random read and write
    latencies, paused cycles per channel).

    Checks: every valid job's record and output against the model (the scoreboards); a
    failing job's code (RD_SLVERR / RD_DECERR at the compressed block's header offset,
    WR_SLVERR at offset 0), its produced bytes equal to the content's first bytes and no write
    past them (AmpDstGuard; after a write error, none outside its buffer); every read burst
    into a job's source or destination range, from its AR to its RLAST handshake (a monitor
    of the R channel in the test), ends before the AW of the job's completion record and
    before the cycle the queue manager took its completion (the ring record's end stamp); in
    the bring-up configuration (one inflate lane) also before the dispatch of every inflate
    job that the job trace ring shows dispatched after it. A stamp is taken as the latest
    testbench cycle it can name (the environment's stamp calibration, bounded by each
    record's AW against its end stamp and each doorbell's response against its start stamp).
    ``result_file`` (JSON) gets per far-match job of the rounds its far bursts, those of them
    in flight when the planted error was answered (or the abort's register write started),
    the cycles from that error to the record,
    and the smallest margins from its last RLAST to its record's AW, to its completion taken
    and to the next dispatch."""

    max_cycles = 3_000_000

    def setup_memory(self):
        prof = PROFILES[self.params.get("profile", "fast")]
        host = self.env.host
        host.set_read_latency(*prof["read"])
        host.set_write_latency(*prof["write"])
        for channel, share in prof["pause"].items():
            host.set_backpressure(share, seed=self.params.seed + len(channel),
                                  channels=(channel,))

    async def enable_ring(self):
        regs = self.env.regs
        size = perf.TRACE_RECORD_BYTES << RING_LOG2
        base = self.env.alloc.alloc("trace", size, align=64)
        await regs.write("TRACE_RING_BASE_LO", base & 0xFFFFFFC0)
        await regs.write("TRACE_RING_BASE_HI", base >> 32)
        await regs.write("TRACE_RING_SIZE", RING_LOG2)
        await regs.write("TRACE_CTRL", regs.map.pack("TRACE_CTRL", RING_EN=1))

    def on_write(self, txn):
        if txn.kind == "trace":
            rec = perf.unpack_trace_record(txn.data())
            self.ring[rec["job_id"]] = rec

    def on_read(self, burst):
        """Each read burst's AR sequence number (its place in ar_log) queued under its ID;
        the first far AR of a job whose queue is to be aborted starts the abort."""
        self.by_id[burst["id"]].append(len(self.env.host.ar_log))
        for abort in self.aborts:
            if abort["cycle"] is None and abort["lo"] <= burst["addr"] < abort["hi"]:
                abort["cycle"] = burst["cycle"]
                cocotb.start_soon(self.abort_after(abort))

    async def abort_after(self, abort):
        await self.env.clocks.cycles(abort["delay"])
        abort["job"].abort_start = AmpClocks.cycle()
        await self.abort_queue(abort["queue"])

    async def clear_aborts(self):
        """After a round: each aborted queue's QSTATUS.ABORTED awaited and cleared; an abort
        that never started (no far AR) fails."""
        regs = self.env.regs
        for abort in self.aborts:
            if abort["cycle"] is None:
                raise AssertionError(f"queue {abort['queue']}: the far-match job made no far "
                                     f"read, so its abort never started")
            await self.wait_qstatus(abort["queue"], "ABORTED", "the abort of a far-match job")
            await regs.write("QSTATUS", regs.map.pack("QSTATUS", ABORTED=1), abort["queue"])
        self.aborts = []

    async def watch_rlast(self):
        """The cycle of each read burst's RLAST handshake, by its AR sequence number (bursts
        of one ID end in AR order)."""
        dut = self.env.dut
        edge = RisingEdge(dut.clk_i)
        while True:
            await edge
            if not (_high(dut.m_axi_rvalid) and _high(dut.m_axi_rready)
                    and _high(dut.m_axi_rlast)):
                continue
            queue = self.by_id.get(int(dut.m_axi_rid.value))
            if queue:
                self.r_last[queue.popleft()] = AmpClocks.cycle()
            else:
                self.stray_rlast += 1

    def failing_job(self, name, queue, case, mode, k):
        """A far-match job that ``mode`` ends: "rd_slverr"/"rd_decerr" (the k-th far burst,
        from 0, answers the error), "wr_slverr" (the destination burst holding the bus word
        ``k - WR_ERR_BEFORE`` words from the one of the far match's first output byte),
        "wr_slverr_src" (the burst holding the byte ``k * WR_ERR_SRC_STEP`` past the far
        match's first source byte), "abort" (QCTRL.ABORT of its queue, which holds no other
        job, k cycles after its first far AR), "none" (valid)."""
        env = self.env
        cap = len(case["content"]) + 256
        dst = env.alloc.alloc("dst", cap, 64, 0)
        kw = dict(op="decompress", queue=queue, fmt="zstd", src=case["frame"], dst_addr=dst,
                  dst_cap=cap)
        if mode == "none":
            return AmpJob(name, **kw), None
        if mode == "abort":
            job = AmpJob(name, check="status", expect_err=ErrCode.ABORTED, **kw)
            self.aborts.append({"lo": dst, "hi": dst + cap, "queue": queue, "delay": k,
                                "cycle": None, "job": job})
            return job, None
        if mode in ("rd_slverr", "rd_decerr"):
            resp = RESP_SLVERR if mode == "rd_slverr" else RESP_DECERR
            err = env.host.add_error(dst, dst + cap, resp, "read", count=1, skip=k)
            code = ErrCode.RD_SLVERR if mode == "rd_slverr" else ErrCode.RD_DECERR
            job = AmpJob(name, check="status", expect_err=code,
                         expect_offset=8 * case["block_at"], **kw)
        else:
            beat = env.cfg.axi_data_w // 8
            if mode == "wr_slverr_src":
                at = dst + (case["far_from"] // beat) * beat + k * WR_ERR_SRC_STEP
            else:
                at = dst + (case["far_at"] // beat + k - WR_ERR_BEFORE) * beat
            err = env.host.add_error(at, at + beat, RESP_SLVERR, "write", count=1)
            job = AmpJob(name, check="status", expect_err=ErrCode.WR_SLVERR, **kw)
        return job, err

    def make_round(self, r, queues, rng, cases):
        lanes = self.env.cfg.num_inf_lanes
        head, errs = [], []
        for lane in range(lanes):
            mode = MODES[(r + lane) % len(MODES)]
            case = cases[(r + lane) % len(cases)]
            k = rng.randrange({"abort": ABORT_DELAY_MAX + 1, "rd_slverr": RD_ERR_BURSTS,
                               "rd_decerr": RD_ERR_BURSTS}.get(mode, WR_ERR_WORDS))
            queue = queues[2] if mode == "abort" else queues[lane % 2]
            job, err = self.failing_job(f"r{r}_far{lane}_{mode}_k{k}", queue, case, mode, k)
            head.append((job, err, mode, case))
        tail = []
        for i in range(2 * lanes + 1):
            q = queues[i % 2]
            tail.append(deflate_job(f"r{r}_deflate{i}", q, 1000 * r + i, 1500 + 700 * i))
        job, _ = self.failing_job(f"r{r}_far_after", queues[r % 2], cases[0], "none", 0)
        tail.insert(1, job)
        return head, tail

    async def body(self):
        env = self.env
        self.setup_memory()
        rng = random.Random(self.params.seed)
        queues = self.queues(3)
        await self.setup(queues, ring_log2=5)
        self.aborts = []
        self.ring = {}
        self.by_id = defaultdict(deque)
        self.r_last = {}
        self.stray_rlast = 0
        env.host.write_listeners.append(self.on_write)
        env.host.read_listeners.append(self.on_read)
        cocotb.start_soon(self.watch_rlast())
        await self.enable_ring()
        cases = [short_far_frame(11), long_far_frame(31)]
        for case in cases:
            model = zstd_decompress(case["frame"])
            if model["err_code"] or model["output"] != case["content"]:
                raise AssertionError("the model's content of a far frame is not the package's")
        self.guard = AmpDstGuard(env.host)
        rounds = int(self.params.get("rounds", len(MODES)))
        self.failing = []
        jobs = []
        for r in range(rounds):
            head, tail = self.make_round(r, queues, rng, cases)
            part = [h[0] for h in head] + tail
            self.guard.watch(part)
            await self.post(part, together=True)
            await env.wait_jobs(part, max_cycles=1_000_000)
            await self.clear_aborts()
            self.failing += head
            jobs += part
        await env.clocks.cycles(500)
        problems = []
        for job, err, mode, case in self.failing:
            problems += self.check_failed(job, err, mode, case)
        problems += self.check_reads(jobs)
        self.write_result(jobs)
        if problems:
            raise AssertionError(f"{len(problems)} problems, first: " + "; ".join(problems[:8]))

    def check_failed(self, job, err, mode, case):
        """A failing job's planted error taken once, its offset (the block header's for a far
        read's error, else 0) and produced bytes; a valid one's far reads."""
        name = job.get_name()
        rec = job.expect.observed
        out = []
        dst = job.final_desc["dst_addr"]
        far_reads = [a for a in self.env.host.ar_log if dst <= a[2] < dst + job.final_desc[
            "dst_cap"]]
        if mode == "none":
            if not far_reads:
                out.append(f"{name}: no read of its destination (no far read-back)")
            return out
        if err is not None and err.hits != 1:
            out.append(f"{name}: the planted {mode} was taken {err.hits} times, not once")
        want_off = 8 * case["block_at"] if mode.startswith("rd") else 0
        if rec["err_bit_offset"] != want_off:
            out.append(f"{name}: err_bit_offset {rec['err_bit_offset']}, want {want_off}")
        produced = rec["produced"]
        content = case["content"]
        if produced > len(content):
            out.append(f"{name}: produced {produced} past the content's {len(content)}")
        elif bytes(self.env.host.read(dst, produced)) != content[:produced]:
            out.append(f"{name}: its {produced} bytes produced differ from the content")
        return out + self.guard.check(job, produced)

    def job_ranges(self, job):
        desc = job.final_desc
        return [(desc["src_addr"], desc["src_addr"] + desc["src_len"]),
                (desc["dst_addr"], desc["dst_addr"] + desc["dst_cap"])]

    def check_reads(self, jobs):
        """Every read burst of a job's ranges, from its AR to its RLAST, before its record's
        AW and, with one inflate lane, before the dispatch of each job dispatched after it
        (its disp stamp as testbench cycles: the latest cycle the stamp can name)."""
        host = self.env.host
        lo_off, hi_off = self.env.stamp_offset
        # A record's end stamp names a cycle at or before its AW, and its start stamp one at
        # or before the response of its doorbell write (the scoreboard checks both): each
        # bounds the stamp offset from above.
        for job in jobs:
            exp = job.expect
            hi_off = min(hi_off, exp.record_txn.aw_cycle - exp.observed["end_stamp"])
            if exp.doorbell_done is not None:
                hi_off = min(hi_off, exp.doorbell_done - exp.observed["start_stamp"])
        self.offsets = (lo_off, hi_off)
        disp = {}
        taken = {}
        for job in jobs:
            rec = self.ring.get(job.final_desc["job_id"])
            if rec is not None and rec["disp"] != 0:
                disp[job.get_name()] = (rec["disp"] + lo_off, rec["disp"] + hi_off)
                taken[job.get_name()] = rec["end"] + hi_off
        out = []
        if len(disp) != len(jobs):
            out.append(f"ring records with a dispatch stamp for {len(disp)} of {len(jobs)} jobs")
        if self.stray_rlast:
            out.append(f"{self.stray_rlast} RLAST handshakes of no read burst")
        one_lane = self.env.cfg.num_inf_lanes == 1
        self.margins = {}
        for job in jobs:
            name = job.get_name()
            record_aw = job.expect.record_txn.aw_cycle
            later = [d for n, d in disp.items() if name in disp and d[0] > disp[name][1]]
            next_disp = min(later) if one_lane and later else None
            last = None
            for seq, (cycle, _, addr) in enumerate(host.ar_log, start=1):
                if not any(lo <= addr < hi for lo, hi in self.job_ranges(job)):
                    continue
                end = self.r_last.get(seq)
                if end is None:
                    out.append(f"{name}: read at 0x{addr:x} (AR cycle {cycle}) never ended")
                    continue
                last = max(last or 0, end)
                if end >= record_aw:
                    out.append(f"{name}: read at 0x{addr:x}, AR cycle {cycle}, RLAST {end}, "
                               f"not before its record's AW at {record_aw}")
                if name in taken and end >= taken[name]:
                    out.append(f"{name}: read at 0x{addr:x}, AR cycle {cycle}, RLAST {end}, "
                               f"not before the queue manager took its completion (ring "
                               f"end stamp, cycle {taken[name]} at the latest)")
                if next_disp is not None and end >= next_disp[1]:
                    out.append(f"{name}: read at 0x{addr:x}, AR cycle {cycle}, RLAST {end}, "
                               f"after the next job's dispatch at {next_disp[0]} .. "
                               f"{next_disp[1]}")
            if last is not None:
                self.margins[name] = {"to_record": record_aw - last,
                                      "to_taken": taken[name] - last if name in taken
                                      else None,
                                      "to_next_dispatch": None if next_disp is None
                                      else next_disp[1] - last}
        return out

    def write_result(self, jobs):
        """Per far-match job: its far bursts, those of them in flight when the planted error
        was answered, and the margins of ``check_reads``."""
        host = self.env.host
        rows = []
        for job, err, mode, _ in self.failing:
            dst = job.final_desc["dst_addr"]
            cap = job.final_desc["dst_cap"]
            far = [a for _, _, a in host.ar_log if dst <= a < dst + cap]
            pending = None
            at = err.cycles[0] if err is not None and err.cycles else None
            if err is not None and err.in_flight:
                pending = sum(1 for a in err.in_flight[0] if dst <= a < dst + cap)
            elif mode == "abort":
                at = job.abort_start
                pending = sum(1 for seq, (c, _, a) in enumerate(host.ar_log, start=1)
                              if dst <= a < dst + cap and c <= at < self.r_last.get(seq, 0))
            rows.append({"job": job.get_name(), "mode": mode, "far_bursts": len(far),
                         "far_in_flight_at_error": pending,
                         "error_to_record": None if at is None
                         else job.expect.record_txn.aw_cycle - at,
                         "err": job.expect.observed["err_code"],
                         **self.margins.get(job.get_name(), {})})
        self.logger.info("far jobs: " + json.dumps(rows))
        if self.params.get("result_file"):
            Path(self.params.get("result_file")).write_text(json.dumps(
                {"jobs": len(jobs), "far_jobs": rows,
                 "stamp_offset": list(self.offsets),
                 "regions": sorted({AmpMemAlloc.region_of(a) or "?" for _, _, a in
                                    host.ar_log})}))
