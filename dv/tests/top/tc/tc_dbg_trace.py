"""On-chip event trace: triggers on a queue, a job ID and an error, continuous recording,
entries against the jobs that ran, and the read-back latch rule (doc/registers.rst,
doc/units/debug_perf.rst)."""

import pyuvm

from ampmodel import perf
from ampmodel.records import ErrCode, Opcode
from amp_job import AmpJob
from tc_dbg_base import AmpDbgTest, known_compress_input

POST_DEPTH = 3
# Cycles between an event in the queue manager and its entry's stamp, and between the
# completion record's stamps and the unit's.
STAMP_SLACK = 64
JOB_ID_TRIGGER = 0x2A  # the mission's example: TRACE_TRIG=job_id:0x2a
BAD_FLAG = 0x80  # an undefined descriptor flag: BAD_FLAGS


@pyuvm.test()
class TcDbgTrace(AmpDbgTest):
    """``trigger``: "queue", "job_id", "error", "error_any" or "none".

    With a trigger, POST_DEPTH is 3; jobs run one after the other on two queues: first jobs
    that must not fire the trigger (the other queue; job_id 0x29; an error of another code, or
    for "error_any" a job without error), TRACE_STATUS.TRIGGERED is checked 0, then the job
    that fires it and more jobs until the trace stops. With "none" nop jobs run until the
    trace has wrapped, and it must neither trigger nor stop.

    The entries, read oldest first, must be the events of the jobs in order: per job its
    doorbell (queue, new tail), its dispatch when it reaches an engine (path, queue, opcode,
    job_id), its completion (queue, error code, job_id); the trigger entry is the only one
    marked, is the expected event, and has exactly POST_DEPTH entries after it; stamps do not
    decrease and lie near the completion records' stamps. A job after the stop adds nothing.
    The latch rule: TRACE_RD_DATA_HI returns the upper half latched by the last
    TRACE_RD_DATA_LO read, not that of a new TRACE_RD_IDX. Setting ENABLE from 0 restarts the
    trace: WR_IDX, WRAPPED, TRIGGERED and STOPPED read 0."""

    async def status(self) -> dict:
        return await self.trace_status()

    async def start_trace(self, kind: str, value: int):
        await self.trace_start(kind, value, POST_DEPTH)

    def job(self, name, queue, kind="compress", **desc):
        data = known_compress_input(self.env.cfg)[:512]
        if kind == "nop":
            return AmpJob(name, op="nop", queue=queue, **desc)
        if kind == "bad_level":
            return AmpJob(name, op="compress", queue=queue, src=data[:64], fmt="raw", level=5,
                          huff="fixed", expect_err=ErrCode.BAD_LEVEL, **desc)
        if kind == "bad_flags":
            return AmpJob(name, op="compress", queue=queue, src=data[:64], fmt="raw",
                          huff="fixed", expect_err=ErrCode.BAD_FLAGS, flags=BAD_FLAG, **desc)
        return self.compress_job(name, queue, data, huff="fixed", level="fast", **desc)

    def plan(self, qa, qb):
        """(trigger kind, value, jobs before the trigger, the trigger job, the kind of the
        trigger entry, jobs after)."""
        trig = self.params.get("trigger", "queue")
        if trig == "queue":
            return ("TRIG_QUEUE", qb, [self.job("other_queue", qa)],
                    self.job("trigger_queue", qb, "nop"), "doorbell",
                    [self.job("after_1", qa), self.job("after_2", qa)])
        if trig == "job_id":
            return ("TRIG_JOB_ID", JOB_ID_TRIGGER,
                    [self.job("id_29", qa, job_id=JOB_ID_TRIGGER - 1),
                     self.job("id_12a", qa, job_id=0x100 | JOB_ID_TRIGGER)],
                    self.job("id_2a", qb, job_id=JOB_ID_TRIGGER), "dispatch",
                    [self.job("after_1", qa), self.job("after_2", qa)])
        if trig == "error":
            return ("TRIG_ERROR", int(ErrCode.BAD_LEVEL),
                    [self.job("good", qa), self.job("bad_flags", qa, "bad_flags")],
                    self.job("bad_level", qb, "bad_level"), "completion",
                    [self.job("after_1", qa), self.job("after_2", qa)])
        if trig == "error_any":
            return ("TRIG_ERROR", 0, [self.job("good", qa), self.job("nop", qb, "nop")],
                    self.job("bad_flags", qb, "bad_flags"), "completion",
                    [self.job("after_1", qa), self.job("after_2", qa)])
        raise ValueError(f"unknown trigger {trig}")

    async def body(self):
        self.errors = []
        self.tails = {}
        qa, qb = self.queues(2)
        await self.setup([qa, qb])
        for q in (qa, qb):
            self.tails[q] = self.env.driver.queues[q].tail
        if self.params.get("trigger") == "none":
            await self.run_continuous(qa, qb)
        else:
            await self.run_triggered(qa, qb)
        await self.check_restart()
        self.finish()

    async def run_logged(self, jobs):
        """Run jobs one at a time and note each one's expected events."""
        for job in jobs:
            await self.run_jobs([job])
            self.tails[job.queue] = self.env.driver.queues[job.queue].tail
            self.events.append(self.expected_events(job, self.tails[job.queue]))

    def expected_events(self, job, tail) -> list:
        desc = job.final_desc
        obs = job.expect.observed
        jid = desc["job_id"] & ((1 << perf.ENTRY_VALUE_BITS) - 1)
        events = [{"kind": "doorbell", "queue": job.queue, "value": tail, "job": job}]
        if desc["opcode"] != Opcode.NOP and not obs["err_code"] in (ErrCode.BAD_LEVEL,
                                                                   ErrCode.BAD_FLAGS):
            events.append({"kind": "dispatch", "queue": job.queue, "code": desc["opcode"],
                           "path": 1 if desc["opcode"] == Opcode.DECOMPRESS else 0,
                           "value": jid, "job": job})
        events.append({"kind": "completion", "queue": job.queue, "code": obs["err_code"],
                       "value": jid, "job": job})
        return events

    async def run_triggered(self, qa, qb):
        kind, value, before, trigger, trig_kind, after = self.plan(qa, qb)
        self.events = []
        await self.start_trace(kind, value)
        await self.run_logged(before)
        st = await self.status()
        self.expect_eq(f"TRIGGERED after jobs that must not fire {kind}", st["TRIGGERED"], 0)
        await self.run_logged([trigger])
        st = await self.status()
        self.expect_eq(f"TRIGGERED after the job that fires {kind}", st["TRIGGERED"], 1)
        await self.run_logged(after)
        await self.env.clocks.cycles(200)
        st = await self.status()
        self.expect_eq("STOPPED after the post-trigger entries", st["STOPPED"], 1)
        self.expect_eq("TRACE_STATUS.DROPS", st["DROPS"], 0)
        await self.run_logged([self.job("after_stop", qa, "nop")])
        st2 = await self.status()
        self.expect_eq("WR_IDX after a job past the stop", st2["WR_IDX"], st["WR_IDX"])
        entries = await self.read_entries(st)
        flat = [e for job_events in self.events for e in job_events]
        want_trig = next(i for i, e in enumerate(flat)
                         if e["job"] is trigger and e["kind"] == trig_kind)
        # Recorded: everything up to the trigger (no wrap with so few events) and POST_DEPTH
        # entries after it.
        expected = flat[:want_trig + 1 + POST_DEPTH]
        self.compare(entries, expected, trigger_at=want_trig)
        await self.check_latch(entries)

    async def run_continuous(self, qa, qb):
        entries_total = self.env.cfg.trace_entries
        self.events = []
        await self.start_trace("TRIG_NONE", 0)
        jobs = 0
        st = await self.status()
        while not st["WRAPPED"] and jobs < entries_total:
            batch = [self.job(f"nop_{jobs + i}", qa if i % 2 else qb, "nop") for i in range(8)]
            await self.run_logged(batch)
            jobs += len(batch)
            st = await self.status()
        self.expect_eq("WRAPPED after more events than entries", st["WRAPPED"], 1)
        self.expect_eq("TRIGGERED with TRIG_NONE", st["TRIGGERED"], 0)
        self.expect_eq("STOPPED with TRIG_NONE", st["STOPPED"], 0)
        self.expect_eq("TRACE_STATUS.DROPS", st["DROPS"], 0)
        # Stop recording to read a stable trace.
        regs = self.env.regs
        await regs.write("TRACE_CTRL", regs.map.pack("TRACE_CTRL", ENABLE=0,
                                                     POST_DEPTH=POST_DEPTH))
        st = await self.status()
        entries = await self.read_entries(st)
        flat = [e for job_events in self.events for e in job_events]
        self.compare(entries, flat[-len(entries):], trigger_at=None)
        await self.check_latch(entries)

    async def read_entries(self, st) -> list:
        """Every recorded entry, oldest first: (index, 64-bit word)."""
        return await self.trace_words(st)

    def compare(self, entries, expected, trigger_at):
        got = [perf.unpack_trace_entry(w) for _, w in entries]
        if len(got) != len(expected):
            self.fail(f"{len(got)} trace entries, want {len(expected)}: kinds "
                      f"{[g['kind'] for g in got]} against {[e['kind'] for e in expected]}")
        for i, (g, e) in enumerate(zip(got, expected)):
            what = f"entry {i} (index {entries[i][0]}, {e['job'].get_name()} {e['kind']})"
            for key in ("kind", "queue", "code", "value", "path"):
                if key in e and g[key] != e[key]:
                    self.fail(f"{what}: {key} {g[key]}, want {e[key]} (entry {g})")
            want_trig = 1 if i == trigger_at else 0
            if g["trig"] != want_trig:
                self.fail(f"{what}: trig {g['trig']}, want {want_trig}")
            self.check_stamp(what, g, e)
        self.logger.info(f"{len(got)} trace entries compared: {[g['kind'] for g in got]}, "
                         f"trigger at {trigger_at}")
        mask = (1 << perf.ENTRY_STAMP_BITS) - 1
        for i in range(1, len(got)):
            if (got[i]["stamp"] - got[i - 1]["stamp"]) & mask > mask // 2:
                self.fail(f"entry {i}: stamp {got[i]['stamp']} before the previous entry's "
                          f"{got[i - 1]['stamp']}")

    def check_stamp(self, what, got, exp):
        mask = (1 << perf.ENTRY_STAMP_BITS) - 1
        obs = exp["job"].expect.observed
        if exp["kind"] == "doorbell":
            near = obs["start_stamp"]
        elif exp["kind"] == "completion":
            near = obs["end_stamp"]
        else:
            return
        gap = (got["stamp"] - near) & mask
        gap = gap - mask - 1 if gap > mask // 2 else gap
        if abs(gap) > STAMP_SLACK:
            self.fail(f"{what}: stamp {got['stamp']} is {gap} cycles from the completion "
                      f"record's stamp {near & mask}")

    async def check_latch(self, entries):
        regs = self.env.regs
        pair = None
        for a in entries:
            for b in entries:
                if a[1] >> 32 != b[1] >> 32:
                    pair = (a, b)
                    break
            if pair:
                break
        if pair is None:
            self.fail("no two entries with different upper halves to check the latch rule")
            return
        (ia, wa), (ib, wb) = pair
        await regs.write("TRACE_RD_IDX", ia)
        lo = await regs.read("TRACE_RD_DATA_LO")
        self.expect_eq(f"TRACE_RD_DATA_LO of entry {ia}", lo, wa & 0xFFFFFFFF)
        await regs.write("TRACE_RD_IDX", ib)
        hi = await regs.read("TRACE_RD_DATA_HI")
        self.expect_eq(f"TRACE_RD_DATA_HI after TRACE_RD_IDX moved to {ib} without a LO read",
                       hex(hi), hex(wa >> 32))
        lo = await regs.read("TRACE_RD_DATA_LO")
        hi = await regs.read("TRACE_RD_DATA_HI")
        self.expect_eq(f"entry {ib} read LO then HI", hex(hi << 32 | lo), hex(wb))

    async def check_restart(self):
        regs = self.env.regs
        await regs.write("TRACE_CTRL", 0)
        await regs.write("TRACE_CTRL", regs.map.pack("TRACE_CTRL", ENABLE=1))
        st = await self.status()
        for key in ("WR_IDX", "WRAPPED", "TRIGGERED", "STOPPED"):
            self.expect_eq(f"TRACE_STATUS.{key} after ENABLE set from 0", st[key], 0)
        await regs.write("TRACE_CTRL", 0)
