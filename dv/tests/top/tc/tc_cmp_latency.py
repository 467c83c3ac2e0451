"""Latency of a 4 KiB compress job, lanes = 1, huff = fixed or dynamic, 100-cycle memory: a
figure, or the worst figure over a set of inputs and formats."""

import pyuvm

import cmp_inputs
from ampmodel.records import ErrCode
from amp_base_test import AmpBaseTest
from amp_job import AmpJob

# The specification's targets, cycles from doorbell to completion.
TARGETS = {"fixed": 1200, "dynamic": 2400}
# Idle cycles between the jobs of a set: the last job's record write response (one write
# latency after its last data beat) and the block's return to idle lie well inside them.
IDLE_GAP = 2000


@pyuvm.test()
class TcCmpLatency(AmpBaseTest):
    """4 KiB compress jobs (level fast, lanes 1, huff from the parameter ``huff``: fixed by
    default, or dynamic) with 100-cycle read latency and 100-cycle write responses, each
    posted alone on an idle block. ``input`` names one input (text by default) and ``fmt``
    its format (raw by default); ``inputs`` and ``fmts`` name a set, and every input runs in
    every format, one job at a time, IDLE_GAP cycles apart. A job's figure is the core cycles
    from the doorbell write to the completion record's last data beat (the record's write
    response comes one write latency later); the record's own stamps (end - start) are printed
    beside it. The figure written is the worst of the set, naming its input and format; each
    job's figure is printed. Output and record are checked by the scoreboards as in every
    test. With ``unbuilt`` an UNSUPPORTED answer (the build's limits, which the scoreboards
    check) ends the test without a figure.

    ``label`` names the inputs in the figure's name. ``min_bins``: each input must use at
    least that many literal/length bins in the model's tokens (checked before its job); a
    number for every input, or a map from input to number. The figure's note also gives the
    range of the jobs' figures by input kind (the spec's name before its first colon)."""

    async def body(self):
        latency = int(self.params.get("latency", 100))
        self.env.host.set_read_latency(latency)
        self.env.host.set_write_latency(latency)
        await self.setup([0], msi=False)
        specs = self.params.get("inputs") or [self.params.get("input", "text:4096")]
        fmts = self.params.get("fmts") or [self.params.get("fmt", "raw")]
        huff = self.params.get("huff", "fixed")
        runs = []
        for spec in specs:
            data = cmp_inputs.make_input(spec, self.env.cfg)
            bins = self.check_bins(spec, data)
            for fmt in fmts:
                if runs:
                    await self.env.clocks.cycles(IDLE_GAP)
                run = await self.run_job(spec, data, fmt, huff)
                if run is None:
                    return
                run.update(spec=spec, size=len(data), bins=bins, fmt=fmt)
                runs.append(run)
                self.logger.info(f"{spec} {fmt} ({bins} literal/length bins): "
                                 f"{run['cycles']} cycles to the record's last data beat, "
                                 f"record stamps end - start {run['stamps']}")
        self.write_figure(runs, huff, latency)

    def check_bins(self, spec: str, data: bytes) -> int:
        bins = cmp_inputs.litlen_bins(data, 0, self.env.cfg)
        need = self.params.get("min_bins", 0)
        need = int(need.get(spec, 0) if isinstance(need, dict) else need)
        if bins < need:
            raise AssertionError(f"{spec}: {bins} literal/length bins used, not at least "
                                 f"{need}")
        return bins

    async def run_job(self, spec: str, data: bytes, fmt: str, huff: str):
        """One job alone; its cycles and stamps, or None after an UNSUPPORTED answer that
        ``unbuilt`` expects."""
        job = AmpJob("cmp4k", op="compress", src=data, fmt=fmt, level="fast",
                     huff=huff, lanes=1, irq=False)
        await self.post([job])
        await self.env.wait_jobs([job])
        exp = job.expect
        rec = exp.observed
        if rec["err_code"] == ErrCode.UNSUPPORTED and self.params.get("unbuilt"):
            # The scoreboards have checked the answer that this build specifies.
            self.logger.info(f"huff={huff}: UNSUPPORTED, as this build specifies; no figure")
            return None
        if rec["err_code"]:
            raise AssertionError(f"the 4 KiB {huff} job on {spec} ({fmt}) completed with "
                                 f"error 0x{rec['err_code']:02x}: no figure")
        stamps = (rec["end_stamp"] - rec["start_stamp"]) & 0xFFFFFFFF
        return {"cycles": exp.latency, "stamps": stamps}

    def write_figure(self, runs: list, huff: str, latency: int):
        cfg = self.env.cfg.name
        target = TARGETS[huff] if cfg == "server" else None
        label = self.params.get("label")
        name = f"cmp_4k_{huff}_latency_{label + '_' if label else ''}{cfg}"
        worst = max(runs, key=lambda r: r["cycles"])
        of_set = f", worst of {len(runs)} jobs" if len(runs) > 1 else ""
        kinds = {}
        for run in runs:
            kinds.setdefault(run["spec"].partition(":")[0], []).append(run)
        ranges = "; ".join(
            f"{kind} {len(rs)} jobs {min(r['cycles'] for r in rs)} to "
            f"{max(r['cycles'] for r in rs)} cycles ({min(r['bins'] for r in rs)} to "
            f"{max(r['bins'] for r in rs)} bins)" for kind, rs in kinds.items())
        self.figures.write(name, worst["cycles"], "cycles", target,
                           note=f"doorbell write to the completion record's last data beat"
                                f"{of_set}: {worst['size']} B {worst['spec']} "
                                f"({worst['bins']} literal/length bins used), "
                                f"fmt={worst['fmt']} lanes=1 huff={huff} level=fast, "
                                f"{latency}-cycle memory; record stamps end - start "
                                f"{worst['stamps']}"
                                + (f"; by input kind: {ranges}" if len(runs) > 1 else ""))
