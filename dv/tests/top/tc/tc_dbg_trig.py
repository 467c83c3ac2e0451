"""On-chip trace triggers on the entries that are not the trigger kind's first example: a
queue trigger on a dispatch, a job-id trigger on all 24 bits and on a completion, an error
trigger on an AXI error entry, and a POST_DEPTH above the trace size (doc/units/debug_perf.rst,
"On-chip event trace"; doc/registers.rst)."""

import pyuvm

from ampmodel.records import ErrCode
from amp_job import AmpJob
from amp_mem_error import RESP_SLVERR
from tc_dbg_base import AmpDbgTest, known_compress_input

POST_DEPTH = 3
POST_DEPTH_MAX = 1023  # TRACE_CTRL.POST_DEPTH is 10 bits
JOB_ID = 0xA5002A
# Job ids that differ from JOB_ID only in bits the trigger must compare too.
JOB_IDS_NEAR = (0x25002A, 0xA4002A, 0x00002A, 0xA5012A)
BAD_LEVEL = 5
SETTLE = 300


@pyuvm.test()
class TcDbgTrig(AmpDbgTest):
    """``case``:

    * "queue_dispatch": TRIG_QUEUE on queue B. A job of queue B is posted while HALT_JOB
      holds dispatch and the trace is off; then the trace starts and HALT_NONE lets the job
      dispatch. The rule: the queue trigger matches every entry that carries a queue
      (doorbell, dispatch, completion), so the job's dispatch entry is the trigger entry.
    * "job_id": TRIG_JOB_ID on JOB_ID. Jobs whose ids differ from it in one of the 24 bits
      (JOB_IDS_NEAR) run and must not fire it; then a job with JOB_ID whose descriptor fails
      its checks (BAD_LEVEL: no dispatch). The rule: the job-id trigger compares all 24 bits
      on every entry that carries a job id (dispatch and completion), so that job's completion
      entry is the trigger entry.
    * "error_axi": TRIG_ERROR with VALUE 0 (any error). A job without error runs, then a
      compress job whose source read answers SLVERR. The rule: the error trigger fires on AXI
      error entries, so the first AXI error entry (kind axi_error, response 2), before the
      job's completion, is the trigger entry.
    * "post_depth": TRIG_QUEUE on queue B with POST_DEPTH 1023, above the trace size ``T``;
      a nop on queue B fires it, then nops on queue A until more than ``T`` entries followed.
      The rule assumed (the page: a POST_DEPTH of ``T - 1`` or more leaves no pre-trigger
      entry): the trace stops once ``T - 1`` entries follow the trigger entry, which stays in
      the RAM as its oldest entry; a job after the stop adds nothing.

    In every case TRACE_STATUS.TRIGGERED is 0 before the firing event and 1 after it, exactly
    one entry is marked, and after POST_DEPTH entries the trace stops."""

    def data(self) -> bytes:
        return known_compress_input(self.env.cfg)[:512]

    def compress(self, name: str, queue: int, **desc) -> AmpJob:
        return self.compress_job(name, queue, self.data(), huff="fixed", level="fast", **desc)

    async def expect_status(self, what: str, triggered: int, stopped: int = None) -> dict:
        st = await self.trace_status()
        self.expect_eq(f"TRIGGERED {what}", st["TRIGGERED"], triggered)
        if stopped is not None:
            self.expect_eq(f"STOPPED {what}", st["STOPPED"], stopped)
        return st

    def check_trigger_entry(self, entries: list, want: dict, post: int):
        marked = [i for i, e in enumerate(entries) if e["trig"]]
        if len(marked) != 1:
            self.fail(f"{len(marked)} entries marked as the trigger ({marked}); kinds "
                      f"{[e['kind'] for e in entries]}")
            return
        entry = entries[marked[0]]
        for key, value in want.items():
            if entry[key] != value:
                self.fail(f"trigger entry {entry}: {key} {entry[key]}, want {value}")
        after = len(entries) - 1 - marked[0]
        self.expect_eq("entries after the trigger entry", after, post)

    async def queue_dispatch(self, qa, qb):
        await self.set_halt("HALT_JOB")
        await self.wait_halted("WHERE_JOB", "HALT_JOB before the queue-B job")
        job = self.compress("queue_b", qb)
        await self.post([job])
        await self.env.clocks.cycles(SETTLE)
        await self.trace_start("TRIG_QUEUE", qb, POST_DEPTH)
        await self.expect_status("before the queue-B job's dispatch", 0)
        await self.set_halt("HALT_NONE")
        await self.env.wait_jobs([job], self.max_cycles)
        await self.run_jobs([self.compress(f"after_{i}", qa) for i in range(2)])
        return {"kind": "dispatch", "queue": qb, "path": 0}

    async def job_id(self, qa, qb):
        await self.trace_start("TRIG_JOB_ID", JOB_ID, POST_DEPTH)
        await self.run_jobs([self.compress(f"id_{jid:06x}", qa, job_id=jid)
                             for jid in JOB_IDS_NEAR])
        await self.expect_status("after jobs whose ids differ from the trigger's", 0)
        await self.run_jobs([AmpJob("bad_level", op="compress", queue=qb, src=self.data()[:64],
                                    fmt="raw", level=BAD_LEVEL, huff="fixed",
                                    expect_err=ErrCode.BAD_LEVEL, job_id=JOB_ID)])
        await self.run_jobs([self.compress(f"after_{i}", qa) for i in range(2)])
        return {"kind": "completion", "queue": qb, "value": JOB_ID,
                "code": int(ErrCode.BAD_LEVEL)}

    async def error_axi(self, qa, qb):
        await self.trace_start("TRIG_ERROR", 0, POST_DEPTH)
        await self.run_jobs([self.compress("good", qa)])
        await self.expect_status("after a job without error", 0)
        data = self.data()
        addr = self.env.alloc.alloc("src", len(data), 64)
        self.env.host.write(addr, data)
        err = self.env.host.add_error(addr, addr + len(data), RESP_SLVERR, "read", count=1)
        victim = self.compress("victim", qb, src_addr=addr)
        victim.check = "status"
        victim.expect_err = ErrCode.RD_SLVERR
        await self.run_jobs([victim])
        if not err.hits:
            self.fail("the victim's source read took no error")
        await self.run_jobs([self.compress(f"after_{i}", qa) for i in range(2)])
        return {"kind": "axi_error", "code": RESP_SLVERR, "path": 0}

    async def post_depth(self, qa, qb):
        total = self.env.cfg.trace_entries
        await self.trace_start("TRIG_QUEUE", qb, POST_DEPTH_MAX)
        await self.run_jobs([AmpJob("nop_b", op="nop", queue=qb)])
        await self.expect_status("after the queue-B nop", 1, 0)
        # Each nop adds a doorbell and a completion entry.
        count = 0
        st = await self.trace_status()
        while not st["STOPPED"] and count < total:
            await self.post([AmpJob(f"nop_a_{count + i}", op="nop", queue=qa)
                             for i in range(8)])
            await self.env.wait_all(self.max_cycles)
            count += 8
            st = await self.trace_status()
        self.logger.info(f"post_depth: {count} nops after the trigger, status {st}")
        return {"kind": "doorbell", "queue": qb}

    async def body(self):
        self.errors = []
        qa, qb = self.queues(2)
        await self.setup([qa, qb])
        case = self.params.get("case", "queue_dispatch")
        want = await getattr(self, case)(qa, qb)
        post = self.env.cfg.trace_entries - 1 if case == "post_depth" else POST_DEPTH
        await self.env.clocks.cycles(SETTLE)
        st = await self.expect_status("at the end", 1, 1)
        await self.run_jobs([AmpJob("after_stop", op="nop", queue=qa)])
        st2 = await self.trace_status()
        self.expect_eq("WR_IDX after a job past the stop", st2["WR_IDX"], st["WR_IDX"])
        entries = await self.trace_read(st)
        self.logger.info(f"{len(entries)} entries: {[e['kind'] for e in entries][:24]}")
        self.check_trigger_entry(entries, want, post)
        if case == "post_depth" and entries and not entries[0]["trig"]:
            self.fail(f"the oldest entry is not the trigger entry: {entries[0]}")
        await self.env.regs.write("TRACE_CTRL", 0)
        self.finish()
