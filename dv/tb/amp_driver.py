"""Driver: posts jobs into rings in host memory and rings the doorbells."""

from pyuvm import ConfigDB, uvm_analysis_port, uvm_driver

from ampmodel.records import Opcode, make_desc, pack_desc
from amp_doorbell import AmpDoorbell
from amp_job import AmpJob
from amp_predictor import decompress
from amp_queue_setup import AmpQueueSetup
from amp_queue_state import AmpQueueState

MSI_DATA_BASE = 0x4D530000


class AmpDriver(uvm_driver):
    """Takes AmpQueueSetup, AmpJob and AmpDoorbell items.

    For a job it allocates the source (written to host memory), destination and completion
    buffers, fills the descriptor (ampmodel.records), asks the predictor for the expected result,
    publishes it on ``exp_ap``, writes the descriptor at the queue's tail and, unless the job
    says otherwise, writes the new tail to QTAIL.
    """

    def build_phase(self):
        self.exp_ap = uvm_analysis_port("exp_ap", self)
        self.queues = {}
        self.next_job_id = 0x100

    def connect_phase(self):
        env = ConfigDB().get(self, "", "ENV")
        self.regs = env.regs
        self.host = env.host
        self.alloc = env.alloc
        self.predictor = env.predictor
        self.rng = env.rng
        self.guard = env.mem_guard

    async def run_phase(self):
        while True:
            item = await self.seq_item_port.get_next_item()
            try:
                if isinstance(item, AmpQueueSetup):
                    await self.setup_queue(item)
                elif isinstance(item, AmpJob):
                    await self.post_job(item)
                elif isinstance(item, AmpDoorbell):
                    for q in item.queues:
                        await self.ring(q)
                else:
                    raise TypeError(f"driver cannot take {type(item).__name__}")
            finally:
                self.seq_item_port.item_done()

    async def setup_queue(self, item: AmpQueueSetup):
        q = item.queue
        entries = 1 << item.ring_log2
        base = self.alloc.alloc("ring", 64 * entries, align=64)
        msi_addr = self.alloc.alloc("msi", 4, align=4)
        state = AmpQueueState(q, base, item.ring_log2, msi_addr, MSI_DATA_BASE + q, item.msi)
        regs = self.regs
        await regs.write("RING_BASE_LO", base & 0xFFFFFFC0, q)
        await regs.write("RING_BASE_HI", base >> 32, q)
        await regs.write("RING_SIZE", item.ring_log2, q)
        await regs.write("MSI_ADDR_LO", msi_addr & 0xFFFFFFFC, q)
        await regs.write("MSI_ADDR_HI", msi_addr >> 32, q)
        await regs.write("MSI_DATA", state.msi_data, q)
        await regs.write("MSI_CTRL", 1 if item.msi else 0, q)
        tail = await regs.read("QTAIL", q)
        state.tail = tail
        qctrl = regs.map.pack("QCTRL", ENABLE=int(item.enable), PRIO=item.prio,
                              WEIGHT=item.weight & 0xF)
        await regs.write("QCTRL", qctrl, q)
        self.queues[q] = state

    def _fill(self, job: AmpJob) -> dict:
        desc = dict(job.desc)
        op = desc["opcode"]
        if "job_id" not in desc:
            desc["job_id"] = self.next_job_id
            self.next_job_id += 1
        if op in (Opcode.COMPRESS, Opcode.DECOMPRESS) or job.src:
            desc.setdefault("src_len", len(job.src))
            if "src_addr" not in desc:
                desc["src_addr"] = self.alloc.alloc("src", len(job.src), 64, job.src_offset)
                self.host.write(desc["src_addr"], job.src)
        if "dst_cap" not in desc:
            if job.dst_cap is not None:
                desc["dst_cap"] = job.dst_cap
            elif op == Opcode.COMPRESS:
                desc["dst_cap"] = len(job.src) + len(job.src) // 8 + 4096
            elif op == Opcode.DECOMPRESS:
                desc["dst_cap"] = 0  # filled below from the model's output size
        if "cmpl_addr" not in desc:
            desc["cmpl_addr"] = self.alloc.alloc("cmpl", 32, 32)
        return desc

    async def post_job(self, job: AmpJob):
        state = self.queues[job.queue]
        desc = self._fill(job)
        if desc["opcode"] == Opcode.DECOMPRESS and desc.get("dst_cap", 0) == 0 \
                and job.dst_cap is None and "dst_cap" not in job.desc:
            res = decompress(job.src, desc.get("format", 0), None)
            desc["dst_cap"] = max(64, res["produced"] + 256)
        if "dst_addr" not in desc:
            cap = desc.get("dst_cap", 0)
            if desc["opcode"] == Opcode.NOP:
                desc["dst_addr"] = 0
            else:
                desc["dst_addr"] = self.alloc.alloc("dst", cap, 64, job.dst_offset)
        full = make_desc(**desc)
        # The completion record starts cleared, so the flags byte shows when it was written.
        if full["cmpl_addr"] >> 48 == 0:
            self.host.write(full["cmpl_addr"], bytes(32))
        exp = self.predictor.predict(job, full, (state.msi_addr, state.msi_data,
                                                 state.msi_enable))
        exp.qseq = state.posted
        state.posted += 1
        job.expect = exp
        job.final_desc = full
        self.guard.posted(job, full)
        self.exp_ap.write(exp)
        slot = state.tail % state.ring_entries
        self.host.write(state.ring_base + 64 * slot, pack_desc(full))
        state.tail = (state.tail + 1) % state.ring_entries
        state.waiting.append(exp)
        if job.doorbell:
            await self.ring(job.queue)

    async def ring(self, q: int):
        state = self.queues[q]
        # A doorbell record may carry an earlier doorbell's stamp when the queue's record FIFO
        # is full (doc/units/queue_manager.rst): the floor of a start stamp is the oldest
        # doorbell of the queue whose jobs are still open.
        state.rung = [e for e in state.rung if not e.done.is_set()]
        cycle = await self.regs.doorbell(q, state.tail)
        floor = min([cycle] + [e.doorbell_cycle for e in state.rung])
        for exp in state.waiting:
            exp.doorbell_cycle = cycle
            exp.doorbell_done = self.regs.last_doorbell_done
            exp.stamp_floor = floor
        state.rung += state.waiting
        state.waiting = []
