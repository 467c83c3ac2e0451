"""Jobs under a host memory that holds AWREADY until it has seen the burst's W."""

import random

import pyuvm

import gen_inf_cases
from amp_base_test import AmpBaseTest
from amp_job import AmpJob


@pyuvm.test()
class TcJpAwHold(AmpBaseTest):
    """The host memory raises AWREADY for a write burst only after it has seen the burst's W
    (``hold``: "wvalid", its first WVALID; "wlast", its last W beat taken, so the whole burst's
    W comes before its AW), which the AXI specification allows a subordinate to do (section
    A3.3.1); the write DMA must not wait for AWREADY before driving W (doc/units/write_dma.rst,
    "Ordering AW/W"). Compress jobs in the three framings, decompress jobs and nops on two
    queues, with unaligned destinations and outputs of several bursts, must complete with
    every record, MSI and output checked against the model; the write channels must have
    carried W ahead of AW. ``hold`` "none" runs the same jobs under the plain memory.
    ``wr_latency_range`` ([lo, hi], default [2, 20]) sets the write-response latency: a long
    one keeps the writes outstanding at the configuration's limit, so that the write DMA has
    W to offer with no room for its AW. A write DMA whose W waits for AWREADY makes no progress here and
    the cycle watchdog ends the test."""

    max_cycles = 300000

    async def body(self):
        rng = random.Random(self.params.seed)
        env = self.env
        mode = self.params.get("hold", "wvalid")
        hold = env.host.set_aw_hold(mode) if mode != "none" else None
        env.host.set_write_latency(*self.params.get("wr_latency_range", (2, 20)))
        qa, qb = self.queues(2)
        await self.setup([qa, qb], ring_log2=4)
        text = gen_inf_cases.case("text100000.txt")
        jobs = []
        for i, fmt in enumerate(("raw", "zlib", "gzip")):
            start = rng.randrange(0, 90000)
            size = (300, 1500, 2600)[i]
            jobs.append(AmpJob(f"cmp_{fmt}", op="compress", queue=(qa, qb)[i % 2],
                               src=text[start:start + size], fmt=fmt,
                               dst_offset=rng.randrange(64)))
        for i, fmt in enumerate(("raw", "zlib", "gzip")):
            start = rng.randrange(0, 90000)
            data = text[start:start + (700, 2000, 3100)[i]]
            jobs.append(AmpJob(f"dec_{fmt}", op="decompress", queue=(qb, qa)[i % 2], fmt=fmt,
                               src=gen_inf_cases.zlib_stream(data, 6, "fixed", fmt),
                               dst_offset=rng.randrange(64)))
        jobs += [AmpJob("nop_a", op="nop", queue=qa), AmpJob("nop_b", op="nop", queue=qb)]
        rng.shuffle(jobs)
        await self.post(jobs, together=True)
        await env.wait_jobs(jobs, max_cycles=200000)
        self.logger.info(str(hold))
        if hold is None:  # "none": the same jobs under the plain memory, as a control
            return
        if hold.w_lead_max < 1:
            raise AssertionError(f"no W burst was seen before its AW: the hold mode was not "
                                 f"exercised ({hold})")
        if hold.aw_taken < len(jobs):
            raise AssertionError(f"only {hold.aw_taken} AW handshakes for {len(jobs)} jobs "
                                 f"({hold})")
