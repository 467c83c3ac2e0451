"""A decompress job of many small Zstandard frames whose second, third or fourth destination
write burst is answered SLVERR under slow write responses: the record's produced count and
checksum follow the "First error" rule; the queue continues."""

import random

import pyuvm
import xxhash

import gen_zstd_small_frames as frames
from ampmodel.records import ErrCode
from amp_base_test import AmpBaseTest
from amp_job import AmpJob
from amp_mem_error import RESP_OKAY, RESP_SLVERR

# The record's checksum when no frame's content is complete (doc/descriptors.rst, "Zstandard
# frames"): the low 32 bits of XXH64 of no bytes.
NO_FRAME_CHECKSUM = xxhash.xxh64_intdigest(b"") & 0xFFFFFFFF
# doc/units/write_dma.rst: a burst closes at the last beat of an 8-beat aligned block.
BURST_BEATS = 8
READ_LATENCY = 10
SLOW_WRITES = (200, 650)
# Cases by configuration: the failed burst (1 = the job's first), the destination's offset in
# its burst block, the cycles from a burst's last W beat to its B, and the frame plan:
# "frames25" 25 frames of 2,344 bytes, frame 7 ending at 611 and frame 8 at 699 (past the
# failed burst at 640), frame 12 at 985; "frames12" 12 frames of 1,600 bytes, frame 0 ending at
# 73 (past the failed burst at 50) and frame 3 at 163; "none" the first frame ends past the
# failed burst; "exact" a frame ends exactly at its first byte; "after" one byte after it;
# "many" frames of 20 to 40 bytes up to three burst blocks past the failed burst, then of 20 to
# 200 bytes. 12 to 30 frames in every plan.
CASES = {
    "resp500": {0: (4, 128, (500, 500), "frames25"), 1: (2, 78, (500, 500), "frames12")},
    "burst2": {0: (2, 200, SLOW_WRITES, "none"), 1: (2, 0, SLOW_WRITES, "many")},
    "burst3": {0: (3, 37, SLOW_WRITES, "exact"), 1: (3, 93, SLOW_WRITES, "exact")},
    "burst4": {0: (4, 0, SLOW_WRITES, "after"), 1: (4, 21, SLOW_WRITES, "after")},
}


def frame_ends(sizes) -> list:
    ends = []
    pos = 0
    for size in sizes:
        pos += size
        ends.append(pos)
    return ends


def wr_err_problems(host, job, content: bytes, dst: int, x: int, cksum: int, names) -> list:
    """The record and destination of ``job`` after a write error at output offset ``x``
    (doc/descriptors.rst, "First error"): WR_SLVERR, offset 0, consumed 0, produced ``x``,
    checksum ``cksum``, and the ``x`` bytes before the failed burst those of ``content``.
    ``names(got)`` tells, for the report, whose checksums ``cksum`` and ``got`` are."""
    rec = job.expect.observed
    want = {"status": 1, "err_code": int(ErrCode.WR_SLVERR), "err_bit_offset": 0,
            "consumed": 0, "produced": x, "checksum": cksum}
    bad = [f"{k} {rec[k]:#x}, want {v:#x}" for k, v in want.items() if rec[k] != v]
    if rec["checksum"] != cksum:
        bad[-1] += f" ({names(rec['checksum'])})"
    got = bytes(host.read(dst, x))
    if got != content[:x]:
        first = next(i for i in range(x) if got[i] != content[i])
        bad.append(f"destination byte {first} is 0x{got[first]:02x}, want "
                   f"0x{content[first]:02x}")
    return [f"{job.get_name()}: " + ", ".join(bad)] if bad else []


def expected_checksum(item: dict, produced: int):
    """(checksum, frame index or None): the low 32 bits of XXH64 of the last frame whose
    content ends at or before ``produced`` content bytes, that of no bytes when none does."""
    last = None
    start = 0
    for n, end in enumerate(frame_ends(item["frames"])):
        if end > produced:
            break
        last = n
        start = end - item["frames"][n]
    if last is None:
        return NO_FRAME_CHECKSUM, None
    data = item["content"][start:start + item["frames"][last]]
    return xxhash.xxh64_intdigest(data) & 0xFFFFFFFF, last


@pyuvm.test()
class TcZstdFramesWrErr(AmpBaseTest):
    """doc/descriptors.rst, "First error": a destination write error lies at the destination
    offset X of the first failed burst's first byte; ``produced`` is then X and a Zstandard
    job's ``checksum`` follows section "Zstandard frames": the low 32 bits of XXH64 of the
    last frame whose content is complete within the X bytes, ``0x51D8E999`` when none is.
    doc/units/write_dma.rst: bursts close at 8-beat aligned blocks (256 B server, 128 B
    bring-up; 4 KiB boundaries are block boundaries), so burst ``k + 1`` starts at output
    offset ``X = k * B - (dst_addr mod B)``.

    One decompress job, format 3, on one queue: the source is 12 to 30 Zstandard frames of 20
    to 200 content bytes each back to back (gen_zstd_small_frames: raw, RLE and compressed
    blocks, with and without the content checksum; every frame decoded by the zstandard
    package to its content), ``dst_cap`` the content plus 64, at the case's offset in a burst
    block. Reads take 10 cycles, every write response comes 200 to 650 cycles (the case's
    range) after its burst's last W beat; the ``burst``-th write burst into the destination
    answers SLVERR, every other OKAY. Checks: exactly that burst took the error and its first
    byte is X by the rule above; the record is status 1, WR_SLVERR, err_bit_offset 0,
    consumed 0 (err_bit_offset / 8), produced X, the checksum above (by xxhash from the
    frames' content); the destination's first X bytes are the content's. Then the next job
    on the queue (another run of small frames, every write OKAY) must complete with the
    model's record and output, and its checksum must be XXH64 of its last frame."""

    max_cycles = 600_000

    async def body(self):
        env = self.env
        host = env.host
        config = self.params.config
        case = self.params.get("case", "resp500")
        burst, offset, latency, plan = CASES[case][config]
        self.rng = random.Random(self.params.seed)
        host.set_read_latency(READ_LATENCY)
        host.set_write_latency(*latency)
        lanes = host.read_if.byte_lanes
        block = BURST_BEATS * lanes
        fail_at = (burst - 1) * block - offset % block
        item = frames.run(self.sizes(plan, fail_at, block), self.params.seed)
        content = item["content"]
        queue, writes = await self.open_queue(item)
        victim, dst, cap, err = self.victim_job(case, item, queue, block, offset, burst)
        follow_item = frames.run(frames.split(1500, 12, self.rng), self.params.seed + 1)
        follow = AmpJob("follow", op="decompress", queue=queue, fmt="zstd",
                        src=follow_item["stream"], dst_offset=self.rng.randrange(64))
        first_write = len(writes)
        await self.post([victim, follow], together=True)
        await env.wait_jobs([victim, follow], max_cycles=500_000)
        host.clear_errors()
        ends = frame_ends(item["frames"])
        self.logger.info(f"{case}: {len(ends)} frames, {len(content)} bytes, ends {ends}; "
                         f"burst {burst} fails at byte {fail_at} (dst mod {block} = "
                         f"{dst % block})")
        ours = [t for t in writes[first_write:]
                if t.byte_span() and dst <= t.byte_span()[0] < dst + cap]
        problems = self.check_bursts(ours, err, burst, dst, fail_at)
        problems += self.check_victim(victim, item, dst, fail_at)
        problems += self.check_follow(follow, follow_item)
        if problems:
            raise AssertionError(f"{case} (config {config}): " + "; ".join(problems))

    async def open_queue(self, item: dict):
        """Checks that ``item`` holds raw, RLE and compressed blocks, each with and without
        the checksum, sets up one queue and keeps every write burst from here on: (queue, the
        list of bursts)."""
        missing = frames.check_kinds(item)
        if missing:
            raise AssertionError(f"the source lacks blocks of kind and checksum {missing}")
        queue = self.queues(1)[0]
        await self.setup([queue], ring_log2=4)
        writes = []
        self.env.host.write_listeners.append(writes.append)
        return queue, writes

    def victim_job(self, case: str, item: dict, queue: int, block: int, offset: int,
                   burst: int):
        """The job of ``item``'s frames into a destination of the content plus 64 bytes,
        ``offset`` bytes past a ``block``-byte boundary, whose ``burst``-th destination burst
        answers SLVERR: (job, dst, cap, the AmpMemError)."""
        host = self.env.host
        lanes = host.read_if.byte_lanes
        cap = len(item["content"]) + 64
        dst = self.env.alloc.alloc("dst", cap, block, offset)
        # From the bus word of the first byte, so that a first burst of one partial beat is
        # counted.
        err = host.add_error(dst // lanes * lanes, dst + cap, RESP_SLVERR, "write",
                             skip=burst - 1, count=1)
        victim = AmpJob(f"frames_{case}", op="decompress", queue=queue, fmt="zstd",
                        src=item["stream"], src_offset=self.rng.randrange(64), dst_addr=dst,
                        dst_cap=cap, check="partial", expect_err=ErrCode.WR_SLVERR)
        return victim, dst, cap, err

    def sizes(self, plan: str, fail_at: int, block: int) -> list:
        """Content lengths of the case's frames: a plan is drawn again until it has 12 to 30
        frames and its content reaches two burst blocks past the failed burst."""
        for _ in range(100):
            sizes = self.draw_sizes(plan, fail_at, block)
            if sum(sizes) > fail_at + 2 * block and 12 <= len(sizes) <= 30:
                return sizes
        raise AssertionError(f"plan {plan}: no content past byte {fail_at + 2 * block}")

    def draw_sizes(self, plan: str, fail_at: int, block: int) -> list:
        rng = self.rng
        count = rng.randint(12, 30)
        if plan == "frames25":
            return frames.sizes_with(25, 2344, {7: 611, 8: 699, 12: 985}, rng)
        if plan == "frames12":
            return frames.sizes_with(12, 1600, {0: 73, 3: 163}, rng)
        if plan == "many":
            sizes = []
            while sum(sizes) < fail_at + 3 * block:
                sizes.append(rng.randint(frames.MIN_CONTENT, 2 * frames.MIN_CONTENT))
            return sizes + [rng.randint(frames.MIN_CONTENT, frames.MAX_CONTENT)
                            for _ in range(max(12, len(sizes) + 1, count) - len(sizes))]
        if plan == "none":
            target = fail_at + rng.randint(1, frames.MAX_CONTENT - fail_at)
        else:
            target = fail_at + {"exact": 0, "after": 1}[plan]
        last = 0 if plan == "none" else max(0, target // 100 - 1)
        rest = [rng.randint(frames.MIN_CONTENT, frames.MAX_CONTENT)
                for _ in range(count - last - 1)]
        return frames.sizes_with(count, target + sum(rest), {last: target}, rng)

    @staticmethod
    def check_bursts(ours: list, err, burst: int, dst: int, fail_at: int) -> list:
        failed = [n for n, t in enumerate(ours) if t.bresp != RESP_OKAY]
        if err.hits != 1 or failed != [burst - 1]:
            return [f"the error was taken {err.hits} times, on bursts "
                    f"{[n + 1 for n in failed]} of {len(ours)}"]
        start = ours[burst - 1].byte_span()[0] - dst
        if start != fail_at:
            return [f"the failed burst starts at destination byte {start}, not at {fail_at} "
                    f"(8-beat aligned blocks)"]
        return []

    def check_victim(self, victim, item: dict, dst: int, fail_at: int) -> list:
        cksum, frame = expected_checksum(item, fail_at)
        bad = wr_err_problems(
            self.env.host, victim, item["content"], dst, fail_at, cksum,
            lambda got: f"{self.name_checksum(item, cksum, frame)}; got "
                        f"{self.name_checksum(item, got, None)}")
        if not bad:
            self.logger.info(f"{victim.get_name()}: produced {fail_at}, checksum "
                             f"0x{cksum:08x} ({self.name_checksum(item, cksum, frame)})")
        return bad

    @staticmethod
    def name_checksum(item: dict, value: int, frame) -> str:
        """Which frame a checksum value is that of, for the report."""
        if frame is None:
            ends = frame_ends(item["frames"])
            frame = next((n for n, end in enumerate(ends)
                          if expected_checksum(item, end)[0] == value), None)
        if frame is not None:
            return f"frame {frame}, ending at byte {frame_ends(item['frames'])[frame]}"
        if value == NO_FRAME_CHECKSUM:
            return "no frame"
        return "no frame's"

    def check_follow(self, follow, item: dict) -> list:
        rec = follow.expect.observed
        last = item["frames"][-1]
        cksum = xxhash.xxh64_intdigest(item["content"][-last:]) & 0xFFFFFFFF
        if rec["status"] or rec["produced"] != len(item["content"]) \
                or rec["checksum"] != cksum:
            return [f"next job: status {rec['status']}, produced {rec['produced']}, checksum "
                    f"{rec['checksum']:#x}; want 0, {len(item['content'])}, {cksum:#x}"]
        return []
