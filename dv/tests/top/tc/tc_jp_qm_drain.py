"""Drain: doorbells written while a queue drains are dropped and flagged in QSTATUS.DB_DROP."""

import pyuvm

import gen_inf_cases
from amp_base_test import AmpBaseTest
from amp_job import AmpJob


@pyuvm.test()
class TcJpQmDrain(AmpBaseTest):
    """doc/units/queue_manager.rst (*Enable, drain and abort*) and doc/descriptors.rst (*Reuse
    of a ring slot*): a QTAIL write that would move the tail while the queue drains changes
    nothing and sets the sticky QSTATUS.DB_DROP, with no interrupt; the queue completes what
    was posted and then reads drained.

    Steps: three jobs (one long) are posted and rung; QCTRL.DRAIN is set while they run; two
    more descriptors are written and their doorbell rung, twice. Checked: DB_DROP set, DB_OVF
    and IRQ_STATUS.DB_OVF not set, QTAIL still the old tail; the three jobs complete, the two
    dropped ones write no record; QSTATUS then reads IDLE and DRAINED, QHEAD the old tail.
    DB_DROP is cleared by writing 1; a QTAIL write equal to the tail while draining does not
    set it again. Then drain is cleared, the doorbell rung again, and the two jobs complete."""

    max_cycles = 1_000_000

    async def body(self):
        env = self.env
        regs = env.regs
        m = regs.map
        q, other = self.queues(2)
        await self.setup([q, other], ring_log2=3)
        text = gen_inf_cases.case("text100000.txt")
        first = [AmpJob("long", op="compress", queue=q, src=text[:6000], fmt="gzip"),
                 AmpJob("nop", op="nop", queue=q),
                 AmpJob("dec", op="decompress", queue=q, fmt="raw",
                        src=gen_inf_cases.zlib_stream(text[9000:9800], 6, "fixed", "raw"))]
        await self.post(first, together=True)
        state = env.driver.queues[q]
        old_tail = state.tail
        qctrl = m.pack("QCTRL", ENABLE=1, DRAIN=1, WEIGHT=1)
        await regs.write("QCTRL", qctrl, q)
        late = [AmpJob("late_cmp", op="compress", queue=q, src=text[20000:20500], fmt="raw",
                       doorbell=False),
                AmpJob("late_nop", op="nop", queue=q, doorbell=False)]
        await self.post(late)
        for _ in range(2):
            await regs.write("QTAIL", state.tail, q)
        status = await regs.read("QSTATUS", q)
        tail = await regs.read("QTAIL", q)
        irq = await regs.read("IRQ_STATUS")
        if not m.field("QSTATUS", "DB_DROP", status):
            raise AssertionError(f"QSTATUS {status:#x}: DB_DROP not set by a doorbell "
                                 f"written while draining")
        if m.field("QSTATUS", "DB_OVF", status) or m.field("IRQ_STATUS", "DB_OVF", irq):
            raise AssertionError(f"QSTATUS {status:#x}, IRQ_STATUS {irq:#x}: a dropped "
                                 f"doorbell counted as an overflow")
        if tail != old_tail:
            raise AssertionError(f"QTAIL reads {tail} after the dropped doorbell, want the "
                                 f"old tail {old_tail}")
        await env.wait_jobs(first, max_cycles=400000)
        await env.clocks.cycles(2000)
        for job in late:
            if job.expect.record_txn is not None:
                raise AssertionError(f"{job.get_name()}, posted by a dropped doorbell, wrote "
                                     f"a record: {job.expect.record_txn}")
        status = await regs.read("QSTATUS", q)
        head = await regs.read("QHEAD", q)
        if not (m.field("QSTATUS", "IDLE", status) and m.field("QSTATUS", "DRAINED", status)):
            raise AssertionError(f"QSTATUS {status:#x}: not idle and drained after the "
                                 f"posted jobs completed")
        if head != old_tail:
            raise AssertionError(f"QHEAD {head}, want {old_tail}: a dropped descriptor was "
                                 f"fetched")
        await regs.write("QSTATUS", m.pack("QSTATUS", DB_DROP=1), q)
        status = await regs.read("QSTATUS", q)
        if m.field("QSTATUS", "DB_DROP", status):
            raise AssertionError(f"QSTATUS {status:#x}: DB_DROP not cleared by writing 1")
        await regs.write("QTAIL", old_tail, q)
        status = await regs.read("QSTATUS", q)
        if m.field("QSTATUS", "DB_DROP", status):
            raise AssertionError(f"QSTATUS {status:#x}: a QTAIL write that does not move the "
                                 f"tail set DB_DROP")
        other_status = await regs.read("QSTATUS", other)
        if m.field("QSTATUS", "DB_DROP", other_status):
            raise AssertionError(f"queue {other}'s QSTATUS {other_status:#x} shows DB_DROP")
        await regs.write("QCTRL", m.pack("QCTRL", ENABLE=1, WEIGHT=1), q)
        await env.driver.ring(q)
        await env.wait_jobs(late, max_cycles=200000)
        status = await regs.read("QSTATUS", q)
        if m.field("QSTATUS", "DB_DROP", status) or m.field("QSTATUS", "DRAINED", status):
            raise AssertionError(f"QSTATUS {status:#x} after drain was cleared and the "
                                 f"doorbell accepted")
