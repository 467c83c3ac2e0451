"""A decompress job of 150 to 450 Zstandard frames of 1 to 40 bytes, so that nearly every
destination write burst holds one or more frame ends, under slow write responses (in four of
the eight cases so slow that every write burst the configuration allows awaits B), and its
first, second, a late or its last destination burst answered SLVERR: the record's produced
count and checksum follow the "First error" rule; the queue continues."""

import random

import pyuvm

import gen_zstd_tiny_frames as tiny
from amp_job import AmpJob
from tc_zstd_frames_wr_err import BURST_BEATS, READ_LATENCY, TcZstdFramesWrErr, frame_ends

FOUR_KIB = 4096
SKIP_RATE = 0.1
SLOW = (600, 1500)
# Write-response cycles of the job's destination bursts that hold every write burst the
# configuration allows (32 server, 4 bring-up) awaiting B: longer than the lane takes to write
# that many bursts of tiny frames (about 100 cycles a frame of 20 bytes in these runs: 32
# bursts of 256 B about 40,000 cycles). Every other write takes SLOW.
HOLD = {0: 50_000, 1: 6_000}
# Cases by configuration: the failed burst (1 = the job's first, "last" = the job's last),
# the destination's offset in its burst block (256 B server, 128 B bring-up), the cycles from
# a burst's last W beat to its B (SLOW, or HOLD for the destination's bursts), the content
# bytes of the job and the frame ends the plan fixes ("X": a frame ends exactly at the failed
# burst's first byte; "X0": an empty frame follows that frame, so that the record's checksum
# is the empty frame's, XXH64 of no bytes; numbers: at those content bytes). "first": X = 0;
# "head": the failed burst is the second, X the destination's unaligned head (5 bytes server,
# 1 bring-up), frames ending inside it; "late": the 20th (server) or 30th (bring-up) burst;
# "last": the job's last burst. The "late" and "last" cases hold the configuration's limit of
# writes awaiting B, the server's with 35 bursts in the job.
CASES = {
    "first": {0: (1, 77, SLOW, 3300, ()), 1: (1, 45, SLOW, 3300, ())},
    "head": {0: (2, 251, SLOW, 3600, (2, 5)), 1: (2, 127, SLOW, 3600, (1,))},
    "late": {0: (20, 130, HOLD, 8700, ("X",)), 1: (30, 61, HOLD, 4600, ("X", "X0"))},
    "last": {0: ("last", 200, HOLD, 8700, ()), 1: ("last", 100, HOLD, 5200, ())},
}
MIN_FRAMES = 150
MAX_FRAMES = 450


def burst_start(k: int, block: int, offset: int) -> int:
    """doc/units/inflate_lane.rst, "Zstandard checksum after a write error": output offset of
    the first byte of burst ``k`` (1 = the first), bursts cut at ``block``-byte aligned
    blocks from a destination ``offset`` bytes past one."""
    return 0 if k == 1 else (k - 1) * block - offset


@pyuvm.test()
class TcZstdFramesWrStress(TcZstdFramesWrErr):
    """doc/descriptors.rst, "First error" and "Zstandard frames": after a destination write
    error, ``produced`` is ``X``, the failed burst's first byte, and the record's checksum the
    low 32 bits of XXH64 of the last Zstandard frame whose content is complete within the
    ``X`` bytes, ``0x51D8E999`` when none is; this holds for any number of frames ending
    within one write round trip. doc/units/write_dma.rst: bursts of at most 8 beats, closed at
    8-beat aligned blocks (never across 4 KiB), at most ``max_wr_outstanding`` (32 server, 4
    bring-up) awaiting B.

    One decompress job, format 3, on one queue: the source is 150 to 450 Zstandard frames of 1
    to 40 content bytes (gen_zstd_tiny_frames: raw, RLE and compressed blocks, with and
    without the content checksum, skippable frames before one frame in ten, in one case an
    empty frame; every frame and the whole source decoded by the zstandard package to its
    content), ``dst_cap`` the content plus 64, at the case's offset in a burst block. Reads
    take 10 cycles, every write response 600 to 1,500 cycles after its burst's last W beat,
    and in the cases that hold the limit (``HOLD``) each destination burst's 6,000 (bring-up)
    or 50,000 (server) cycles, so that the configuration's limit of writes awaits B; the
    case's destination burst answers SLVERR, every other OKAY. Checks: each destination burst
    up to the failed one starts at its block (``b_k``), is 8 beats at most and does not cross
    4 KiB; exactly the case's burst took the error; the record is status 1, WR_SLVERR, offset
    0, consumed 0, produced X, the checksum above (by xxhash from the frames' content); the
    destination's first X bytes are the content's; the bus never had more than
    ``max_wr_outstanding`` writes awaiting B (AmpAxiLimits; the most seen is logged), and in
    the ``HOLD`` cases it had that many (the test's premise). Then the next job on the queue
    (about 120 tiny frames, every write OKAY) must complete with the model's record and output
    and the checksum of its last frame."""

    max_cycles = 3_000_000

    async def body(self):
        env = self.env
        host = env.host
        config = self.params.config
        case = self.params.get("case", "late")
        burst, offset, latency, total, ends = CASES[case][config]
        self.rng = random.Random(self.params.seed)
        limits = env.watch_axi_limits()
        host.set_read_latency(READ_LATENCY)
        host.set_write_latency(*SLOW)
        lanes = host.read_if.byte_lanes
        block = BURST_BEATS * lanes
        bursts = (total + offset + block - 1) // block
        if burst == "last":
            burst = bursts
        fail_at = burst_start(burst, block, offset)
        item = tiny.run(self.tiny_sizes(total, ends, fail_at), self.params.seed, SKIP_RATE)
        content = item["content"]
        queue, writes = await self.open_queue(item)
        victim, dst, cap, err = self.victim_job(case, item, queue, block, offset, burst)
        if latency is HOLD:
            host.set_write_latency_range(dst // lanes * lanes, dst + cap, HOLD[config])
            # No memory traffic while every burst awaits its response.
            env.watchdog.limit = HOLD[config] + 20_000
        follow_item = tiny.run(tiny.draw(2500, self.rng), self.params.seed + 1, SKIP_RATE)
        follow = AmpJob("follow", op="decompress", queue=queue, fmt="zstd",
                        src=follow_item["stream"], dst_offset=self.rng.randrange(64))
        first_write = len(writes)
        await self.post([victim, follow], together=True)
        await env.wait_jobs([victim, follow], max_cycles=self.max_cycles)
        host.clear_errors()
        frames_in = sum(1 for end in frame_ends(item["frames"]) if end <= fail_at)
        self.logger.info(f"{case}: {len(item['frames'])} frames ({item['skippable']} "
                         f"skippable), {len(content)} bytes, {bursts} bursts of {block} B; "
                         f"burst {burst} fails at byte {fail_at} (dst mod {block} = "
                         f"{dst % block}), {frames_in} frames end at or before it; at most "
                         f"{limits.wr_max} writes awaited B (limit {env.cfg.max_wr_outstanding}"
                         f", {limits.wr_at_limit} cycles at it)")
        ours = [t for t in writes[first_write:]
                if t.byte_span() and dst <= t.byte_span()[0] < dst + cap]
        problems = []
        if latency is HOLD and limits.wr_max < env.cfg.max_wr_outstanding:
            problems.append(f"premise: at most {limits.wr_max} writes awaited B, not the "
                            f"limit of {env.cfg.max_wr_outstanding}")
        problems += self.check_geometry(ours, burst, dst, block, offset)
        problems += self.check_bursts(ours, err, burst, dst, fail_at)
        problems += self.check_victim(victim, item, dst, fail_at)
        problems += self.check_follow(follow, follow_item)
        if problems:
            raise AssertionError(f"{case} (config {config}): " + "; ".join(problems))

    def tiny_sizes(self, total: int, ends: tuple, fail_at: int) -> list:
        """Content lengths of 1 to 40 bytes adding up to ``total``, with a frame ending at
        each of ``ends`` ("X": at ``fail_at``; "X0": an empty frame after that one), redrawn
        until there are 150 to 450 frames."""
        marks = sorted(fail_at if end == "X" else end for end in ends if end != "X0")
        for _ in range(100):
            sizes = []
            start = 0
            for end in marks + [total]:
                sizes += tiny.draw(end - start, self.rng)
                start = end
            if "X0" in ends:
                sizes.insert(frame_ends(sizes).index(fail_at) + 1, 0)
            if MIN_FRAMES <= len(sizes) <= MAX_FRAMES:
                return sizes
        raise AssertionError(f"{total} bytes: no plan of {MIN_FRAMES} to {MAX_FRAMES} frames")

    @staticmethod
    def check_geometry(ours: list, burst: int, dst: int, block: int, offset: int) -> list:
        """The destination bursts up to the failed one: burst k starts at ``b_k``, holds at
        most 8 beats and does not cross a 4 KiB boundary."""
        if len(ours) < burst:
            return [f"{len(ours)} destination bursts, the error was planted on burst {burst}"]
        bad = []
        for k, txn in enumerate(ours[:burst], start=1):
            start = txn.byte_span()[0] - dst
            last = txn.addr + txn.beats * (1 << txn.size) - 1
            if start != burst_start(k, block, offset) or txn.beats > BURST_BEATS \
                    or txn.addr // FOUR_KIB != last // FOUR_KIB:
                bad.append(f"burst {k} starts at destination byte {start} (want "
                           f"{burst_start(k, block, offset)}), {txn.beats} beats at "
                           f"0x{txn.addr:x}")
        return bad[:4]
