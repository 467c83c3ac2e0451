"""Multi-segment compress jobs with jobs behind them posted at several moments of their run
(dispatch, priming, segment ends, staging moves): every job must complete with the model's
output (doc/units/segment_scheduler.rst)."""

import pyuvm

import cmp_inputs
from amp_base_test import AmpBaseTest
from amp_job import AmpJob

# Cycles from the multi-segment job's doorbell to the doorbells of the jobs behind it.
DELAYS = (0, 300, 1500, 4000, 8000, 14000)
BEHIND = {"stored": ("stored", "fixed", "dynamic", "auto"), "dynamic": ("stored",)}


@pyuvm.test()
class TcSegBehind(AmpBaseTest):
    """``first`` ("stored" or "dynamic"): for each delay of DELAYS in turn, a job of
    ``lanes`` segments of 64 KiB of text (zlib, prime 4K, huff ``first``) is posted on queue
    0; ``delay`` cycles after its doorbell the small jobs of BEHIND[first] (raw, level
    default, 3 to 6 KiB of text) are posted at once, alternately on queues 0 and 1. All jobs
    of the round must complete before the next round (the cycle watchdog catches a hang);
    the scoreboards check every record and output against the model and Python's zlib."""

    max_cycles = 4_000_000

    async def body(self):
        cfg = self.env.cfg
        first = self.params.get("first", "stored")
        lanes = int(self.params.get("lanes", 2))
        queues = self.queues(2)
        await self.setup(queues)
        big = cmp_inputs.make_input(f"text:{64 * lanes}K", cfg)
        for r, delay in enumerate(DELAYS):
            multi = AmpJob(f"multi_{r}", op="compress", queue=queues[0], src=big, fmt="zlib",
                           level="fast", huff=first, lanes=lanes, prime=4096)
            await self.post([multi])
            await self.env.clocks.cycles(delay)
            behind = [AmpJob(f"behind_{r}_{huff}", op="compress", queue=queues[i % 2],
                             src=cmp_inputs.make_input(f"text:{3 + i}K", cfg), fmt="raw",
                             level="default", huff=huff)
                      for i, huff in enumerate(BEHIND[first])]
            await self.post(behind, together=True)
            await self.env.wait_jobs([multi] + behind, self.max_cycles)
            self.logger.info(f"round {r}: delay {delay}, multi-segment job "
                             f"{multi.expect.latency} cycles")
