"""Compression rate of one 512 KiB job on four lanes: the specification's figure."""

import pyuvm

import gen_cases
from amp_base_test import AmpBaseTest
from amp_job import AmpJob

TARGET_RATE = 27  # the specification's target, input B/cycle from doorbell to completion


@pyuvm.test()
class TcSegRate(AmpBaseTest):
    """Compresses mix512k.bin (gen_cases.py) with lanes=4, level fast, huff dynamic, prime 8K
    (the specification's conditions; other values from the parameters ``lanes``, ``huff``,
    ``prime``), gzip, with 200-cycle reads returned out of order across IDs (at most the
    configuration's reads in flight) and 200-cycle write responses. The scoreboards check the
    output against the model and Python's zlib as in every test; the figure is source bytes
    / cycles from the doorbell write to the completion record."""

    max_cycles = 2_000_000

    async def body(self):
        host = self.env.host
        host.set_read_latency(200)
        host.set_write_latency(200)
        host.set_read_reorder(True)
        host.set_max_reads(self.env.cfg.max_rd_outstanding)
        self.env.watchdog.max_cycles = self.max_cycles
        self.env.predictor.build_limits = False
        await self.setup([0], msi=False)
        data = gen_cases.case_bytes("mix512k.bin")
        lanes = int(self.params.get("lanes", 4))
        huff = self.params.get("huff", "dynamic")
        prime = int(self.params.get("prime", 8192))
        job = AmpJob("mix512k", op="compress", src=data, fmt="gzip", level="fast", huff=huff,
                     lanes=lanes, prime=prime, irq=False)
        await self.post([job])
        await self.env.wait_jobs([job], self.max_cycles)
        exp = job.expect
        rec = exp.observed
        if rec["err_code"]:
            raise AssertionError(f"the job ended with error 0x{rec['err_code']:02x}: no figure")
        cycles = exp.latency
        rate = round(len(data) / cycles, 3)
        self.figures.write(f"cmp_512k_mix_rate_lanes{lanes}_{self.env.cfg.name}", rate,
                           "B/cycle", TARGET_RATE, better="high",
                           note=f"lanes={lanes} huff={huff} level=fast prime={prime}; "
                                f"{len(data)} B in {cycles} cycles, 200-cycle reads out of "
                                f"order across IDs, output {rec['produced']} B")
