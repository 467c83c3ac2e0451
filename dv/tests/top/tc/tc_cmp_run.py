"""One job on one file through amp_cde_top, for dv/run_job.py (make run)."""

import json
from pathlib import Path

import pyuvm

from amp_base_test import AmpBaseTest
from amp_job import AmpJob


@pyuvm.test()
class TcCmpRun(AmpBaseTest):
    """Posts one compress or decompress job on the bytes of parameter ``in`` with the
    descriptor fields of the parameters (``op``, ``fmt``, ``level``, ``huff``, ``lanes``,
    ``prime``, ``dst_cap``), with ``latency``-cycle memory. The scoreboards check it against
    the reference model and Python's zlib as in every test; the destination bytes go to
    ``out`` and the record, cycles and counts to ``summary`` (JSON)."""

    max_cycles = 20_000_000

    async def body(self):
        p = self.params.values
        self.env.watchdog.max_cycles = self.max_cycles
        await self.setup([0], msi=False)
        data = Path(p["in"]).read_bytes()
        kwargs = {}
        if p.get("dst_cap") is not None:
            kwargs["dst_cap"] = int(p["dst_cap"])
        if p["op"] == "compress":
            job = AmpJob("run", op="compress", src=data, fmt=p["fmt"], level=p["level"],
                         huff=p["huff"], lanes=int(p["lanes"]), prime=int(p["prime"]),
                         irq=False, **kwargs)
        else:
            job = AmpJob("run", op="decompress", src=data, fmt=p["fmt"], irq=False, **kwargs)
        await self.post([job])
        await self.env.wait_jobs([job], self.max_cycles)
        exp = job.expect
        rec = exp.observed
        out = self.env.host.read(exp.dst_addr, min(rec["produced"], exp.dst_cap))
        Path(p["out"]).write_bytes(bytes(out))
        summary = {"record": rec, "cycles": exp.latency, "in_bytes": len(data),
                   "out_bytes": len(out), "doorbell_cycle": exp.doorbell_cycle,
                   "record_cycle": exp.record_txn.w_cycle}
        Path(p["summary"]).write_text(json.dumps(summary, indent=1))
