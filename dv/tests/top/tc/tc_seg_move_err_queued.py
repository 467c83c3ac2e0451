"""A four-lane compress job whose segments 1 to 3 are staged and moved, one move failing
beside the move before or after it in the mover: its write burst answered SLVERR, its read of
the staging slot answered SLVERR, or both (the write error below the read error): the record
against the "First error" rule and the bytes before it against the model's stream."""

import json
import random
from pathlib import Path

import pyuvm

import cmp_inputs
from ampmodel.records import ErrCode
from amp_base_test import AmpBaseTest
from amp_job import AmpJob
from amp_mem_error import RESP_OKAY, RESP_SLVERR
from seg_wr_plan import SegWrPlan

CAP_MARGIN = 8192  # dst_cap is the stream's size plus this


@pyuvm.test()
class TcSegMoveErrQueued(AmpBaseTest):
    """One compress job on queue 0: ``input`` (random bytes), ``fmt``, lanes = 4, prime 0,
    huff = stored, level fast, dst_cap the model's stream plus 8 KiB, the destination
    ``dst_off`` bytes past a 4 KiB boundary; reads and write responses after ``latency``
    cycles. Every segment is larger than its lane's 128 KiB output hold, so segments 1 to 3
    spill, are staged at ``B_i`` and moved to ``F_i`` in order (SegWrPlan gives both from the
    model). The move of segment ``seg`` (1 to 3) takes the error, armed at that move's first
    read of its staging slot (nothing else reads the destination; once the move runs, only
    its own bursts write ``[F_seg, F_seg+1)`` past the beat that holds ``F_seg``):

    * ``wr`` (2 or more, or 0: none): SLVERR on that write burst of the move (the write DMA's
      burst rule, doc/units/write_dma.rst: the second starts at the first 8-beat block
      boundary above ``dst + F_seg``, each later one a block further), so
      ``X = that boundary + (wr - 2) blocks``;
    * ``rd`` (True / False): SLVERR on the move's read burst that holds the staging byte
      ``B_seg + (X - F_seg) + 2 blocks`` (with ``wr`` 0: ``B_seg + 2 blocks``), whose bytes
      lie after the failed write burst's;
    * ``stage`` (True / False; with ``seg`` 1 or 2, no ``rd``): SLVERR also on the next
      write burst into segment ``seg + 1``'s staging slot ``[B_seg+1, B_seg+2)``, which that
      segment, still running, takes before the move's failed burst: the job stops at it, and
      the move in flight drains (and, with ``wr``, fails below it in stream order). With this
      input only ``seg`` 1 fits: segment 3 has ended before the move of segment 2 starts.

    Expected (doc/descriptors.rst, "First error"; doc/units/segment_scheduler.rst, "Result"
    and "Job table", moves): with a write error of the move (alone, with the read error after
    it, or after the staged error, whose segment is later in stream order and not in place)
    WR_SLVERR, ``produced`` = ``X``, ``consumed`` = src_len, the source's checksum, bytes
    ``[0, X)`` the model's stream; with the staged error alone the same with ``produced`` =
    ``F_seg+1`` (a staged segment's bytes are not in place: the segments before it count, the
    moved one final once its move is done); with the read error alone RD_SLVERR,
    ``consumed`` 0, ``produced`` = ``F_seg`` (the moved segment is not final and adds
    nothing), bytes ``[0, F_seg)`` the model's stream.

    Premises checked from the bursts the memory took: segments 1 to ``seg`` staged before
    their moves; with ``seg`` 2 or 3 the move of ``seg`` read before the move of ``seg - 1``
    wrote its last burst (the two in the mover together); with ``seg`` 1 and no ``stage`` the
    move of segment 2 read (a move drained behind the failed one); each armed error taken
    once; the move's failed write burst at ``X`` (with ``stage``, after the staged one). A
    two-lane job on the queue follows and must complete with the model's record and output.
    A wrong checksum alone goes to ``result_file`` (JSON, key "checksum")."""

    max_cycles = 1_000_000

    async def body(self):
        env = self.env
        host, cfg, params = env.host, env.cfg, self.params
        self.rng = random.Random(params.seed)
        queue = self.queues(1)[0]
        await self.setup([queue], ring_log2=4)
        fmt = params.get("fmt", "gzip")
        seg = int(params.get("seg", 2))
        nth = int(params.get("wr", 2))
        rd = bool(params.get("rd", False))
        stage = bool(params.get("stage", False))
        data = cmp_inputs.make_input(params.get("input", "random:786432"), cfg)
        plan = SegWrPlan(cfg, data, fmt, "stored", "fast", 4, 0)
        if len(plan.segs) != 4 or not 1 <= seg <= 3 or not (nth or rd or stage) or \
                nth == 1 or (stage and (seg == 3 or rd)):
            raise AssertionError(f"{len(plan.segs)} segments, seg {seg}, wr {nth}, rd {rd}, "
                                 f"stage {stage}: the case needs four segments, seg 1 to 3, a "
                                 f"write error on burst 2 or later, a read error or a staged "
                                 f"error (seg 1 or 2, no read error)")
        plan.set_cap(len(plan.out) + CAP_MARGIN)
        fin, base = plan.fin, plan.base
        if any(not fin[i] < base[i] < fin[i + 1] for i in range(1, 4)):
            raise AssertionError(f"final ends {fin}, staging bases {base}: not F_i < B_i < "
                                 f"F_i+1 for every moved segment")
        word = host.read_if.byte_lanes
        block = word * cfg.axi_max_burst_beats
        dst_off = int(params.get("dst_off", self.rng.randrange(block)))
        dst = env.alloc.alloc("dst", plan.cap, 4096, dst_off)
        src = env.alloc.alloc("src", len(data), 64, self.rng.randrange(64))
        host.write(src, data)
        first_bound = (dst + fin[seg]) // block * block + block
        want_x = first_bound + (nth - 2) * block - dst if nth else None
        rd_at = base[seg] + ((want_x - fin[seg]) if nth else 0) + 2 * block
        if (want_x is not None and want_x + block > fin[seg + 1]) or \
                rd_at + block > base[seg] + fin[seg + 1] - fin[seg]:
            raise AssertionError(f"X {want_x}, read error at staging byte {rd_at}: not inside "
                                 f"move {seg}")
        self.logger.info(f"{fmt}, {len(data)} bytes, stream {len(plan.out)}, cap {plan.cap}, "
                         f"dst 0x{dst:x}: F {fin}, B {base}; move {seg}: write burst {nth} "
                         f"(X {want_x}), read error at staging byte {rd_at if rd else None}")
        # The record's code and produced: the move's write error at X, else the staged error
        # (segment seg + 1 is not in place: the segments before it), else the read error.
        if nth or stage:
            code, want_end = ErrCode.WR_SLVERR, want_x if nth else fin[seg + 1]
        else:
            code, want_end = ErrCode.RD_SLVERR, fin[seg]
        job = AmpJob("victim", op="compress", queue=queue, src=data, fmt=fmt, huff="stored",
                     lanes=4, prime=0, check="status", expect_err=code,
                     src_addr=src, dst_addr=dst, dst_cap=plan.cap)
        self.dst, self.plan, self.block, self.word = dst, plan, block, word
        self.writes = []
        self.reads = {i: [] for i in range(1, 4)}
        self.errs = []
        armed = {"seg": seg, "nth": nth, "rd": rd, "stage": stage, "lo": first_bound,
                 "rd_at": rd_at}
        host.write_listeners.append(
            lambda t: self.writes.append(t) if t.byte_span() and
            dst <= t.byte_span()[0] < dst + plan.cap else None)
        host.read_listeners.append(lambda b: self.on_read(b, armed))
        await self.post([job], together=True)
        await env.wait_jobs([job], max_cycles=600_000)
        host.clear_errors()
        problems = self.premise(seg, nth, want_x, stage)
        rec = job.expect.observed
        bad_cksum = None
        got = bytes(host.read(dst, want_end))
        if code == ErrCode.WR_SLVERR:
            bad, bad_cksum = plan.record_problems(rec, got, want_end, code)
            problems += bad
        else:
            want = {"status": 1, "err_code": int(code), "err_bit_offset": 0, "consumed": 0,
                    "produced": want_end}
            problems += [f"{k} {rec[k]} (0x{rec[k]:x}), want {v} (0x{v:x})"
                         for k, v in want.items() if rec[k] != v]
            if got != plan.out[:want_end]:
                first = next(i for i in range(want_end) if got[i] != plan.out[i])
                problems.append(f"destination byte {first} is 0x{got[first]:02x}, the "
                                f"model's 0x{plan.out[first]:02x}")
        self.logger.info(f"record {rec}" + (f"; {bad_cksum}" if bad_cksum else ""))
        Path(params.get("result_file")).write_text(json.dumps({"checksum": bad_cksum}))
        if problems:
            raise AssertionError("\n".join(problems))
        follow = AmpJob("follow", op="compress", queue=queue,
                        src=cmp_inputs.make_input("mix:70000", cfg), fmt="zlib",
                        huff="fixed", lanes=2, prime=1024)
        await self.post([follow], together=True)
        await env.wait_jobs([follow], max_cycles=300_000)

    def on_read(self, burst, armed):
        """Keeps each move's reads (from its staging slot); arms the errors at the first read
        of the failing move."""
        dst, base = self.dst, self.plan.base
        for i in range(1, 4):
            if dst + base[i] <= burst["addr"] < dst + base[i + 1]:
                self.reads[i].append(burst["cycle"])
        seg = armed["seg"]
        if self.errs or not self.reads[seg]:
            return
        host = self.env.host
        if armed["nth"]:
            hi = (dst + self.plan.fin[seg + 1]) // self.word * self.word
            self.errs.append(host.add_error(armed["lo"], hi, RESP_SLVERR, "write",
                                            skip=armed["nth"] - 2, count=1))
        if armed["stage"]:
            self.errs.append(host.add_error(dst + base[seg + 1], dst + base[seg + 2],
                                            RESP_SLVERR, "write", count=1))
        if armed["rd"]:
            lo = (dst + armed["rd_at"]) // self.block * self.block
            self.errs.append(host.add_error(lo, lo + self.block, RESP_SLVERR, "read",
                                            count=1))

    def move_writes(self, i: int) -> list:
        """Bursts of move ``i``: into ``[F_i, F_i+1)`` with an AW after its first read."""
        if not self.reads[i]:
            return []
        dst, fin, start = self.dst, self.plan.fin, min(self.reads[i])
        return [t for t in self.writes
                if t.aw_cycle > start and dst + fin[i] <= t.byte_span()[0] < dst + fin[i + 1]]

    def premise(self, seg: int, nth: int, want_x, stage: bool) -> list:
        dst, base = self.dst, self.plan.base
        problems = []
        for i in range(1, seg + 1):
            staged = [t for t in self.writes if dst + base[i] <= t.byte_span()[0]
                      < dst + base[i + 1] and (not self.reads[i]
                                               or t.aw_cycle < min(self.reads[i]))]
            if not staged or not self.reads[i]:
                problems.append(f"segment {i}: {len(staged)} staged bursts, "
                                f"{len(self.reads[i])} move reads: not staged and moved")
        if problems:
            return problems
        firsts = [min(self.reads[i]) if self.reads[i] else None for i in range(1, 4)]
        last_w = [max((t.w_cycle for t in self.move_writes(i)), default=None)
                  for i in range(1, 4)]
        self.logger.info(f"moves 1 to 3: first reads at cycles {firsts}, last writes at "
                         f"{last_w}; errors {[(e.channel, e.cycles) for e in self.errs]}")
        if seg >= 2 and (last_w[seg - 2] is None or last_w[seg - 2] <= firsts[seg - 1]):
            problems.append(f"move {seg - 1} wrote its last burst (cycle {last_w[seg - 2]}) "
                            f"before move {seg} read first (cycle {firsts[seg - 1]}): the two "
                            f"were not in the mover together")
        if seg == 1 and not stage and firsts[1] is None:
            problems.append("move 2 never read its staging slot: no move was drained behind "
                            "the failed move 1")
        for err in self.errs:
            if err.hits != 1:
                problems.append(f"the {err.channel} error on [{err.lo - dst}, {err.hi - dst}) "
                                f"was taken {err.hits} times, not once")
        failed = [t for t in self.writes if t.bresp != RESP_OKAY]
        if stage:
            slot = (dst + base[seg + 1], dst + base[seg + 2])
            staged = [t for t in failed if slot[0] <= t.byte_span()[0] < slot[1]]
            failed = [t for t in failed if t not in staged]
            if len(staged) != 1 or (nth and (not failed
                                             or staged[0].w_cycle >= failed[0].w_cycle)):
                problems.append(f"failed staged bursts of segment {seg + 1} at cycles "
                                f"{[t.w_cycle for t in staged]}, move bursts at "
                                f"{[t.w_cycle for t in failed]}: meant one staged burst "
                                f"(before the move's)")
        if nth:
            if len(failed) != 1 or failed[0].byte_span()[0] - dst != want_x:
                problems.append(f"failed write bursts at "
                                f"{[t.byte_span()[0] - dst for t in failed]}, meant one at "
                                f"X = {want_x}")
        elif failed:
            problems.append(f"{len(failed)} failed write bursts, none meant")
        return problems
