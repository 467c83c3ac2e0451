"""Latency of a 4 KiB compress job, lanes = 1, huff = fixed or dynamic, 100-cycle memory: a
figure."""

import pyuvm

import cmp_inputs
from ampmodel.records import ErrCode
from amp_base_test import AmpBaseTest
from amp_job import AmpJob

# The specification's targets, cycles from doorbell to completion.
TARGETS = {"fixed": 1200, "dynamic": 2400}


@pyuvm.test()
class TcCmpLatency(AmpBaseTest):
    """One 4 KiB compress job (``input``, text by default; raw, level fast, lanes 1, huff from
    the parameter ``huff``: fixed by default, or dynamic) with 100-cycle read latency and
    100-cycle write responses, on an idle block. The figure is the core cycles
    from the doorbell write to the completion record's last data beat; the record's own
    stamps (end - start) are printed beside it. Output and record are checked by the
    scoreboards as in every test. With ``unbuilt`` an UNSUPPORTED answer (the build's
    limits, which the scoreboards check) ends the test without a figure.

    ``label`` names the input in the figure's name. ``min_bins``: the input must use at
    least that many literal/length bins in the model's tokens (checked before the job)."""

    async def body(self):
        latency = int(self.params.get("latency", 100))
        self.env.host.set_read_latency(latency)
        self.env.host.set_write_latency(latency)
        await self.setup([0], msi=False)
        spec = self.params.get("input", "text:4096")
        data = cmp_inputs.make_input(spec, self.env.cfg)
        huff = self.params.get("huff", "fixed")
        bins = cmp_inputs.litlen_bins(data, 0, self.env.cfg)
        if bins < int(self.params.get("min_bins", 0)):
            raise AssertionError(f"{spec}: {bins} literal/length bins used, not at least "
                                 f"{self.params.get('min_bins')}")
        job = AmpJob("cmp4k", op="compress", src=data, fmt="raw", level="fast",
                     huff=huff, lanes=1, irq=False)
        await self.post([job])
        await self.env.wait_jobs([job])
        exp = job.expect
        rec = exp.observed
        stamps = (rec["end_stamp"] - rec["start_stamp"]) & 0xFFFFFFFF
        cfg = self.env.cfg.name
        target = TARGETS[huff] if cfg == "server" else None
        if rec["err_code"] == ErrCode.UNSUPPORTED and self.params.get("unbuilt"):
            # The scoreboards have checked the answer that this build specifies.
            self.logger.info(f"huff={huff}: UNSUPPORTED, as this build specifies; no figure")
            return
        if rec["err_code"]:
            raise AssertionError(f"the 4 KiB {huff} job completed with error "
                                 f"0x{rec['err_code']:02x}: no figure")
        label = self.params.get("label")
        name = f"cmp_4k_{huff}_latency_{label + '_' if label else ''}{cfg}"
        self.figures.write(name, exp.latency, "cycles", target,
                           note=f"doorbell write to completion record, {len(data)} B "
                                f"{spec.partition(':')[0]} ({bins} literal/length bins used), "
                                f"lanes=1 huff={huff} level=fast, {latency}-cycle memory; "
                                f"record stamps end - start {stamps}")
