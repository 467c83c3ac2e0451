"""Jobs that finish out of order across lanes complete in order per queue."""

import pyuvm

import gen_cases
from amp_base_test import AmpBaseTest
from amp_job import AmpJob


@pyuvm.test()
class TcOutOfOrder(AmpBaseTest):
    """Queue A gets a long compress job, then a short compress and a nop; queue B, rung after
    A, gets short compress and decompress jobs. B's records must come before A's long job
    finishes (the engines finish out of order across queues) while A's records stay in
    descriptor order (checked by the completion scoreboard)."""

    async def body(self):
        qa, qb = self.queues(2)
        await self.setup([qa, qb])
        text = gen_cases.case_bytes("text100000.txt")
        size = 48000 if self.env.cfg.name == "server" else 24000
        import zlib
        co = zlib.compressobj(6, zlib.DEFLATED, -15, 8, zlib.Z_FIXED)
        stream = co.compress(text[:3000]) + co.flush()
        long_job = AmpJob("long", op="compress", queue=qa, src=text[:size])
        a_jobs = [long_job, AmpJob("short_a", op="compress", queue=qa, src=text[5000:5600]),
                  AmpJob("nop_a", op="nop", queue=qa)]
        b_jobs = [AmpJob("short_b", op="compress", queue=qb, src=text[7000:7400]),
                  AmpJob("dec_b", op="decompress", queue=qb, fmt="raw", src=stream)]
        await self.post(a_jobs)
        await self.post(b_jobs)
        await self.env.wait_jobs(a_jobs + b_jobs)
        long_done = long_job.expect.record_txn.aw_cycle
        b_done = max(j.expect.record_txn.aw_cycle for j in b_jobs)
        if b_done >= long_done:
            raise AssertionError(f"queue {qb}'s short jobs completed at {b_done}, not before "
                                 f"queue {qa}'s long job at {long_done}: no out-of-order finish")
        self.logger.info(f"queue {qb} done at {b_done}, queue {qa}'s long job at {long_done}")
