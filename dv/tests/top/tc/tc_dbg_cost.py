"""Throughput with counters and trace on against off, in one run: the same compress and
inflate jobs, cycles from doorbell to completion record compared; a figure per job kind."""

import pyuvm

import gen_cases
import gen_inf_cases
from amp_job import AmpJob
from tc_dbg_base import AmpDbgTest

TARGET_LOSS_PCT = 1.0  # the specification's target: under 1% throughput loss
LATENCY = 200


@pyuvm.test()
class TcDbgCost(AmpDbgTest):
    """With a fixed read and write-response latency of LATENCY cycles, a compress job (the
    first ``cmp_bytes`` of the 512 KiB text-and-binary mix, lanes=1, level fast, huff
    dynamic) and an inflate job (a zlib level-6 stream of ``inf_bytes`` of the mix) run three
    times each, one at a time: with counters and trace off, on, and off again. "On": every
    counter selected (events over every lane and sub-select, round robin) and enabled, the
    on-chip trace enabled with TRIG_NONE, and the job trace ring written. The loss is the "on"
    run's cycles over the mean of the two "off" runs, minus 1; the spread of the two "off"
    runs is printed beside it. Fails when a loss reaches TARGET_LOSS_PCT."""

    async def body(self):
        self.errors = []
        env = self.env
        env.host.set_read_latency(LATENCY)
        env.host.set_write_latency(LATENCY)
        await self.setup([0], ring_log2=3, msi=False)
        mix = gen_cases.case_bytes("mix512k.bin")
        cmp_data = mix[:int(self.params.get("cmp_bytes", 65536))]
        inf_data = mix[:int(self.params.get("inf_bytes", 32768))]
        stream = gen_inf_cases.zlib_stream(inf_data, 6, "default", "zlib")
        cycles = {"compress": [], "inflate": []}
        for run, on in enumerate((False, True, False)):
            await self.trace_on(on)
            jobs = {"compress": AmpJob(f"cmp_{run}", op="compress", src=cmp_data, fmt="raw",
                                       level="fast", huff="dynamic", lanes=1, irq=False),
                    "inflate": self.inflate_job(f"inf_{run}", 0, stream, len(inf_data),
                                                irq=False)}
            for kind, job in jobs.items():
                await self.run_jobs([job])
                cycles[kind].append(job.expect.latency)
        await self.trace_on(False)
        cfg = env.cfg.name
        for kind, (off1, on, off2) in cycles.items():
            off = (off1 + off2) / 2
            loss = round(100 * (on / off - 1), 3)
            spread = round(100 * abs(off2 - off1) / off, 3)
            size = len(cmp_data) if kind == "compress" else len(inf_data)
            self.figures.write(f"dbg_trace_on_loss_{kind}_{cfg}", loss, "%", TARGET_LOSS_PCT,
                               better="low",
                               note=f"{kind} of {size} B of the 512 KiB mix, {LATENCY}-cycle "
                                    f"memory: {on} cycles with counters and trace on, {off1} "
                                    f"and {off2} off (spread {spread}%); make test")
            if loss >= TARGET_LOSS_PCT:
                self.fail(f"{kind}: {loss}% slower with counters and trace on ({on} cycles "
                          f"against {off1} and {off2})")
        self.finish()
