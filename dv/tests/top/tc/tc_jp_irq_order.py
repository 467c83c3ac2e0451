"""The wired error interrupt rises only after the failing job's record write response."""

import cocotb
import pyuvm
from cocotb.triggers import RisingEdge

import gen_inf_cases
from amp_base_test import AmpBaseTest
from amp_clocks import AmpClocks
from amp_job import AmpJob

QM_AWID = 0  # write requester 0, the queue manager's records (doc/units/write_dma.rst)
HOLD_CYCLES = 3000


def _bit(sig) -> int:
    value = sig.value
    return int(value) if value.is_resolvable else 0


@pyuvm.test()
class TcJpIrqOrder(AmpBaseTest):
    """With IRQ_MASK.JOB_ERR 0, ``irq_o`` (doc/units/queue_manager.rst, *Completion*;
    doc/registers.rst, *Interrupts*) must rise no earlier than the B response of the failing
    job's completion record, and IRQ_STATUS.JOB_ERR must stay 0 while that B is held.

    A monitor stamps every B handshake of the queue manager's write ID and every rise of
    ``irq_o`` in core cycles; the k-th B of that ID answers its k-th burst (AXI keeps B in
    order per ID). Cases: a descriptor that fails its checks (BAD_OPCODE: the record is its
    only write), a decompress job whose stream fails (data writes before the record), each with
    a 40-cycle write response; then a failing job with the B channel held for
    ``HOLD_CYCLES`` cycles after its record's last W beat: ``irq_o`` must stay low and
    IRQ_STATUS.JOB_ERR read 0 until B is released. Successful jobs between them must not
    raise ``irq_o``."""

    max_cycles = 300000

    def build_phase(self):
        super().build_phase()
        self.b_cycles = []
        self.qm_writes = []
        self.irq_rises = []
        self.irq_level = 0

    async def monitor(self):
        dut = self.env.dut
        edge = RisingEdge(dut.clk_i)
        prev = 0
        while True:
            await edge
            if _bit(dut.m_axi_bvalid) and _bit(dut.m_axi_bready) \
                    and int(dut.m_axi_bid.value) == QM_AWID:
                self.b_cycles.append(AmpClocks.cycle())
            irq = _bit(dut.irq_o)
            if irq and not prev:
                self.irq_rises.append(AmpClocks.cycle())
            prev = irq
            self.irq_level = irq

    def _on_write(self, txn):
        if txn.awid == QM_AWID:
            self.qm_writes.append(txn)

    def b_cycle_of(self, txn):
        k = next(i for i, t in enumerate(self.qm_writes) if t is txn)
        if k >= len(self.b_cycles):
            return None
        return self.b_cycles[k]

    async def clear_irq(self):
        regs = self.env.regs
        await regs.write("IRQ_STATUS", regs.map.pack("IRQ_STATUS", JOB_ERR=1))
        await self.env.clocks.cycles(20)
        if self.irq_level:
            raise AssertionError("irq_o still high after IRQ_STATUS.JOB_ERR was cleared")

    async def failing_case(self, name, job, q):
        env = self.env
        rises_before = len(self.irq_rises)
        await self.post([job])
        await env.wait_jobs([job], max_cycles=100000)
        await env.clocks.cycles(40)
        txn = job.expect.record_txn
        b = self.b_cycle_of(txn)
        rises = self.irq_rises[rises_before:]
        if job.expect.observed["status"] != 1:
            raise AssertionError(f"{name}: record status {job.expect.observed['status']}, "
                                 f"the case needs a failing job")
        if b is None:
            raise AssertionError(f"{name}: no B handshake seen for the record {txn}")
        if not rises:
            raise AssertionError(f"{name}: irq_o did not rise for the failing job (record B "
                                 f"at {b})")
        if rises[0] <= b:
            raise AssertionError(f"{name}: irq_o rose at cycle {rises[0]}, not after the "
                                 f"record's B response at {b} (AW {txn.aw_cycle}, last W "
                                 f"{txn.w_cycle})")
        self.logger.info(f"{name}: record AW {txn.aw_cycle}, last W {txn.w_cycle}, B {b}, "
                         f"irq_o rise {rises[0]} ({rises[0] - b} cycles after B)")
        regs = env.regs
        status = await regs.read("IRQ_STATUS")
        queue = await regs.read("IRQ_ERR_QUEUE")
        if not regs.map.field("IRQ_STATUS", "JOB_ERR", status):
            raise AssertionError(f"{name}: IRQ_STATUS {status:#x} without JOB_ERR")
        if not regs.map.field("IRQ_ERR_QUEUE", "VALID", queue) \
                or regs.map.field("IRQ_ERR_QUEUE", "QUEUE", queue) != q:
            raise AssertionError(f"{name}: IRQ_ERR_QUEUE {queue:#x}, want queue {q} valid")
        await self.clear_irq()

    async def held_case(self, q):
        env = self.env
        host = env.host
        regs = env.regs
        job = AmpJob("held_bad_opcode", op=3, queue=q)
        rises_before = len(self.irq_rises)
        host.write_if.b_channel.set_pause_generator(iter(lambda: True, None))
        await self.post([job])
        await env.wait_for(lambda: job.expect.record_txn is not None,
                           "the held job's record W", 50000)
        txn = job.expect.record_txn
        stop = AmpClocks.cycle() + HOLD_CYCLES
        reads = 0
        while AmpClocks.cycle() < stop:
            status = await regs.read("IRQ_STATUS")
            reads += 1
            env.watchdog.kick()
            if regs.map.field("IRQ_STATUS", "JOB_ERR", status):
                raise AssertionError(f"IRQ_STATUS.JOB_ERR set at cycle {AmpClocks.cycle()} "
                                     f"while the record's B is held (last W {txn.w_cycle})")
            if len(self.irq_rises) > rises_before:
                raise AssertionError(f"irq_o rose at {self.irq_rises[rises_before]} while the "
                                     f"record's B is held (last W {txn.w_cycle})")
        release = AmpClocks.cycle()
        host.write_if.b_channel.clear_pause_generator()
        host.write_if.b_channel.pause = False
        await env.wait_jobs([job], max_cycles=50000)
        await env.clocks.cycles(40)
        b = self.b_cycle_of(txn)
        rises = self.irq_rises[rises_before:]
        if b is None or b < release:
            raise AssertionError(f"held B seen at {b}, before its release at {release}")
        if not rises or rises[0] <= b:
            raise AssertionError(f"after the held B at {b}: irq_o rises {rises}")
        self.logger.info(f"held case: B held {HOLD_CYCLES} cycles ({reads} IRQ_STATUS reads "
                         f"of 0), B at {b}, irq_o rise {rises[0]}")
        await self.clear_irq()

    async def body(self):
        env = self.env
        regs = env.regs
        env.host.write_listeners.append(self._on_write)
        cocotb.start_soon(self.monitor())
        env.host.set_write_latency(40)
        q0, q1 = self.queues(2)
        await self.setup([q0, q1], ring_log2=4)
        await regs.write("IRQ_MASK", regs.map.pack("IRQ_MASK", DESC_FAULT=1, CNT_OVF=1,
                                                   DB_OVF=1))
        good = [AmpJob("nop", op="nop", queue=q0),
                AmpJob("cmp", op="compress", queue=q1, src=b"no error here " * 40)]
        await self.post(good)
        await env.wait_jobs(good)
        await env.clocks.cycles(40)
        if self.irq_rises:
            raise AssertionError(f"irq_o rose at {self.irq_rises} for jobs without error")
        await self.failing_case("bad_opcode", AmpJob("bad_opcode", op=3, queue=q0), q0)
        text = gen_inf_cases.case("text100000.txt")[4000:7000]
        stream = bytearray(gen_inf_cases.zlib_stream(text, 6, "fixed", "zlib"))
        stream[-1] ^= 0x01  # Adler-32 trailer: DATA_CHECK after the whole output is written
        bad = AmpJob("bad_adler", op="decompress", queue=q1, fmt="zlib", src=bytes(stream))
        await self.failing_case("bad_adler", bad, q1)
        await self.held_case(q0)
