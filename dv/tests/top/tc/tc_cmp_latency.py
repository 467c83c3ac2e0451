"""Latency of a 4 KiB compress job, lanes = 1, huff = fixed, 100-cycle memory: a figure."""

import pyuvm

import cmp_inputs
from amp_base_test import AmpBaseTest
from amp_job import AmpJob

TARGET_FIXED = 1200  # the specification's target, cycles from doorbell to completion


@pyuvm.test()
class TcCmpLatency(AmpBaseTest):
    """One 4 KiB compress job (text, raw, level fast, huff fixed, lanes 1) with 100-cycle read
    latency and 100-cycle write responses, on an idle block. The figure is the core cycles
    from the doorbell write to the completion record's last data beat; the record's own
    stamps (end - start) are printed beside it. Output and record are checked by the
    scoreboards as in every test."""

    async def body(self):
        latency = int(self.params.get("latency", 100))
        self.env.host.set_read_latency(latency)
        self.env.host.set_write_latency(latency)
        await self.setup([0], msi=False)
        data = cmp_inputs.make_input(self.params.get("input", "text:4096"), self.env.cfg)
        job = AmpJob("cmp4k", op="compress", src=data, fmt="raw", level="fast",
                     huff="fixed", lanes=1, irq=False)
        await self.post([job])
        await self.env.wait_jobs([job])
        exp = job.expect
        rec = exp.observed
        stamps = (rec["end_stamp"] - rec["start_stamp"]) & 0xFFFFFFFF
        cfg = self.env.cfg.name
        target = TARGET_FIXED if cfg == "server" else None
        self.figures.write(f"cmp_4k_fixed_latency_{cfg}", exp.latency, "cycles", target,
                           note=f"doorbell write to completion record, {len(data)} B text, "
                                f"lanes=1 huff=fixed level=fast, {latency}-cycle memory; "
                                f"record stamps end - start {stamps}")
