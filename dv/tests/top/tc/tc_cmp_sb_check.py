"""The scoreboards can fail: compress jobs whose expectations are spoiled on purpose."""

import pyuvm

import cmp_inputs
from amp_base_test import AmpBaseTest
from amp_job import AmpJob

# Spoilt expectation -> words that the scoreboard's error message must hold.
SPOILS = {
    "output": "differs from the model's",
    "inflate": "Python's zlib inflates the output to",
    "checksum": "completion checksum",
    "produced": "completion produced",
    "consumed": "completion consumed",
    "start_stamp": "after the doorbell write's response",
    "start_floor": "before the doorbell at",
}


@pyuvm.test()
class TcCmpSbCheck(AmpBaseTest):
    """Posts one compress job per entry of SPOILS and, once it is posted, changes one thing
    of its expectation (an output byte, the source that zlib must give back, the checksum,
    the counts, the window the start stamp must fall in). Each job must make its scoreboard
    report exactly that error; the expected errors are then taken off the lists, so the test
    passes only if every spoilt expectation was caught and nothing else went wrong."""

    def spoil(self, what, exp):
        rec = exp.record
        if what == "output":
            out = bytearray(exp.output)
            out[len(out) // 2] ^= 0x01
            exp.output = bytes(out)
        elif what == "inflate":
            exp.inflate_to = exp.inflate_to + b"!"
        elif what in ("checksum", "produced", "consumed"):
            rec[what] = (rec[what] + 1) & 0xFFFFFFFF
        elif what == "start_stamp":
            exp.doorbell_done = exp.doorbell_cycle - 400
        elif what == "start_floor":
            exp.stamp_floor = exp.doorbell_done + 400

    async def body(self):
        await self.setup([0])
        data = cmp_inputs.make_input("text:600", self.env.cfg)
        for what, words in SPOILS.items():
            job = AmpJob(f"spoil_{what}", op="compress", src=data, fmt="zlib")
            await self.post([job])
            self.spoil(what, job.expect)
            await self.env.wait_jobs([job])
            await self.env.clocks.cycles(20)
            caught = []
            for sb in (self.env.cmpl_sb, self.env.data_sb):
                hits = [e for e in sb.errors if words in e]
                caught += hits
                sb.errors = [e for e in sb.errors if words not in e]
            if len(caught) != 1:
                raise AssertionError(f"spoilt {what}: {len(caught)} scoreboard errors with "
                                     f"'{words}', want 1: {caught}")
            self.logger.info(f"spoilt {what}: caught ({caught[0][:100]})")
