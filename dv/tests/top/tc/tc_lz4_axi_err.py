"""LZ4 block jobs whose destination write or source read is answered SLVERR or DECERR: the
record follows "First error" (doc/descriptors.rst); the queue continues."""

import random

import pyuvm

import gen_lz4_cases as cases
import tc_zstd_frames_wr_err as zstd_wr_err
from ampmodel.lz4 import after_write_error, lz4_decompress
from ampmodel.records import ErrCode
from amp_base_test import AmpBaseTest
from amp_job import AmpJob
from amp_mem_error import RESP_DECERR, RESP_SLVERR
from amp_predictor import built

RESPS = {"SLVERR": RESP_SLVERR, "DECERR": RESP_DECERR}
CODES = {("dst", "SLVERR"): ErrCode.WR_SLVERR, ("dst", "DECERR"): ErrCode.WR_DECERR,
         ("src", "SLVERR"): ErrCode.RD_SLVERR, ("src", "DECERR"): ErrCode.RD_DECERR}
# (where, response, failed burst or the source's share before the failed read, offset of
# the destination in its burst block, source): two write cases and two read cases on text,
# and a write error about 38,000 bytes into the far input (the burst by configuration: 256
# and 128 bytes a burst), past its first matches read back from the destination.
CASES = (("dst", "SLVERR", 3, 37, "text"), ("dst", "DECERR", 2, 0, "text"),
         ("src", "SLVERR", 0.5, 0, "text"), ("src", "DECERR", 0.25, 5, "text"),
         ("dst", "DECERR", (150, 300), 37, "far"))
FAR_BYTES = 90000
RECORD_FIELDS = ("status", "err_code", "err_bit_offset", "consumed", "produced", "checksum")
SOURCE_BYTES = 12000
SLOW_WRITES = (200, 650)
READ_LATENCY = 10


@pyuvm.test()
class TcLz4AxiErr(AmpBaseTest):
    """Five decompress jobs of format 4 on one queue, each followed by a good LZ4 job: a
    block of lz4.block (default mode) of 12,000 bytes of text (a different slice each time),
    or of 90,000 bytes of the far input (offsets past 32 KiB) with its write error about
    38,000 bytes in.

    * Destination write error: reads take 10 cycles, write responses 200 to 650 cycles after
      a burst's last W beat; the case's write burst into the destination answers SLVERR or
      DECERR. Bursts close at 8-beat aligned blocks (doc/units/write_dma.rst), so burst
      ``k + 1`` starts at destination offset ``X = k * B - (dst_addr mod B)``. Expected
      (doc/descriptors.rst, "First error", and section "LZ4 blocks"): exactly that burst took
      the error, at X; the record is the model's (``ampmodel.lz4.after_write_error``):
      WR_SLVERR or WR_DECERR, offset 0, consumed 0, produced X, the CRC-32 of the X bytes;
      the destination's first X bytes are the model's output.
    * Source read error: the read bursts of the source from the case's share of it on answer
      SLVERR or DECERR. Expected: RD_SLVERR or RD_DECERR at offset 0 (the scoreboard);
      consumed 0, produced at most the model's output, the bytes produced the model's and
      the checksum their CRC-32 (AmpPartial: how far the lane got is timing).

    While the build lacks LZ4, every job is checked against the build's BAD_FORMAT answer
    instead (no source is read and nothing written)."""

    max_cycles = 3_000_000

    async def body(self):
        env = self.env
        host = env.host
        self.rng = random.Random(self.params.seed)
        host.set_read_latency(READ_LATENCY)
        host.set_write_latency(*SLOW_WRITES)
        queue = self.queues(1)[0]
        await self.setup([queue], ring_log2=4)
        self.writes = []
        host.write_listeners.append(self.writes.append)
        text = cases.inputs("text", SOURCE_BYTES * (len(CASES) + 1), seed=31)
        problems = []
        for n, (where, resp, at, offset, source) in enumerate(CASES):
            if source == "far":
                data = cases.inputs("far", FAR_BYTES, seed=n)
                at = at[self.params.config]
            else:
                data = text[n * SOURCE_BYTES:(n + 1) * SOURCE_BYTES]
            block = cases.package_block(data)
            job, check = self.victim(n, where, resp, at, offset, block, queue)
            follow_data = text[n * SOURCE_BYTES + 9000:(n + 1) * SOURCE_BYTES]
            follow = AmpJob(f"follow_{n}", op="decompress", queue=queue, fmt="lz4",
                            src=cases.package_block(follow_data, "hc9"),
                            dst_offset=self.rng.randrange(64))
            first_write = len(self.writes)
            await self.post([job, follow], together=True)
            await env.wait_jobs([job, follow], max_cycles=1_500_000)
            host.clear_errors()
            if check is not None:
                problems += check(self.writes[first_write:])
        if problems:
            raise AssertionError("; ".join(problems))

    def victim(self, n: int, where: str, resp: str, at, offset: int, block: bytes,
               queue: int):
        """The job of case ``n`` and its check of the bursts after it (None: the
        scoreboards' checks only)."""
        env = self.env
        host = env.host
        lanes = host.read_if.byte_lanes
        burst_bytes = zstd_wr_err.BURST_BEATS * lanes
        model = lz4_decompress(block)
        cap = model["produced"] + 64
        code = CODES[(where, resp)]
        name = f"{where}_{resp.lower()}_{n}"
        if where == "dst":
            dst = env.alloc.alloc("dst", cap, burst_bytes, offset)
            src = env.alloc.alloc("src", len(block), 64, self.rng.randrange(64))
            fail_at = (at - 1) * burst_bytes - offset % burst_bytes
            if fail_at >= model["produced"]:
                raise AssertionError(f"{name}: burst {at} lies past the output")
        else:
            dst = env.alloc.alloc("dst", cap, 64, self.rng.randrange(64))
            src = env.alloc.alloc("src", len(block), 64, self.rng.randrange(64))
            fail_at = None
        host.write(src, block)
        job = AmpJob(name, op="decompress", queue=queue, fmt="lz4", src=block, src_addr=src,
                     dst_addr=dst, dst_cap=cap)
        if not built("lz4"):
            return job, None
        job.check = "partial"
        job.expect_err = code
        if where == "dst":
            # From the bus word of the first byte, so that a first burst of one partial beat is
            # counted.
            err = host.add_error(dst // lanes * lanes, dst + cap, RESPS[resp], "write",
                                 skip=at - 1, count=1)
            want = after_write_error(model, fail_at, code)
            want["status"] = int(bool(want["err_code"]))
            return job, lambda writes: self.check_write_error(job, writes, err, at, fail_at,
                                                              want)
        lo = src + int(len(block) * at) // lanes * lanes
        host.add_error(lo, src + len(block), RESPS[resp], "read")
        return job, None

    def check_write_error(self, job, writes, err, burst: int, fail_at: int, want: dict):
        desc = job.final_desc
        dst = desc["dst_addr"]
        ours = [t for t in writes
                if t.byte_span() and dst <= t.byte_span()[0] < dst + desc["dst_cap"]]
        bad = zstd_wr_err.TcZstdFramesWrErr.check_bursts(ours, err, burst, dst, fail_at)
        rec = job.expect.observed
        bad += [f"{k} {rec[k]:#x}, the model's {int(want[k]):#x}" for k in RECORD_FIELDS
                if rec[k] != want[k]]
        got = bytes(self.env.host.read(dst, fail_at))
        if got != want["output"]:
            first = next(i for i in range(fail_at) if got[i] != want["output"][i])
            bad.append(f"destination byte {first} is 0x{got[first]:02x}, the model's "
                       f"0x{want['output'][first]:02x}")
        if bad:
            return [f"{job.get_name()} (burst {burst} failed, X = {fail_at}): " + ", ".join(bad)]
        self.logger.info(f"{job.get_name()}: {ErrCode(rec['err_code']).name}, produced "
                         f"{fail_at}, checksum 0x{rec['checksum']:08x}, as the model gives")
        return []
