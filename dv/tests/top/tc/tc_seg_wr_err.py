"""A multi-segment compress job whose destination write takes SLVERR or DECERR in one of a
segment's own bursts (not a move's): the whole record against the "First error" rule, the
bytes before the failed burst against the model's stream, and the queue's next job."""

import json
import random
from pathlib import Path

import pyuvm

import cmp_inputs
from ampmodel.records import ErrCode
from amp_base_test import AmpBaseTest
from amp_job import AmpJob
from amp_mem_error import RESP_DECERR, RESP_OKAY, RESP_SLVERR
from seg_wr_plan import SegWrPlan

RESPS = {"SLVERR": RESP_SLVERR, "DECERR": RESP_DECERR}
WR_CODE = {RESP_SLVERR: ErrCode.WR_SLVERR, RESP_DECERR: ErrCode.WR_DECERR}
CAP_TIMES = 3  # dst_cap is this many times the stream's size, plus CAP_EXTRA
CAP_EXTRA = 8192


@pyuvm.test()
class TcSegWrErr(AmpBaseTest):
    """One compress job on queue 0 (``input``, a cmp_inputs spec; ``fmt``, ``huff``,
    ``level``, ``lanes``, ``prime``), dst_cap three times the model's stream plus 8 KiB, the
    destination at a random offset inside an 8-beat block, reads and write responses after
    ``latency`` cycles; a two-lane zlib job (dynamic, prime 1 KiB) of 70,000 bytes of the mix
    follows on the same queue. One write burst of the job is answered ``resp`` (SLVERR or
    DECERR), every other OKAY; ``where`` names it (offsets from the model, SegWrPlan):

    * "seg0_first": the job's first write burst (segment 0's first, at offset 0);
    * "seg0_last": segment 0's last burst (the one that writes byte ``F_1 - 1``) while
      segment 1 still runs: the test checks that segment 1's feeder had not yet asked for the
      last bus word of its own bytes when the failed burst's last W beat was taken;
    * "released": a burst in the middle of segment ``seg`` (``seg >= 1``), written at its
      final address after its release: the burst that writes byte
      ``(F_seg + F_seg+1) / 2``; the test checks that the segment's staging slot
      ``[B_seg, B_seg+1)`` took no write before the failed burst and that its first write in
      ``[F_seg, F_seg+1)`` came after the last write response below ``F_seg``.

    Expected (SegWrPlan.record_problems): status 1, WR_SLVERR or WR_DECERR at bit offset 0,
    ``produced`` = ``X``, the failed burst's first byte (taken from the burst the memory
    answered with the error), ``consumed`` = src_len, destination bytes ``[0, X)`` the
    model's stream; the next job complete, record and output the model's (the completion
    scoreboard checks its every field). The record's code and status fields are also compared
    by the completion scoreboard (check "status"). The record's checksum is compared with the
    source's, but a difference does not fail the simulation: it is written to
    ``result_file`` (JSON, key "checksum") for the pytest side, which fails on it with an
    exception of its own in the cases that compare it; every other problem fails here."""

    max_cycles = 3_000_000

    async def body(self):
        self.rng = random.Random(self.params.seed)
        env = self.env
        host = env.host
        cfg = env.cfg
        params = self.params
        queue = self.queues(1)[0]
        await self.setup([queue], ring_log2=4)
        lanes = int(params.get("lanes", 2))
        fmt = params.get("fmt", "zlib")
        huff = params.get("huff", "fixed")
        where = params.get("where", "seg0_last")
        resp = RESPS[params.get("resp", "SLVERR")]
        seg = int(params.get("seg", 1))
        data = cmp_inputs.make_input(params.get("input", "mix:122880"), cfg)
        prime = int(params.get("prime", 0))
        plan = SegWrPlan(cfg, data, fmt, huff, params.get("level", "fast"), lanes, prime)
        if len(plan.segs) != lanes:
            raise AssertionError(f"{len(plan.segs)} segments on {lanes} lanes: the case needs "
                                 f"one segment a lane")
        plan.set_cap(CAP_TIMES * len(plan.out) + CAP_EXTRA)
        if any(plan.fin[i + 1] > plan.base[i] for i in range(1, lanes)):
            raise AssertionError(f"final ends {plan.fin}, staging bases {plan.base}: a "
                                 f"segment's final bytes reach its staging slot")
        block = host.read_if.byte_lanes * cfg.axi_max_burst_beats
        word = host.read_if.byte_lanes
        dst = env.alloc.alloc("dst", plan.cap, 4096, self.rng.randrange(block))
        src = env.alloc.alloc("src", len(data), 64, self.rng.randrange(64))
        host.write(src, data)
        victim = AmpJob("victim", op="compress", queue=queue, src=data, fmt=fmt, huff=huff,
                        level=params.get("level", "fast"), lanes=lanes, prime=prime,
                        check="status", expect_err=WR_CODE[resp], src_addr=src, dst_addr=dst,
                        dst_cap=plan.cap)
        follow = AmpJob("follow", op="compress", queue=queue,
                        src=cmp_inputs.make_input("mix:70000", cfg), fmt="zlib",
                        huff="dynamic", lanes=2, prime=1024, dst_offset=self.rng.randrange(64))
        at = {"seg0_first": 0, "seg0_last": plan.fin[1] - 1,
              "released": (plan.fin[seg] + plan.fin[seg + 1]) // 2}[where]
        lo = (dst + at) // word * word
        err = host.add_error(lo, lo + word, resp, "write", count=1)
        writes = []
        host.write_listeners.append(
            lambda t: writes.append(t) if t.byte_span() and
            dst <= t.byte_span()[0] < dst + plan.cap else None)
        reads = []
        host.read_listeners.append(
            lambda b: reads.append((b["cycle"], b["addr"] // word * word,
                                    b["addr"] // word * word + b["len"] * word))
            if src - word < b["addr"] < src + len(data) else None)
        self.logger.info(f"{fmt} {huff} on {lanes} lanes, {len(data)} bytes, stream "
                         f"{len(plan.out)} bytes, cap {plan.cap}, dst 0x{dst:x}: F {plan.fin}, "
                         f"B {plan.base}; {params.get('resp', 'SLVERR')} on the burst that "
                         f"writes byte {at} ({where})")
        await self.post([victim, follow], together=True)
        await env.wait_jobs([victim, follow], max_cycles=2_000_000)
        host.clear_errors()
        failed = [t for t in writes if t.bresp != RESP_OKAY]
        if err.hits != 1 or len(failed) != 1:
            raise AssertionError(f"the error was taken {err.hits} times; {len(failed)} failed "
                                 f"bursts in the destination")
        fail = failed[0]
        fail_at = fail.byte_span()[0] - dst
        problems = self.premise(where, seg, plan, writes, reads, fail, dst, src, word)
        rec = victim.expect.observed
        end = victim.expect.record_txn.aw_cycle
        self.logger.info(f"segments that never read the last word of their own bytes (stopped "
                         f"before the record's AW, cycle {end}): "
                         f"{self.running(plan, reads, src, word, 0, end)}")
        got = bytes(host.read(dst, min(fail_at, plan.cap)))
        bad, bad_cksum = plan.record_problems(rec, got, fail_at, WR_CODE[resp])
        problems += [f"victim: {text}" for text in bad]
        Path(params.get("result_file")).write_text(json.dumps(
            {"checksum": bad_cksum, "produced": rec["produced"], "fail_at": fail_at}))
        self.logger.info(f"failed burst {fail}: X = {fail_at}; record {rec}"
                         + (f"; {bad_cksum}" if bad_cksum else ""))
        if problems:
            raise AssertionError("\n".join(problems))

    def premise(self, where, seg, plan, writes, reads, fail, dst, src, word) -> list:
        """Where the failed burst lies and what ran around it, from the bursts the memory
        took (see the class text)."""
        lo, hi = fail.byte_span()[0] - dst, fail.byte_span()[1] - dst
        first_aw = min(t.aw_cycle for t in writes)
        if where == "seg0_first":
            if lo != 0 or fail.aw_cycle != first_aw:
                return [f"the failed burst [{lo}, {hi}) is not the job's first write burst"]
            return []
        if where == "seg0_last":
            if hi != plan.fin[1] or lo >= plan.fin[1]:
                return [f"the failed burst [{lo}, {hi}) is not segment 0's last (F_1 = "
                        f"{plan.fin[1]})"]
            running = self.running(plan, reads, src, word, 1, fail.w_cycle)
            self.logger.info(f"segments still reading their source at the failed burst's "
                             f"last W beat (cycle {fail.w_cycle}): {running}")
            if 1 not in running:
                return [f"segment 1 had read its source by cycle {fail.w_cycle}, when segment "
                        f"0's last burst was written: it no longer ran"]
            return []
        f_lo, f_hi, b_lo, b_hi = (plan.fin[seg], plan.fin[seg + 1], plan.base[seg],
                                  plan.base[seg + 1])
        problems = []
        if not f_lo <= lo < f_hi:
            problems.append(f"the failed burst [{lo}, {hi}) is not in segment {seg}'s final "
                            f"bytes [{f_lo}, {f_hi})")
        staged = [t for t in writes if dst + b_lo <= t.byte_span()[0] < dst + b_hi
                  and t.aw_cycle < fail.aw_cycle]
        if staged:
            problems.append(f"segment {seg} was staged ({len(staged)} bursts into its slot "
                            f"[{b_lo}, {b_hi}) before the failed burst): not written at its "
                            f"final address from its hold")
        below = [t.b_cycle for t in writes if t.byte_span()[1] <= dst + f_lo]
        own = [t.aw_cycle for t in writes if dst + f_lo <= t.byte_span()[0] < dst + f_hi]
        if below and own and min(own) <= max(below):
            problems.append(f"segment {seg}'s first write at its final address (AW cycle "
                            f"{min(own)}) came before the last write response below F_{seg} "
                            f"(cycle {max(below)}): not after its release")
        running = self.running(plan, reads, src, word, seg + 1, fail.w_cycle)
        self.logger.info(f"segment {seg}: {len(own)} bursts at its final address; later "
                         f"segments still reading their source at the failed burst: {running}")
        return problems

    @staticmethod
    def running(plan, reads, src, word, first, cycle) -> list:
        """Segments from ``first`` on whose feeder had not yet asked for the last bus word of
        their own bytes before ``cycle`` (SegWrPlan.own_end)."""
        return [i for i in range(first, len(plan.segs))
                if not any(c < cycle and a <= plan.own_end(src, i, word) < b
                           for c, a, b in reads)]
