"""Compression rate on the 512 KiB text-and-binary mix: input bytes per cycle, a figure."""

import pyuvm

import gen_cases
from amp_base_test import AmpBaseTest
from amp_job import AmpJob

TARGET_RATE = 27  # the specification's target (lanes=4, prime=8K, huff=dynamic), B/cycle


@pyuvm.test()
class TcCmpRate(AmpBaseTest):
    """Compresses mix512k.bin (gen_cases.py) with 200-cycle read latency and 200-cycle write
    responses, and writes the figure source bytes / cycles from the doorbell write to the
    completion record. The specification's target is for lanes=4, prime=8K and huff=dynamic;
    what this build supports is measured (lanes, huff and level from the parameters, default
    lanes=1 fixed fast) and the figure's note says which."""

    max_cycles = 2_000_000

    async def body(self):
        self.env.host.set_read_latency(200)
        self.env.host.set_write_latency(200)
        self.env.watchdog.max_cycles = self.max_cycles
        await self.setup([0], msi=False)
        data = gen_cases.case_bytes("mix512k.bin")
        lanes = int(self.params.get("lanes", 1))
        huff = self.params.get("huff", "fixed")
        level = self.params.get("level", "fast")
        prime = int(self.params.get("prime", 0))
        job = AmpJob("mix512k", op="compress", src=data, fmt="gzip", level=level, huff=huff,
                     lanes=lanes, prime=prime, irq=False)
        await self.post([job])
        await self.env.wait_jobs([job], self.max_cycles)
        exp = job.expect
        rec = exp.observed
        cycles = exp.latency
        rate = round(len(data) / cycles, 3)
        ratio = round(rec["produced"] / len(data), 4)
        self.figures.write(f"cmp_512k_mix_rate_{self.env.cfg.name}", rate, "B/cycle",
                           TARGET_RATE, better="high",
                           note=f"measured with lanes={lanes} huff={huff} level={level} "
                                f"prime={prime} (target for lanes=4 prime=8K huff=dynamic); "
                                f"{len(data)} B in {cycles} cycles, 200-cycle memory, output "
                                f"{rec['produced']} B (ratio {ratio})")
