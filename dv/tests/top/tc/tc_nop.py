"""Nop jobs on several queues; the nop's doorbell-to-completion latency, measured."""

import pyuvm

from amp_base_test import AmpBaseTest
from amp_nop_seq import AmpNopSeq


@pyuvm.test()
class TcNop(AmpBaseTest):
    """One nop on each of several queues, one at a time, with its latency from the doorbell
    write to the record's last data beat (and the record's own stamps) printed; then several
    nops per queue posted back to back. Record fields, per-queue order and each MSI are checked
    by the scoreboards."""

    async def body(self):
        queues = self.queues(4)
        latency = self.params.get("latency")
        if latency:
            self.env.host.set_read_latency(latency)
            self.env.host.set_write_latency(latency)
        await self.setup(queues)
        lat = []
        for q in queues:
            seq = AmpNopSeq(f"nop_q{q}", [q], 1)
            await seq.start(self.env.seqr)
            await self.env.wait_jobs(seq.jobs)
            exp = seq.jobs[0].expect
            rec = exp.observed
            stamps = (rec["end_stamp"] - rec["start_stamp"]) & 0xFFFFFFFF
            self.logger.info(f"nop q{q}: doorbell to record {exp.latency} cycles, "
                             f"record stamps end - start {stamps}")
            lat.append(exp.latency)
        seq = AmpNopSeq("nops", queues, 3)
        await seq.start(self.env.seqr)
        await self.env.wait_jobs(seq.jobs)
        cfg = self.env.cfg.name
        mem = f"{latency or 2}-cycle memory"
        self.figures.write(f"nop_latency_{cfg}_mem{latency or 2}", max(lat), "cycles",
                           note=f"doorbell write to completion record, {mem}, worst of "
                                f"{len(lat)} queues")
