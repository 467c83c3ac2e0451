"""Several doorbells at once: descriptors on many queues, then every doorbell back to back."""

import random

import pyuvm

import gen_cases
from amp_base_test import AmpBaseTest
from amp_job import AmpJob


@pyuvm.test()
class TcDoorbells(AmpBaseTest):
    """Writes 2 to 4 descriptors (nops, small compress and decompress jobs) into each of
    several rings, then rings all the doorbells back to back; a second round rings each queue
    once for several descriptors. Every record, its order per queue and its MSI are checked."""

    async def body(self):
        rng = random.Random(self.params.seed)
        queues = self.queues(6)
        await self.setup(queues, ring_log2=3)
        text = gen_cases.case_bytes("text100000.txt")
        import zlib
        for round_no in range(2):
            jobs = []
            for q in queues:
                for i in range(rng.randint(2, 4)):
                    kind = rng.choice(("nop", "compress", "decompress"))
                    size = rng.randint(1, 3000)
                    start = rng.randrange(0, len(text) - size)
                    src = text[start:start + size]
                    if kind == "nop":
                        jobs.append(AmpJob("nop", op="nop", queue=q))
                    elif kind == "compress":
                        jobs.append(AmpJob("cmp", op="compress", queue=q, src=src,
                                           fmt=rng.choice(("raw", "zlib", "gzip"))))
                    else:
                        co = zlib.compressobj(6, zlib.DEFLATED, 15, 8, zlib.Z_FIXED)
                        jobs.append(AmpJob("dec", op="decompress", queue=q, fmt="zlib",
                                           src=co.compress(src) + co.flush()))
            await self.post(jobs, together=True)
            await self.env.wait_jobs(jobs)
            self.logger.info(f"round {round_no}: {len(jobs)} jobs on {len(queues)} queues done")
