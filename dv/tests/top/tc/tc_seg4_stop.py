"""A queue abort, or a read error, while every lane of a four-lane compress job holds encoded
bytes, with the job's reads still returning: the record, the partial output and the queue
going on."""

import random
import zlib

import pyuvm

import cmp_inputs
from ampmodel import deflate_enc
from ampmodel.records import ErrCode
from ampmodel.segment import split_segments
from ampmodel.tokenizer import tokenize_segment
from amp_base_test import AmpBaseTest
from amp_job import AmpJob
from seg4_dst_writes import Seg4DstWrites
from amp_mem_error import RESP_SLVERR

# Source bytes a lane reads past its first block's last token before the stop: the block's
# table build and encoding take about 2,000 cycles at the benchmark's memory, in which the
# lane reads on at up to 8 B a cycle.
PAST_FIRST_BLOCK = 16384
# Cycles within which a lane's reads stop once it sees its abort mark or its own error beat:
# the read DMA's lead over the lane is at most its reads in flight (64 of 256 B in the server
# configuration, about 2,000 cycles of one lane's input at 8 B a cycle when one lane has them
# all), so this bound is generous for any requester's share.
STOP_CYCLES = 2000


@pyuvm.test()
class TcSeg4Stop(AmpBaseTest):
    """Parameter ``case``: "abort" or "read_err". The victim is a compress job of ``input``
    (default 256 KiB of random bytes: about one token a byte, so blocks close often) with
    ``lanes`` (4), ``prime`` (8K), ``huff`` (dynamic) and ``fmt`` (gzip), under 200-cycle reads
    returned out of order. From the model's tokens, each segment's first token block ends
    at a known source byte; the stop comes once every segment has read PAST_FIRST_BLOCK bytes
    past it, so every lane has encoded bytes (held on chip or staged, as the placement
    scheme has it) and reads in flight:

    * "abort": QCTRL.ABORT of the victim's queue at that moment; expected ABORTED and
      QSTATUS.ABORTED, which is then cleared, and no read of the job later than STOP_CYCLES
      after the abort;
    * "read_err": SLVERR on one beat of segment ``err_seg`` (2) at that offset of its own
      bytes; expected RD_SLVERR, taken once, with other reads in flight; the segment asks for
      none of its own bytes later than STOP_CYCLES after the error beat (the other segments
      stop when the erroring segment ends, doc/units/segment_scheduler.rst, "Job layer":
      their reads after the error are logged, not bounded).

    Checked besides the status fields (completion scoreboard): ``consumed`` is the model's
    value for a stopped job, 0 (doc/units/segment_scheduler.rst, "Result"); ``produced`` is
    at most dst_cap, and the produced bytes, after the format's header, inflate with Python's
    zlib without a data error to a prefix of the source (the final segments of a stopped job
    are whole Deflate blocks of segment 0's start); nothing is written into the victim's
    buffer, nor read from its source, after its record; other reads were in flight at the
    stop and an ID the victim held is issued again after it. Jobs on a second queue run beside
    the victim and a four-lane job on the victim's queue follows it; all of them are checked
    in full."""

    max_cycles = 4_000_000

    def stop_offsets(self, data, segs):
        """Per segment, the offset into its own bytes at which the stop may come."""
        cfg = self.env.cfg
        level = 1 if self.params.get("level", "fast") == "default" else 0
        offsets = []
        for seg in segs:
            buf = data[seg.start - seg.prime:seg.start + seg.size]
            tok_len = tokenize_segment(buf, seg.prime, level, cfg)[0]
            end = sum(n or 1 for n in tok_len[:cfg.TB])
            at = end + PAST_FIRST_BLOCK
            if at > seg.size - PAST_FIRST_BLOCK:
                raise AssertionError(f"segment {seg.index} ({seg.size} B): its first block "
                                     f"ends at byte {end}, too late for the case")
            offsets.append(at)
        return offsets

    def listen(self, src, size, segs):
        """Each read burst of the job's source ranges as (AR cycle, offset, bytes), and the
        highest source offset asked for within each segment's own bytes (priming reads of
        segment i + 1 lie in the last bytes of segment i)."""
        lanes = self.env.host.read_if.byte_lanes
        self.progress = [0] * len(segs)
        self.reads = []

        def on_read(burst):
            off = burst["addr"] - src
            if not -lanes < off < size:
                return
            self.reads.append((burst["cycle"], off, burst["len"] * lanes))
            for seg in segs:
                if seg.start <= off < seg.start + seg.size:
                    end = off + burst["len"] * lanes - seg.start
                    self.progress[seg.index] = max(self.progress[seg.index], end)
        self.env.host.read_listeners.append(on_read)

    def reads_after(self, cycle: int, lo: int = None, hi: int = None) -> list:
        """The job's read bursts with an AR after ``cycle`` (within offsets lo .. hi)."""
        return [(c, off, n) for c, off, n in self.reads if c > cycle
                and (lo is None or lo <= off < hi)]

    def job(self, name, data, queue, **kw):
        spec = {"fmt": self.params.get("fmt", "gzip"), "huff": self.params.get("huff",
                                                                               "dynamic"),
                "level": self.params.get("level", "fast"),
                "lanes": int(self.params.get("lanes", 4)),
                "prime": int(self.params.get("prime", 8192)), "irq": False}
        spec.update(kw)
        return AmpJob(name, op="compress", queue=queue, src=data, **spec)

    async def body(self):
        self.rng = random.Random(self.params.seed)
        env = self.env
        host = env.host
        cfg = env.cfg
        host.set_read_latency(200)
        host.set_write_latency(200)
        host.set_read_reorder(True)
        host.set_max_reads(cfg.max_rd_outstanding)
        case = self.params.get("case")
        qa, qb = self.queues(2)
        await self.setup([qa, qb], msi=False)
        self.dst_writes = Seg4DstWrites(host)
        data = cmp_inputs.make_input(self.params.get("input", "random:256K"), cfg)
        src = env.alloc.alloc("src", len(data), 64, self.rng.randrange(0, 64, 4))
        host.write(src, data)
        victim = self.job("victim", data, qa, src_addr=src, check="status")
        segs = split_segments(len(data), victim.desc["lanes"], victim.desc["prime_len"], cfg)
        if len(segs) < 2:
            raise AssertionError(f"the victim has {len(segs)} segment: not a multi-segment job")
        offsets = self.stop_offsets(data, segs)
        self.listen(src, len(data), segs)
        side = [self.job(f"side{i}", cmp_inputs.make_input(f"text:{6 + 2 * i}K", cfg), qb,
                         lanes=1, prime=0, fmt="zlib") for i in range(2)]
        if case == "read_err":
            stop_cycle, held_ids = await self.read_error(victim, side, segs, offsets, src)
        elif case == "abort":
            stop_cycle, held_ids = await self.abort(victim, side, qa, offsets, src, len(data))
        else:
            raise AssertionError(f"case {case!r}")
        self.check_stopped(victim, data)
        after = self.job("after", cmp_inputs.make_input("mix:262144", cfg), qa)
        await self.post([after])
        await env.wait_jobs([after] + side, max_cycles=2_000_000)
        self.check_no_late_writes(victim)
        late = self.reads_after(victim.expect.record_txn.aw_cycle)
        if late:
            self.env.data_sb.error(f"{victim.get_name()}: {len(late)} source reads after its "
                                   f"record, the first {late[0]}")
        later = {i for c, i, _ in host.ar_log if c > stop_cycle}
        if not held_ids & later:
            raise AssertionError(f"none of the IDs {sorted(held_ids)} that the job's reads "
                                 f"held at the stop was issued again after it")

    async def read_error(self, victim, side, segs, offsets, src):
        """Posts the victim with SLVERR on one beat inside segment ``err_seg``; returns the
        error burst's AR cycle and its ID."""
        env = self.env
        host = env.host
        err_seg = int(self.params.get("err_seg", 2))
        seg = segs[err_seg]
        block = host.read_if.byte_lanes * env.cfg.axi_max_burst_beats
        lo = (src + seg.start + offsets[err_seg]) // block * block
        err = host.add_error(lo, lo + block, RESP_SLVERR, "read", beats={1}, count=1)
        victim.expect_err = ErrCode.RD_SLVERR
        await self.post([victim] + side, together=True)
        await env.wait_jobs([victim], max_cycles=2_000_000)
        if err.hits != 1:
            raise AssertionError(f"the read error was taken {err.hits} times, not once")
        if not err.in_flight[0]:
            raise AssertionError("no other read burst was in flight when the error was "
                                 "answered")
        ar_cycle = err.cycles[0]
        r_cycle = min(c for c, i, _ in host.r_log if i == err.ids[0] and c >= ar_cycle)
        # The feeder of the segment ends its range at the error beat and cancels the rest
        # (doc/units/segment_scheduler.rst, "Feeder function", Errors): none of the segment's
        # own bytes is asked for once the beat has had time to reach it.
        late = self.reads_after(r_cycle + STOP_CYCLES, seg.start, seg.start + seg.size)
        others = self.reads_after(r_cycle)
        self.logger.info(f"read error at source byte {lo - src} (segment {err_seg}), AR cycle "
                         f"{ar_cycle}, R cycle {r_cycle}, {len(err.in_flight[0])} other reads "
                         f"in flight; after it the job asked for {sum(n for *_, n in others)} "
                         f"more source bytes (the other segments stop at the erroring "
                         f"segment's end); progress {self.progress}")
        if late:
            raise AssertionError(f"segment {err_seg} read on after its error: {len(late)} "
                                 f"bursts of its bytes later than {STOP_CYCLES} cycles after "
                                 f"the error beat, the first {late[0]}")
        return ar_cycle, {err.ids[0]}

    async def abort(self, victim, side, queue, offsets, src, size):
        """Posts the victim and aborts its queue once every segment has read past its stop
        offset; returns the abort's cycle and the IDs the job's reads held then."""
        env = self.env
        host = env.host
        regs = env.regs
        victim.expect_err = ErrCode.ABORTED
        await self.post([victim] + side, together=True)
        await env.wait_for(lambda: all(p >= at for p, at in zip(self.progress, offsets)),
                           f"every segment read past byte {offsets} of its own", 400000)
        in_flight = [b for b in host.reads_in_flight.values()
                     if src - 64 < b["addr"] < src + size]
        stop_cycle = env.clocks.cycle()
        if len(in_flight) < 2:
            raise AssertionError(f"{len(in_flight)} of the job's reads in flight at the "
                                 f"abort: the case needs several")
        qctrl = await regs.read("QCTRL", queue)
        await regs.write("QCTRL", qctrl | regs.map.pack("QCTRL", ABORT=1), queue)
        written = env.clocks.cycle()
        await env.wait_jobs([victim], max_cycles=2_000_000)
        # ABORTED is set once the queue has no fetch, slot or completion write left
        # (doc/units/queue_manager.rst), after the record's write response.
        for _ in range(200):
            status = await regs.read("QSTATUS", queue)
            if regs.map.field("QSTATUS", "ABORTED", status):
                break
            await env.clocks.cycles(50)
        else:
            raise AssertionError(f"QSTATUS {status:#x}: ABORTED not set after the abort")
        await regs.write("QSTATUS", regs.map.pack("QSTATUS", ABORTED=1), queue)
        # Every lane of the job cancels its reads at the abort mark (doc/units/
        # segment_scheduler.rst, "Errors and abort").
        late = self.reads_after(written + STOP_CYCLES)
        self.logger.info(f"abort at cycle {stop_cycle} (register write done at {written}): "
                         f"progress {self.progress}, {len(in_flight)} of the job's reads in "
                         f"flight, {len(self.reads_after(written))} read bursts after it")
        if late:
            raise AssertionError(f"{len(late)} source reads of the job later than "
                                 f"{STOP_CYCLES} cycles after the abort, the first {late[0]}")
        return stop_cycle, {b["id"] for b in in_flight}

    def check_stopped(self, victim, data):
        rec = victim.expect.observed
        model = victim.expect.record
        desc = victim.final_desc
        fmt = self.params.get("fmt", "gzip")
        problems = []
        if rec["consumed"] != model["consumed"]:
            problems.append(f"consumed {rec['consumed']}, model {model['consumed']} (a "
                            f"stopped job consumes nothing)")
        if rec["produced"] > desc["dst_cap"]:
            problems.append(f"produced {rec['produced']} above dst_cap {desc['dst_cap']}")
        got = bytes(self.env.host.read(desc["dst_addr"], min(rec["produced"],
                                                              desc["dst_cap"])))
        header = self.header_of(fmt, victim.desc["level"])
        if got[:len(header)] != header[:len(got)]:
            problems.append(f"the produced bytes do not start with the model's {fmt} header")
        back = b""
        if len(got) > len(header):
            inflater = zlib.decompressobj(-15)
            try:
                back = inflater.decompress(got[len(header):])
            except zlib.error as err:
                problems.append(f"the {len(got)} produced bytes do not inflate: {err}")
            if back != data[:len(back)]:
                problems.append(f"the produced bytes inflate to {len(back)} bytes that are not "
                                f"a prefix of the source")
        lo = desc["dst_addr"]
        spans = sorted((a - lo, b - lo) for _, a, b in self.dst_writes.writes
                       if lo <= a < lo + desc["dst_cap"])
        front = 0
        for a, b in spans:
            if a > front:
                break
            front = max(front, b)
        self.logger.info(f"stopped job: err 0x{rec['err_code']:02x}, consumed "
                         f"{rec['consumed']}, produced {rec['produced']}, inflating to "
                         f"{len(back)} source bytes; it wrote {len(spans)} runs into its "
                         f"buffer, contiguous from dst to byte {front} "
                         f"({self.describe_front(lo, front, header, data)}), the highest at "
                         f"{max((b for _, b in spans), default=0)}")
        for text in problems:
            self.env.data_sb.error(f"{victim.get_name()}: {text}")

    def describe_front(self, dst: int, front: int, header: bytes, data: bytes) -> str:
        """What the ``front`` bytes written contiguously from ``dst`` are, for the log (the
        shortened stream of segment 0 inflates to a prefix of the source)."""
        got = bytes(self.env.host.read(dst, front))
        if front <= len(header):
            return "no Deflate bytes"
        inflater = zlib.decompressobj(-15)
        try:
            back = inflater.decompress(got[len(header):])
        except zlib.error as err:
            return f"not a valid Deflate stream: {err}"
        prefix = back == data[:len(back)]
        return (f"inflating to {len(back)} bytes, {'a' if prefix else 'not a'} prefix of the "
                f"source{', to its end' if inflater.eof else ''}")

    def header_of(self, fmt: str, level: int) -> bytes:
        """The model's zlib or gzip header (none for raw)."""
        if fmt == "zlib":
            return deflate_enc.zlib_header(level, self.env.cfg)
        if fmt == "gzip":
            return deflate_enc.gzip_header(level)
        return b""

    def check_no_late_writes(self, victim):
        for text in self.dst_writes.after_record(victim):
            self.env.data_sb.error(text)
