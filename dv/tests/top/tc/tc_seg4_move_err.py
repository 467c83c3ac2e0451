"""A four-lane compress job whose segments 1 to 3 are staged and moved, the second or third
move's write burst answered SLVERR or DECERR: the record against the "First error" rule, the
bytes before the failed burst against the model's stream, and a four-lane job after it on the
same queue."""

import json
import random
from pathlib import Path

import pyuvm

from ampmodel.segment import staging_overflow
from amp_base_test import AmpBaseTest
from amp_job import AmpJob
from amp_mem_error import RESP_OKAY
from seg_wr_plan import SegWrPlan
from tc_seg4_jobs import job_input
from tc_seg_wr_err import RESPS, WR_CODE

LANES = 4
CAP_MARGIN = 8192  # dst_cap: room for every segment's staging slot, plus this


@pyuvm.test()
class TcSeg4MoveErr(AmpBaseTest):
    """One compress job on queue 0 (``input``, a job_input spec of tc_seg4_jobs; ``fmt``,
    ``huff``; level fast, lanes = 4, prime 0) of four side-by-side segments, the destination
    ``dst_off`` bytes past a 4 KiB boundary, reads and write responses after ``latency``
    cycles. ``dst_cap`` is the model's stream, or more where a segment's staging slot
    ``[B_i, B_i+1)`` (about ``cap * len_i / N``) needs it to hold the segment's output, plus
    8 KiB. The segments are sized so that each of segments 1 to 3 passes its lane's 128 KiB
    output hold before the segments ahead of it are final (doc/units/segment_scheduler.rst,
    "Output placement" and "Output hold"): each is staged at ``B_i`` and moved to ``F_i``, in
    segment order (moves 1, 2, 3). The model (SegWrPlan) gives the stream, ``F_i`` and
    ``B_i``.

    Move ``move`` (2 or 3) takes the error: once its first read of the staging slot ``[B_k,
    B_k+1)`` is seen (segment ``k`` and every one before it have ended, so nothing else writes
    below ``B_k`` but the moves), the ``burst``-th write burst (1 = the first) whose first bus
    word lies in ``[F_k, B_k)`` is answered ``resp``; every other burst, those of the earlier
    moves included, OKAY. ``dst_off`` must keep ``dst + F_k`` out of the first word of an
    8-beat block unless it is word-aligned (else the earlier move's last burst would start in
    the same word). The failed burst's first byte ``X`` follows from the write DMA's burst rule
    (doc/units/write_dma.rst: a burst closes at the last beat of an 8-beat aligned block):
    ``F_k`` for the first burst, ``(burst - 1)`` blocks past the first block boundary above
    ``dst + F_k`` for a later one.

    Premises, from the bursts the memory took: segments 1 to ``k`` staged (writes into their
    staging slots before their move's first read); each earlier move wrote its bytes
    ``[F_j, F_j+1)`` with OKAY responses; move ``k``'s first burst starts at ``F_k``; the
    error taken once, by its ``burst``-th burst, which starts at ``X``. Expected
    (SegWrPlan.record_problems; doc/descriptors.rst, "First error" and the completion record;
    doc/units/segment_scheduler.rst, "Result": ``F_k`` plus the bytes of the move's earlier
    bursts): status 1, WR_SLVERR or WR_DECERR at bit offset 0, ``produced`` = ``X``,
    ``consumed`` = src_len, destination bytes ``[0, X)`` the model's stream, the source's
    checksum. A four-lane gzip job (``follow``, dynamic, prime 4 KiB) on the same queue
    follows and must complete with the model's record and output (the completion and data
    scoreboards). A wrong checksum alone goes to ``result_file`` (JSON, key "checksum") for
    the pytest side, with what the run saw (key "notes": each segment's staged bursts and
    move reads, the failed burst's cycle, the bursts of a later move already in the mover,
    the last data write and the record); every other problem fails here."""

    max_cycles = 3_000_000

    async def body(self):
        params = self.params
        self.move = int(params.get("move", 2))
        self.nth = int(params.get("burst", 1))
        self.resp = resp = RESPS[params.get("resp", "SLVERR")]
        fmt, huff = params.get("fmt", "zlib"), params.get("huff", "dynamic")
        self.rng = random.Random(params.seed)
        env, queue = self.env, 0
        host, cfg = env.host, env.cfg
        await self.setup([queue], ring_log2=4)
        data = job_input(params.get("input"), cfg)
        self.plan = plan = SegWrPlan(cfg, data, fmt, huff, "fast", LANES, 0)
        self.set_cap(plan)
        self.word = word = host.read_if.byte_lanes
        block = word * cfg.axi_max_burst_beats
        self.dst = dst = env.alloc.alloc("dst", plan.cap, 4096, int(params.get("dst_off")))
        want_x = self.failed_burst_start(block)
        src = env.alloc.alloc("src", len(data), 64, self.rng.randrange(64))
        host.write(src, data)
        victim = AmpJob("victim", op="compress", queue=queue, src=data, fmt=fmt, huff=huff,
                        lanes=LANES, prime=0, check="status", expect_err=WR_CODE[resp],
                        src_addr=src, dst_addr=dst, dst_cap=plan.cap)
        follow = AmpJob("follow", op="compress", queue=queue,
                        src=job_input(params.get("follow", "mix:262144"), cfg), fmt="gzip",
                        huff="dynamic", lanes=LANES, prime=4096,
                        dst_offset=self.rng.randrange(64))
        self.logger.info(f"{fmt} {huff}, {len(data)} bytes, segments "
                         f"{[s.size for s in plan.segs]}, stream {len(plan.out)}, cap "
                         f"{plan.cap}, dst 0x{dst:x}: F {plan.fin}, B {plan.base}; move "
                         f"{self.move}'s burst {self.nth} answered "
                         f"{params.get('resp', 'SLVERR')}, X = {want_x}")
        self.writes = []
        self.slot_reads = {j: [] for j in range(1, LANES)}
        self.err = None
        self.notes = []
        self.src_span = (src, src + len(data))
        self.last_src_read = None
        host.write_listeners.append(self.on_write)
        host.read_listeners.append(self.on_read)
        await self.post([victim, follow], together=True)
        await env.wait_jobs([victim, follow], max_cycles=2_000_000)
        host.clear_errors()
        problems = self.premise(want_x)
        self.notes.append(f"victim's last data write (last W beat) at cycle "
                          f"{max(t.w_cycle for t in self.writes)}, its record's AW at cycle "
                          f"{victim.expect.record_txn.aw_cycle}")
        rec = victim.expect.observed
        got = bytes(host.read(dst, want_x))
        bad, bad_cksum = plan.record_problems(rec, got, want_x, WR_CODE[resp])
        problems += [f"victim: {text}" for text in bad]
        Path(params.get("result_file")).write_text(json.dumps(
            {"checksum": bad_cksum, "produced": rec["produced"], "fail_at": want_x,
             "notes": self.notes}))
        self.logger.info("; ".join(self.notes) + f"; victim: record {rec}"
                         + (f"; {bad_cksum}" if bad_cksum else ""))
        if problems:
            raise AssertionError("\n".join(problems))

    @staticmethod
    def set_cap(plan):
        """dst_cap for ``plan``: the stream, or the least cap whose staging slots hold every
        segment's output where that is more, plus CAP_MARGIN; the case needs four segments,
        none past its slot, and ``F_i < B_i`` (a move of segment i goes down)."""
        n_bytes = len(plan.data)
        sizes = [b - a for a, b in zip(plan.fin, plan.fin[1:])]
        need = max(-(-out * n_bytes // seg.size) for out, seg in zip(sizes, plan.segs))
        plan.set_cap(max(len(plan.out), need) + CAP_MARGIN)
        if len(plan.segs) != LANES or staging_overflow(n_bytes, plan.cap, plan.segs, sizes,
                                                       LANES) is not None \
                or not all(plan.fin[i] < plan.base[i] for i in range(1, LANES)):
            raise AssertionError(f"{len(plan.segs)} segments, outputs {sizes}, cap "
                                 f"{plan.cap}, F {plan.fin}, B {plan.base}: not a job of four "
                                 f"segments that each fit their slot above F_i")

    def failed_burst_start(self, block: int) -> int:
        """``X``, the offset of the failed burst's first byte (the class text), after checking
        that the burst starts below ``B_k`` and that ``dst_off`` keeps the earlier move's last
        burst out of the error's range."""
        k, nth, dst, word = self.move, self.nth, self.dst, self.word
        f_k = self.dst + self.plan.fin[k]
        if f_k % word and f_k % block < word:
            raise AssertionError(f"dst_off puts F_{k} (address 0x{f_k:x}) in the first word of "
                                 f"a burst block: move {k - 1}'s last burst would start in "
                                 f"its word")
        x = f_k if nth == 1 else f_k // block * block + (nth - 1) * block
        if x // word * word >= (dst + self.plan.base[k]) // word * word:
            raise AssertionError(f"burst {nth} of move {k} starts at byte {x - dst}, not below "
                                 f"B_{k} = {self.plan.base[k]}")
        return x - dst

    def on_write(self, txn):
        span = txn.byte_span()
        if span and self.dst <= span[0] < self.dst + self.plan.cap:
            self.writes.append(txn)

    def on_read(self, burst):
        """Keeps the reads of each staging slot (the moves' reads: nothing else reads the
        destination) and the cycle of the last source read, and arms the error at move
        ``k``'s first."""
        dst, base = self.dst, self.plan.base
        if self.src_span[0] <= burst["addr"] < self.src_span[1]:
            self.last_src_read = burst["cycle"]
        for j, cycles in self.slot_reads.items():
            if dst + base[j] <= burst["addr"] < dst + base[j + 1]:
                cycles.append(burst["cycle"])
        if self.err is None and self.slot_reads[self.move]:
            word = self.word
            lo = (dst + self.plan.fin[self.move]) // word * word
            hi = (dst + base[self.move]) // word * word
            self.err = self.env.host.add_error(lo, hi, self.resp, "write", beats=[0],
                                               skip=self.nth - 1, count=1)

    def in_range(self, txn, lo: int, hi: int) -> bool:
        return self.dst + lo <= txn.byte_span()[0] < self.dst + hi

    def premise(self, want_x: int) -> list:
        """Staging, the earlier moves and the failed burst, from the bursts the memory took
        (see the class text)."""
        plan, k = self.plan, self.move
        writes = sorted(self.writes, key=lambda t: t.aw_cycle)
        problems = []
        notes = []
        for j in range(1, LANES):
            reads = self.slot_reads[j]
            staged = [t for t in writes if self.in_range(t, plan.base[j], plan.base[j + 1])
                      and (not reads or t.aw_cycle < min(reads))]
            notes.append(f"segment {j}: {len(staged)} staged bursts"
                         + (f" (last response at cycle {max(t.b_cycle for t in staged)})"
                            if staged else "") + f", {len(reads)} move reads"
                         + (f" from cycle {min(reads)}" if reads else ""))
            if j <= k and (not staged or not reads):
                problems.append(f"segment {j} not staged and moved ({len(staged)} bursts into "
                                f"[B_{j}, B_{j + 1}) before its move, {len(reads)} reads of "
                                f"its staging slot)")
        self.notes += notes
        if problems:
            return problems
        for j in range(1, k):
            start = min(self.slot_reads[j])
            move = [t for t in writes if t.aw_cycle > start
                    and self.in_range(t, plan.fin[j], plan.fin[j + 1])]
            done = sum(len(d) for t in move if t.bresp == RESP_OKAY for _, d in t.ops)
            if any(t.bresp != RESP_OKAY for t in move) \
                    or done != plan.fin[j + 1] - plan.fin[j]:
                problems.append(f"move {j}: {len(move)} bursts, "
                                f"{sum(t.bresp != RESP_OKAY for t in move)} failed, {done} "
                                f"bytes written with OKAY of its "
                                f"{plan.fin[j + 1] - plan.fin[j]}")
        for j in range(k + 1, LANES):
            if self.slot_reads[j]:
                later = [t for t in writes if t.aw_cycle > min(self.slot_reads[j])
                         and self.in_range(t, plan.fin[j], plan.fin[j + 1])]
                self.notes.append(f"move {j} (after the failed one): {len(later)} bursts "
                                  f"into [F_{j}, F_{j + 1})")
        start = min(self.slot_reads[k])
        move = [t for t in writes if t.aw_cycle > start
                and self.in_range(t, plan.fin[k], plan.base[k])]
        failed = [t for t in writes if t.bresp != RESP_OKAY]
        bad = [n + 1 for n, t in enumerate(move) if t.bresp != RESP_OKAY]
        if not move or move[0].byte_span()[0] != self.dst + plan.fin[k]:
            problems.append(f"move {k}'s first burst below B_{k} does not start at F_{k} = "
                            f"{plan.fin[k]}: "
                            f"{move[0].byte_span()[0] - self.dst if move else 'none'}")
        hits = None if self.err is None else self.err.hits
        if hits:
            self.notes.append(f"failed burst's last W beat at cycle {self.err.cycles[0]}, the "
                              f"victim's last source read (AR) at cycle {self.last_src_read}")
        if hits != 1 or len(failed) != 1 or bad != [self.nth]:
            problems.append(f"the error was taken {hits} times; failed bursts of move {k} "
                            f"{bad} of {len(move)}, {len(failed)} in the buffer; meant: "
                            f"burst {self.nth}")
        elif failed[0].byte_span()[0] - self.dst != want_x:
            problems.append(f"the failed burst starts at byte "
                            f"{failed[0].byte_span()[0] - self.dst}, not at X = {want_x} "
                            f"(the write DMA's burst rule)")
        spans = [(t.byte_span()[0] - self.dst, t.byte_span()[1] - self.dst)
                 for t in move[:self.nth]]
        self.notes.append(f"move {k}: {len(move)} bursts below B_{k}, the first {spans}")
        return problems
