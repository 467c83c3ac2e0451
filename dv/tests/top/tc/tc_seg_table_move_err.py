"""Two multi-segment compress jobs in the two-entry job table whose segment moves meet in the
shared mover, one move's write burst answered SLVERR: both records, the failing job's bytes
before the failed burst and the other job's whole output against the model."""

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
# Cycles from a segment's end (its last write response) to its move command in the mover
# (doc/units/segment_scheduler.rst, "Pipeline, latency and throughput at 2 ns": 2 cycles),
# with margin.
MOVE_CMD = 8


@pyuvm.test()
class TcSegTableMoveErr(AmpBaseTest):
    """Job A (``a_input``, ``a_fmt``) on queue 0 and job B (``b_input``, ``b_fmt``) on
    queue 0 or, with ``queues`` 2, on the last queue, posted together (A first, so A is the
    older entry of the job table, doc/units/segment_scheduler.rst, "Job table"): each a
    compress job of random bytes, lanes = 2, prime 0, huff = stored, dst_cap its stream plus
    8 KiB; reads and write responses after ``latency`` cycles. B's source is larger, so its
    segment 1 ends after A's; each job's segment 1 outgrows its lane's output hold before
    its segment 0 ends, so it is staged at ``B_1`` and moved to ``F_1`` (SegWrPlan), and
    B's move is given to the mover while A's still runs. The error is armed when B's move
    is given to the mover:

    * ``fail`` "first": A's move fails while B's move waits behind it: SLVERR on the next
      burst of A's move (into ``[F_1, F_2)``, above the bytes its move wrote so far) after
      the first burst of A's move whose last W beat comes more than 8 cycles after B's
      segment 1 ended (the response of its last staged write: its move is then in the
      mover);
    * ``fail`` "second": B's move fails: SLVERR on its second write burst (the second burst
      with a beat in ``[F_1, B_1)``: nothing else writes there after segment 0's end).

    Premises, from the bursts the memory took: both segments 1 staged (writes at or above
    ``B_1`` before their move), A's first move read before B's, B's segment 1's end (plus 8
    cycles) before A's last move write ("first": before A's failed burst), with "second"
    B's first move read before A's last move write (the mover's reads run back to back
    across moves, "Several moves in flight"), the error taken once, by a burst of the
    failing move. After A's move fails its later bursts are not written and B's move reads
    start once A's move has read all its bytes: the log gives the cycles.

    Expected: the failing job's record per doc/descriptors.rst, "First error"
    (SegWrPlan.record_problems: WR_SLVERR, ``produced`` = ``X`` the failed burst's first
    byte, ``consumed`` = src_len, the source's checksum, bytes ``[0, X)`` the model's
    stream); the other job complete, its record and output the model's (the completion and
    data scoreboards, output inflated by Python's zlib); a two-lane job on each queue after
    them complete. A wrong checksum alone goes to ``result_file`` (JSON, key "checksum") for
    the pytest side; every other problem fails here."""

    max_cycles = 4_000_000

    async def body(self):
        params = self.params
        self.rng = random.Random(params.seed)
        env = self.env
        host = env.host
        queues = self.queues(int(params.get("queues", 2)))
        await self.setup(queues, ring_log2=4)
        fail = params.get("fail", "first")
        word = host.read_if.byte_lanes
        self.jobs = {}
        for name, queue in (("A", queues[0]), ("B", queues[-1])):
            fmt = params.get(f"{name.lower()}_fmt", "zlib")
            data = cmp_inputs.make_input(params.get(f"{name.lower()}_input"), env.cfg)
            plan = SegWrPlan(env.cfg, data, fmt, "stored", "fast", 2, 0)
            if len(plan.segs) != 2:
                raise AssertionError(f"job {name}: {len(plan.segs)} segments, not 2")
            plan.set_cap(len(plan.out) + CAP_MARGIN)
            if not plan.fin[1] < plan.base[1]:
                raise AssertionError(f"job {name}: F_1 {plan.fin[1]}, B_1 {plan.base[1]}: no "
                                     f"room for a move")
            dst = env.alloc.alloc("dst", plan.cap, 4096, self.rng.randrange(4096))
            src = env.alloc.alloc("src", len(data), 64, self.rng.randrange(64))
            host.write(src, data)
            failing = (name == "A") == (fail == "first")
            job = AmpJob(f"job{name}", op="compress", queue=queue, src=data, fmt=fmt,
                         huff="stored", lanes=2, prime=0, src_addr=src, dst_addr=dst,
                         dst_cap=plan.cap, check="status" if failing else "full",
                         expect_err=ErrCode.WR_SLVERR if failing else None)
            self.jobs[name] = {"job": job, "plan": plan, "dst": dst, "writes": [],
                               "move_reads": [], "failing": failing}
            self.logger.info(f"job {name} q{queue}: {fmt}, {len(data)} bytes, stream "
                             f"{len(plan.out)}, cap {plan.cap}, dst 0x{dst:x}: F_1 "
                             f"{plan.fin[1]}, B_1 {plan.base[1]}")
        self.fail = fail
        self.err = None
        self.b_end = None
        self.arm_note = "not armed"
        host.write_listeners.append(self.on_write)
        host.read_listeners.append(lambda b: self.on_read(b, word))
        pair = [self.jobs["A"]["job"], self.jobs["B"]["job"]]
        await self.post(pair, together=True)
        await env.wait_jobs(pair, max_cycles=3_000_000)
        host.clear_errors()
        problems = self.premise(fail)
        bad_cksum = None
        for name, ent in self.jobs.items():
            if not ent["failing"]:
                continue
            failed = [t for t in ent["writes"] if t.bresp != RESP_OKAY]
            if len(failed) != 1:
                problems.append(f"job {name}: {len(failed)} failed bursts in its buffer")
                continue
            fail_at = failed[0].byte_span()[0] - ent["dst"]
            plan = ent["plan"]
            if failed[0] not in self.move_writes(ent):
                problems.append(f"job {name}: the failed burst (at byte {fail_at}) is not one "
                                f"of its move's")
            rec = ent["job"].expect.observed
            got = bytes(host.read(ent["dst"], fail_at))
            bad, bad_cksum = plan.record_problems(rec, got, fail_at, ErrCode.WR_SLVERR)
            problems += [f"job {name}: {text}" for text in bad]
            self.logger.info(f"job {name}: failed burst {failed[0]}, X = {fail_at}; record "
                             f"{rec}" + (f"; {bad_cksum}" if bad_cksum else ""))
        Path(params.get("result_file")).write_text(json.dumps({"checksum": bad_cksum}))
        if problems:
            raise AssertionError("\n".join(problems))
        follow = [AmpJob(f"follow{q}", op="compress", queue=q,
                         src=cmp_inputs.make_input("mix:70000", env.cfg), fmt="gzip",
                         huff="fixed", lanes=2, prime=1024, dst_offset=self.rng.randrange(64))
                  for q in sorted(set(queues))]
        await self.post(follow, together=True)
        await env.wait_jobs(follow, max_cycles=1_000_000)

    def on_write(self, txn):
        span = txn.byte_span()
        if not span:
            return
        for ent in self.jobs.values():
            if ent["dst"] <= span[0] < ent["dst"] + ent["plan"].cap:
                ent["writes"].append(txn)
        ent_a, ent_b = self.jobs["A"], self.jobs["B"]
        plan_b = ent_b["plan"]
        if span[1] == ent_b["dst"] + plan_b.base[1] + plan_b.fin[2] - plan_b.fin[1]:
            # The last byte of B's staged segment 1: B's move is given to the mover once this
            # burst's response has returned (its segment's end).
            self.b_end = txn.b_cycle
        if self.fail != "first" or self.err is not None or self.b_end is None \
                or txn not in self.move_writes(ent_a) or txn.w_cycle <= self.b_end + MOVE_CMD:
            return
        # A's move burst after B's move command: the next one of A's move fails.
        lo, hi = span[1], ent_a["dst"] + ent_a["plan"].fin[2]
        if lo < hi:
            self.err = self.env.host.add_error(lo, hi, RESP_SLVERR, "write", count=1)
            self.arm_note = f"armed at cycle {txn.w_cycle} on [{lo - ent_a['dst']}, " \
                            f"{hi - ent_a['dst']})"

    def on_read(self, burst, word):
        """Keeps each job's move reads (from its staging slot of segment 1); with ``fail``
        "second", arms the error at B's first one."""
        for ent in self.jobs.values():
            lo = ent["dst"] + ent["plan"].base[1]
            if lo <= burst["addr"] < ent["dst"] + ent["plan"].cap:
                ent["move_reads"].append(burst["cycle"])
        ent_b = self.jobs["B"]
        if self.fail != "second" or self.err is not None or not ent_b["move_reads"]:
            return
        dst, plan = ent_b["dst"], ent_b["plan"]
        lo = (dst + plan.fin[1]) // word * word
        hi = (dst + plan.base[1]) // word * word
        self.err = self.env.host.add_error(lo, hi, RESP_SLVERR, "write", skip=1, count=1)
        self.arm_note = f"armed at cycle {burst['cycle']} on [{lo - dst}, {hi - dst})"

    @staticmethod
    def move_writes(ent) -> list:
        """The bursts of a job's move so far: into ``[F_1, F_2)``, with an AW after the move's
        first read (segment 1's staged writes, at or above ``B_1``, all come before it)."""
        if not ent["move_reads"]:
            return []
        dst, plan, start = ent["dst"], ent["plan"], min(ent["move_reads"])
        return [t for t in ent["writes"] if t.aw_cycle > start
                and dst + plan.fin[1] <= t.byte_span()[0] < dst + plan.fin[2]]

    def premise(self, fail) -> list:
        """The overlap of the two moves and where the error fell (see the class text)."""
        ent_a, ent_b = self.jobs["A"], self.jobs["B"]
        problems = []
        for name, ent in self.jobs.items():
            plan, dst = ent["plan"], ent["dst"]
            staged = [t for t in ent["writes"] if t.byte_span()[0] >= dst + plan.base[1]]
            if not staged or not ent["move_reads"] \
                    or min(t.aw_cycle for t in staged) > min(ent["move_reads"]):
                problems.append(f"job {name}: segment 1 not staged before a move "
                                f"({len(staged)} bursts at or above B_1, "
                                f"{len(ent['move_reads'])} move reads)")
        if problems:
            return problems
        a_moves = [t.w_cycle for t in self.move_writes(ent_a)]
        b_first = min(ent_b["move_reads"])
        b_staged = max(t.b_cycle for t in ent_b["writes"]
                       if t.byte_span()[0] >= ent_b["dst"] + ent_b["plan"].base[1]
                       and t.aw_cycle < b_first)
        self.logger.info(f"move reads: A from cycle {min(ent_a['move_reads'])} "
                         f"({len(ent_a['move_reads'])}), B from {b_first} "
                         f"({len(ent_b['move_reads'])}); B's last staged write response "
                         f"(its segment 1's end) at cycle {b_staged}; A's move writes until "
                         f"cycle {max(a_moves) if a_moves else None}; {self.arm_note}")
        if min(ent_a["move_reads"]) >= b_first:
            problems.append("B's move read before A's: A's move was not first in the mover")
        # With A's move failed, its later bursts are not written: the error's burst stands
        # for its last.
        a_last = max(a_moves) if a_moves else None
        if fail == "first" and self.err is not None and self.err.cycles:
            a_last = self.err.cycles[0]
        if a_last is None or a_last <= b_staged + MOVE_CMD:
            problems.append(f"A's move wrote its last burst (cycle {a_last}) before B's "
                            f"segment 1 ended (cycle {b_staged}) and its move was given to "
                            f"the mover: the two moves were not in the mover together")
        if fail == "second" and (a_last is None or a_last <= b_first):
            problems.append(f"A's move wrote its last burst (cycle {a_last}) before B's move "
                            f"read first (cycle {b_first}): B's move did not follow it back "
                            f"to back")
        if self.err is None or self.err.hits != 1:
            problems.append(f"the error was not taken once ({self.arm_note}; hits "
                            f"{None if self.err is None else self.err.hits})")
        return problems
