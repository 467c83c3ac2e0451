"""One multi-segment compress job run twice, its segments side by side and a later segment
behind a busy lane: the same record both times, the model's (doc/compressed_output.rst: the
bytes a compress job writes depend only on the descriptor and the source bytes, never on lane
assignment or the cycle a job starts)."""

import pyuvm

import ampmodel
import cmp_inputs
import seg_cases
from ampmodel.records import ErrCode, Opcode, make_desc
from ampmodel.segment import split_segments, staging_overflow, staging_slots
from amp_base_test import AmpBaseTest
from amp_job import FORMATS, HUFFS, AmpJob

# (input, lanes, source bytes of each blocker); the job's segment 1 outgrows its staging slot.
CASES = {
    # Zeros, then random bytes (seg_cases.skewed): segment 0 of 36,864 zeros is a few hundred
    # bytes, segment 1 of 36,864 random bytes about 38,900 under fixed codes.
    "two_lane": (lambda: seg_cases.skewed(73728), 2, 98304),
    # 512 KiB of the mix, then 1,000 random bytes: two segments one after the other.
    "one_lane": (lambda: seg_cases.mix_then_random(524288, 1000), 1, 65536),
}
RECORD_FIELDS = ("status", "err_code", "consumed")
# Fields of a job that ends without an error (after an overflow only the status, the error
# and the bytes consumed are specified, doc/known_issues.rst).
DONE_FIELDS = RECORD_FIELDS + ("produced", "checksum")


@pyuvm.test()
class TcSegLimitTiming(AmpBaseTest):
    """Parameter ``case`` (CASES): a zlib job with fixed codes, prime 0, whose segment 1
    needs more than its staging slot ``B_2 - B_1`` but not more than ``B_2 - F_1`` (the room
    from the end of segment 0's output to the capacity). The capacity is the model's output
    length plus 64; the model's sizes and staging slots (ampmodel.segment) are checked to
    hold the case before anything is posted, and the model's record is the expectation: on
    several lanes every later segment is limited by its slot (ErrOutOverflow here), on one
    lane by the capacity left after its predecessors (no error here).

    Parameter ``runs``: "side,behind" (default, both in one simulation), "side" or "behind".
    Run 1, side by side: the job alone (the other lanes idle). Run 2, behind a busy lane: the
    other ``NL - 1`` lanes each take a whole stored job first (lanes = 1, long enough to
    outlast the job's segment 0; on one lane, posted when segment 0's last source read is
    seen), then the same job: segment 1 finds no free lane until segment 0's has ended.
    Observed, so that the runs are what they are built to be: segment 1's first source read
    comes before segment 0's last write response in run 1 of the two-lane case, after it in
    run 2, and in run 2 every blocker has read its source and not completed then.

    Expected: each run gives the model's record (the scoreboards: status fields after an
    overflow, every field and the output otherwise; and here the status, error and bytes
    consumed, with no error also bytes produced and checksum), so both runs give the same."""

    max_cycles = 3_000_000

    def model_case(self, data, lanes):
        """The capacity that hits the case, checked by the model; returns (cap, sizes)."""
        cfg = self.env.cfg
        size = len(data)
        segs = split_segments(size, lanes, 0, cfg)
        desc = make_desc(opcode=Opcode.COMPRESS, format=FORMATS["zlib"], huff=HUFFS["fixed"],
                         lanes=lanes, prime_len=0, src_len=size, dst_cap=1 << 24)
        out, _, stats = ampmodel.compress(desc, data, cfg)
        ends = [s["start_byte"] for s in stats["segments"][1:]] + [len(out)]
        sizes = [e - s["start_byte"] for s, e in zip(stats["segments"], ends)]
        cap = len(out) + 64
        slots = staging_slots(size, cap, segs)
        slot_1 = slots[1][1]
        room_1 = slots[1][0] + slot_1 - sizes[0]
        over = staging_overflow(size, cap, segs, sizes, lanes)
        self.logger.info(f"{len(segs)} segments {[s.size for s in segs]}, outputs {sizes}, "
                         f"cap {cap}, slots {slots}; segment 1 slot {slot_1}, room after "
                         f"segment 0 {room_1}; model's first overflow {over}")
        want_over = 1 if lanes > 1 else None
        desc["dst_cap"] = cap
        want = ampmodel.compress(desc, data, cfg)[1]["err_code"]
        want_code = ErrCode.OUT_OVERFLOW if lanes > 1 else ErrCode.NONE
        if len(segs) != 2 or not slot_1 < sizes[1] <= room_1 or over != want_over \
                or want != want_code:
            raise AssertionError(f"the input does not hold the case: segments {len(segs)}, "
                                 f"segment 1 needs {sizes[1]}, slot {slot_1}, room {room_1}, "
                                 f"model's overflow {over} (want {want_over}), model's record "
                                 f"{ErrCode(want).name} (want {want_code.name})")
        return cap, sizes, segs, want

    def listen(self):
        """AR cycles of every read and (span, B cycle) of every data write, for the checks."""
        self.reads = []
        self.writes = []
        host = self.env.host
        host.read_listeners.append(lambda b: self.reads.append((b["addr"], b["cycle"])))
        host.write_listeners.append(lambda t: self.writes.append((t.byte_span(), t.b_cycle)))

    def first_read(self, job, lo, hi):
        src = job.final_desc["src_addr"]
        cycles = [c for a, c in self.reads if src + lo <= a < src + hi]
        if not cycles:
            raise AssertionError(f"{job.get_name()}: no source read in [{lo}, {hi})")
        return min(cycles)

    def segment0_end(self, job, size_0):
        """Last write response of the bursts that write segment 0's bytes."""
        dst = job.final_desc["dst_addr"]
        cycles = [b for span, b in self.writes if span and dst <= span[0] < dst + size_0]
        if not cycles:
            raise AssertionError(f"{job.get_name()}: no write of segment 0 seen")
        return max(cycles)

    def job(self, name, data, lanes, cap, queue, want):
        return AmpJob(name, op="compress", queue=queue, src=data, fmt="zlib", huff="fixed",
                      lanes=lanes, dst_cap=cap,
                      check="full" if want == ErrCode.NONE else "status")

    async def body(self):
        env = self.env
        cfg = env.cfg
        env.host.set_read_latency(int(self.params.get("latency", 100)))
        env.host.set_write_latency(int(self.params.get("latency", 100)))
        qa, qb = self.queues(2)
        await self.setup([qa, qb])
        make, lanes, blocker_bytes = CASES[self.params.get("case", "two_lane")]
        data = make()
        cap, sizes, segs, want = self.model_case(data, lanes)
        self.listen()
        runs = self.params.get("runs", "side,behind").split(",")
        seg1 = (segs[1].start, len(data))
        done = []
        if "side" in runs:
            side = self.job("side_by_side", data, lanes, cap, qa, want)
            await self.post([side])
            await env.wait_jobs([side], max_cycles=self.max_cycles)
            done.append(side)
            read, end = self.first_read(side, *seg1), self.segment0_end(side, sizes[0])
            self.logger.info(f"side by side: segment 1's first read at {read}, segment 0's "
                             f"last write response at {end}")
            if lanes > 1 and read >= end:
                raise AssertionError(f"side by side: segment 1 started at {read}, after "
                                     f"segment 0's end ({end})")
        if "behind" in runs:
            done.append(await self.run_behind(data, lanes, cap, want, segs, sizes, seg1,
                                              blocker_bytes, (qa, qb)))
        self.check(done)

    async def run_behind(self, data, lanes, cap, want, segs, sizes, seg1, blocker_bytes,
                         queues):
        """The run behind a busy lane (see the class text); returns the job."""
        env = self.env
        qa, qb = queues
        behind = self.job("behind_busy", data, lanes, cap, qa, want)
        blockers = [AmpJob(f"blocker{i}", op="compress", queue=qb, fmt="raw", huff="stored",
                           src=cmp_inputs.make_input(f"text:{blocker_bytes + 4096 * i}",
                                                     env.cfg))
                    for i in range(env.cfg.num_cmp_lanes - 1)]
        if lanes > 1:
            await self.post(blockers, together=True)
            await env.wait_for(lambda: all(getattr(b, "final_desc", None) and self.started(b)
                                           for b in blockers), "a source read of every "
                               "blocker", 100000)
            await self.post([behind])
        else:
            await self.post([behind])
            last_seg0 = segs[0].size - 256

            def seg0_read_all():
                src = behind.final_desc["src_addr"]
                return any(src + last_seg0 <= a < src + segs[0].size for a, _ in self.reads)
            await env.wait_for(seg0_read_all, "segment 0's last source read", 400000)
            await self.post(blockers, together=True)
        await env.wait_jobs([behind] + blockers, max_cycles=self.max_cycles)
        read = self.first_read(behind, *seg1)
        end = self.segment0_end(behind, sizes[0])
        self.logger.info(f"behind a busy lane: segment 1's first read at {read}, segment 0's "
                         f"last write response at {end}")
        problems = []
        if read <= end:
            problems.append(f"behind: segment 1 started at {read}, before segment 0's end "
                            f"({end})")
        for blocker in blockers:
            first = self.first_read(blocker, 0, len(blocker.src))
            done = blocker.expect.record_txn.aw_cycle
            if not first < read < done:
                problems.append(f"behind: {blocker.get_name()} read from {first} and "
                                f"completed at {done}: not busy when segment 1 started at "
                                f"{read}")
        if problems:
            raise AssertionError("; ".join(problems))
        return behind

    def started(self, job) -> bool:
        src = job.final_desc["src_addr"]
        return any(src <= a < src + len(job.src) for a, _ in self.reads)

    def check(self, jobs):
        """Every run's record equals the model's in the fields the case specifies."""
        problems = []
        model = jobs[0].expect.record
        fields = DONE_FIELDS if model["err_code"] == ErrCode.NONE else RECORD_FIELDS
        for job in jobs:
            got = job.expect.observed
            diff = {f: (got[f], model[f]) for f in fields if got[f] != model[f]}
            if diff:
                problems.append(f"{job.get_name()}: record differs from the model's "
                                f"(observed, model): {diff}")
        if problems:
            raise AssertionError("; ".join(problems))
