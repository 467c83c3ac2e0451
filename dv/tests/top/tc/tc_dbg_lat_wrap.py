"""AXI read-latency histogram (AXI_RD_LAT_BIN) with reads slower than the 16-bit stamp:
every burst counts in the last bin (doc/units/debug_perf.rst, "Performance counters";
doc/registers.rst, AXI_RD_LAT_BIN)."""

import pyuvm

from ampmodel import perf
from tc_dbg_base import AmpDbgTest, known_compress_input

# Read latency of every burst: above 65,536 cycles by less than the last bin's lower edge, so
# that a difference of 16-bit stamps that wraps lands in bin 1 (100 cycles).
LATENCY = 65536 + 100
JOB_BYTES = 256


@pyuvm.test()
class TcDbgLatWrap(AmpDbgTest):
    """Counters 0 to 7 select AXI_RD_LAT_BIN bins 0 to 7 and are enabled; the host memory
    answers every read LATENCY cycles after its AR; one compress job of JOB_BYTES runs (its
    descriptor fetch and source reads are the only reads). The rule checked (the register
    map: bin 7 holds 4,096 cycles or more; the model's ampmodel.perf.latency_bin): every read
    burst of the job counts in bin 7, the other bins count 0, and the bins add up to the
    bursts the memory saw (its AR log)."""

    max_cycles = 2_000_000

    async def body(self):
        self.errors = []
        env = self.env
        await self.setup([0], ring_log2=3)
        want_bin = perf.latency_bin(LATENCY)
        bins = range(perf.LAT_BINS)
        for b in bins:
            await self.select(b, "AXI_RD_LAT_BIN", sub=b)
        await self.perf_ctrl(enable=1)
        env.host.set_read_latency(LATENCY)
        first = len(env.host.ar_log)
        job = self.compress_job("slow_reads", 0, known_compress_input(env.cfg)[:JOB_BYTES],
                                huff="fixed", level="fast")
        await self.post([job])
        await env.wait_jobs([job], self.max_cycles)
        await env.clocks.cycles(400)
        await self.perf_ctrl(enable=0)
        counts = await self.snapshot_counters(perf.LAT_BINS)
        bursts = len(env.host.ar_log) - first
        self.logger.info(f"{bursts} read bursts at {LATENCY} cycles; bins {counts}")
        if not bursts:
            self.fail("the job made no read burst")
        want = [bursts if b == want_bin else 0 for b in bins]
        self.expect_eq(f"AXI_RD_LAT_BIN bins 0 to 7 with {LATENCY}-cycle reads", counts, want)
        env.host.set_read_latency(2)
        self.finish()
