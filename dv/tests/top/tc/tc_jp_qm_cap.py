"""Per-queue cap of descriptor-cache slots: a long job does not stop the other queues."""

import pyuvm

import gen_inf_cases
from amp_base_test import AmpBaseTest
from amp_dispatch_log import AmpDispatchLog
from amp_job import AmpJob
from amp_slot_poll import AmpSlotPoll

QUEUE_SLOT_CAP = 8  # doc/units/queue_manager.rst: QueueSlotCap
CLASS0_SLOTS = 12  # 16 slots less the 4 reserved for class 1
A_SHORT = 10
OTHER_JOBS = 14


@pyuvm.test()
class TcJpQmCap(AmpBaseTest):
    """Queue A gets a long compress job and then ``A_SHORT`` nops, which complete in order
    behind the long job, so A keeps its slots. Queues B and C, rung after A, get
    ``OTHER_JOBS`` nops each (they need cache slots, not engines), and B three small compress
    jobs for the other compression lane. With the cap (doc/units/queue_manager.rst,
    *Fairness*, per-queue cap) A holds at most 8 slots and B and C keep being served: all of
    their jobs must complete before A's long job does, which needs their slots to be reused
    several times (more jobs than the slots left to them). QSTATUS.SLOTS is polled: A never
    above 8 and reaching 8 (the cap is what stops it), the three together never above 12."""

    max_cycles = 1_500_000

    async def body(self):
        env = self.env
        regs = env.regs
        qa, qb, qc = self.queues(3)
        await self.setup([qa, qb, qc], ring_log2=5)
        text = gen_inf_cases.case("text100000.txt")
        size = 48000 if env.cfg.name == "server" else 24000
        long_job = AmpJob("long", op="compress", queue=qa, src=text[:size], fmt="raw",
                          irq=False)
        a_jobs = [long_job] + [AmpJob(f"a{i}", op="nop", queue=qa, irq=False)
                               for i in range(A_SHORT)]
        others = [AmpJob(f"q{q}_{i}", op="nop", queue=q, irq=False)
                  for i in range(OTHER_JOBS) for q in (qb, qc)]
        others += [AmpJob(f"q{qb}_cmp{i}", op="compress", queue=qb, fmt="zlib", irq=False,
                          src=text[60000 + 500 * i:60300 + 500 * i]) for i in range(3)]
        log = AmpDispatchLog(env.host)
        log.watch(a_jobs + others)
        await self.post(a_jobs, together=True)
        await self.post(others, together=True)
        poll = AmpSlotPoll(regs, (qa, qb, qc))
        while not long_job.expect.done.is_set():
            await poll.sweep()
            await env.clocks.cycles(50)
            if env.watchdog.fired.is_set():
                raise AssertionError(env.watchdog.reason)
        await env.wait_jobs(a_jobs + others, max_cycles=1_000_000)
        long_end = long_job.expect.record_txn.aw_cycle
        before = [j for j in others if j.expect.record_txn.aw_cycle < long_end]
        self.logger.info(f"long job record at {long_end}; {len(before)} of {len(others)} "
                         f"jobs of queues {qb}, {qc} completed before it; {poll}")
        for job in a_jobs + others:
            self.logger.info(f"{job.get_name()}: start {log.started(job)}, record AW "
                             f"{job.expect.record_txn.aw_cycle}")
        if len(before) < len(others):
            raise AssertionError(f"only {len(before)} of {len(others)} jobs of the other "
                                 f"queues completed while queue {qa}'s long job ran")
        if poll.queue_max[qa] != QUEUE_SLOT_CAP:
            raise AssertionError(f"queue {qa} held at most {poll.queue_max[qa]} slots; the cap "
                                 f"of {QUEUE_SLOT_CAP} should be reached and not passed")
        if max(poll.queue_max.values()) > QUEUE_SLOT_CAP or poll.total_max > CLASS0_SLOTS \
                or not poll.stable_sweeps:
            raise AssertionError(f"QSTATUS.SLOTS over the caps or never read steady: {poll}")
